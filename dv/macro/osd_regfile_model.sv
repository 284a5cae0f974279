// =============================================================================
// osd_regfile_model.sv : simulation model of the 1R1W register-file macros
// =============================================================================

// Follows the Liberty view of the platform's fakeregfile cells. Both enables
// and every mask bit are active high. The library states no read data for a
// cycle without ren_in, so the last word is held, as in the behavioral RAM.
module osd_regfile_model #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    // Read port
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,

    // Write port
    input logic              wclk,
    input logic              wen_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [ WIDTH-1:0] wdata_in,
    input logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write, masked per bit
  // An unknown enable or address may have written any word, so every word
  // is made unknown.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read
  // A read of the word written on the same edge returns an unknown word,
  // because the macro gives no order between its ports. The wrapper ties
  // both clocks to one.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      if (wen_in === 1'b1 && waddr_in === raddr_in) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule

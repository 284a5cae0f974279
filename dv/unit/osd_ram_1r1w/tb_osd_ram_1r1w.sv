// =============================================================================
// tb_osd_ram_1r1w.sv : RAM wrapper and register-file model unit test
// =============================================================================

import osd_pkg::*;

module tb_osd_ram_1r1w;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Capture RAM at seven and eleven taps, periodogram RAM at P = 2, 4 and 8,
  // and one RAM small enough to stay in flops
  localparam int CONFIGS = 6;
  localparam int WIDTHS[CONFIGS] = '{560, 880, 62, 124, 248, 32};
  localparam int DEPTHS[CONFIGS] = '{64, 64, 128, 64, 32, 32};
  localparam int CYCLES = 4000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int reads[CONFIGS];
  int done = 0;

  // ---------------------------------------------------------------------------
  // One wrapper per size against a word array
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < CONFIGS; c++) begin : g_cfg
    localparam int WIDTH = WIDTHS[c];
    localparam int DEPTH = DEPTHS[c];
    localparam int ADDR_W = $clog2(DEPTH);
    localparam int WORDS = (WIDTH + 31) / 32;

    logic              wr_en = 1'b0;
    logic [ADDR_W-1:0] wr_addr = '0;
    logic [ WIDTH-1:0] wr_data = '0;
    logic              rd_en = 1'b0;
    logic [ADDR_W-1:0] rd_addr = '0;
    logic [ WIDTH-1:0] rd_data;

    osd_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    logic [WIDTH-1:0] ref_mem  [DEPTH];
    bit               ref_known[DEPTH];

    initial begin
      logic [   WIDTH-1:0] expected;
      logic [WORDS*32-1:0] random_data;
      bit                  expect_known;
      expect_known = 1'b0;
      reads[c] = 0;

      for (int n = 0; n < CYCLES; n++) begin
        @(negedge clk);

        // Read data of the last edge, or the word held since
        if (expect_known && rd_data !== expected) begin
          $display("size %0d x %0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
          errors++;
        end

        // Next operations, no read of the word being written
        wr_en   = ($urandom_range(0, 3) != 0);
        wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
        for (int w = 0; w < WORDS; w++) begin
          random_data[w*32+:32] = $urandom();
        end
        wr_data = WIDTH'(random_data);
        rd_en   = ($urandom_range(0, 2) != 0);
        rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
        if (wr_en && rd_en && rd_addr == wr_addr) begin
          rd_addr = ADDR_W'((32'(rd_addr) + 1) % DEPTH);
        end

        if (rd_en) begin
          expected     = ref_mem[rd_addr];
          expect_known = ref_known[rd_addr];
          reads[c] += int'(expect_known);
        end
        if (wr_en) begin
          ref_mem[wr_addr]   = wr_data;
          ref_known[wr_addr] = 1'b1;
        end
      end
      done++;
    end
  end

  // ---------------------------------------------------------------------------
  // Macro pins alone: enables, mask and held read data
  // ---------------------------------------------------------------------------
  logic        pin_ren = 1'b0;
  logic [ 4:0] pin_raddr = '0;
  logic [45:0] pin_rdata;
  logic        pin_wen = 1'b0;
  logic [ 4:0] pin_waddr = '0;
  logic [45:0] pin_wdata = '0;
  logic [45:0] pin_wmask = '0;

  fakeregfile_32x46 u_pins (
      .rclk     (clk),
      .ren_in   (pin_ren),
      .raddr_in (pin_raddr),
      .rdata_out(pin_rdata),
      .wclk     (clk),
      .wen_in   (pin_wen),
      .waddr_in (pin_waddr),
      .wdata_in (pin_wdata),
      .wmask_in (pin_wmask)
  );

  task automatic pin_cycle(input logic wen, input logic [45:0] wdata, input logic [45:0] wmask,
                           input logic ren);
    @(negedge clk);
    pin_wen   = wen;
    pin_waddr = 5'd9;
    pin_wdata = wdata;
    pin_wmask = wmask;
    pin_ren   = ren;
    pin_raddr = 5'd9;
    @(negedge clk);
    pin_wen = 1'b0;
    pin_ren = 1'b0;
  endtask

  task automatic pin_check(input logic [45:0] expected, input string what);
    if (pin_rdata !== expected) begin
      $display("register file pins, %s: read %h, expected %h", what, pin_rdata, expected);
      errors++;
    end
  endtask

  initial begin
    pin_cycle(1'b1, 46'h2aaa_5555_0f0f, '1, 1'b0);
    pin_cycle(1'b0, '0, '0, 1'b1);
    pin_check(46'h2aaa_5555_0f0f, "full write");
    pin_cycle(1'b0, 46'h0, '1, 1'b0);
    pin_cycle(1'b0, '0, '0, 1'b1);
    pin_check(46'h2aaa_5555_0f0f, "write enable low");
    pin_cycle(1'b1, 46'h0, 46'h0000_ffff_0000, 1'b0);
    pin_check(46'h2aaa_5555_0f0f, "read enable low");
    pin_cycle(1'b0, '0, '0, 1'b1);
    pin_check(46'h2aaa_0000_0f0f, "masked write");
    pin_cycle(1'b1, '1, '0, 1'b0);
    pin_cycle(1'b0, '0, '0, 1'b1);
    pin_check(46'h2aaa_0000_0f0f, "mask low");
    done++;
  end

  // ---------------------------------------------------------------------------
  // End
  // ---------------------------------------------------------------------------
  // Read data of the large sizes comes from the last macro of each row
  logic [63:0] last_slice_128x64;
  logic [63:0] last_slice_64x64;
  logic [45:0] last_slice_32x46;
  assign last_slice_128x64 = g_cfg[2].u_ram.g_macro.g_slice[0].g_128x64.u_macro.rdata_out;
  assign last_slice_64x64  = g_cfg[1].u_ram.g_macro.g_slice[13].g_64x64.u_macro.rdata_out;
  assign last_slice_32x46  = g_cfg[4].u_ram.g_macro.g_slice[5].g_32x46.u_macro.rdata_out;

  initial begin
    wait (done == CONFIGS + 1);
    if (last_slice_128x64[61:0] !== g_cfg[2].rd_data[61:0]
        || last_slice_64x64[47:0] !== g_cfg[1].rd_data[879:832]
        || last_slice_32x46[17:0] !== g_cfg[4].rd_data[247:230]) begin
      $display("read data not taken from the macros");
      errors++;
    end
    for (int c = 0; c < CONFIGS; c++) begin
      if (reads[c] < CYCLES / 4) begin
        $display("size %0d x %0d: only %0d reads checked", DEPTHS[c], WIDTHS[c], reads[c]);
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "tb_osd_ram_1r1w: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

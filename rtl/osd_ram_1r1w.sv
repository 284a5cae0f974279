// =============================================================================
// osd_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module osd_ram_1r1w
  import osd_pkg::*;
#(
    // CFG is kept for the common parameter list and sizes nothing here
    /* verilator lint_off UNUSEDPARAM */
    parameter osd_cfg_t    CFG    = OSD_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,

    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,

    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Read data one cycle after rd_en. A read must not meet a write of the
  // same address, because the register-file macros leave that word undefined.

  // The layout flow takes a RAM over 4,096 bits only as a macro
`ifdef OSD_RAM_MACRO
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Register-file macros side by side
  // ---------------------------------------------------------------------------
  // Enables and mask bits of the macros are active high, as their Liberty
  // views name the write states. The mask is held at ones.
  if (USE_MACRO) begin : g_macro
`ifdef OSD_RAM_MACRO
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
    localparam int unsigned MACRO_W = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned SLICES = (WIDTH + MACRO_W - 1) / MACRO_W;

    if (DEPTH > 128) begin : g_a_depth
      $fatal(1, "osd_ram_1r1w: depth %0d above the deepest register file (128)", DEPTH);
    end

    logic [SLICES*MACRO_W-1:0] wr_wide;
    // Columns above WIDTH in the last macro are not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SLICES*MACRO_W-1:0] rd_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [  MACRO_ADDR_W-1:0] wr_addr_m;
    logic [  MACRO_ADDR_W-1:0] rd_addr_m;

    assign wr_wide   = (SLICES * MACRO_W)'(wr_data);
    assign wr_addr_m = MACRO_ADDR_W'(wr_addr);
    assign rd_addr_m = MACRO_ADDR_W'(rd_addr);
    assign rd_data   = rd_wide[WIDTH-1:0];

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      if (MACRO_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr_m),
            .rdata_out(rd_wide[s*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr_m),
            .wdata_in (wr_wide[s*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end else if (MACRO_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr_m),
            .rdata_out(rd_wide[s*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr_m),
            .wdata_in (wr_wide[s*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr_m),
            .rdata_out(rd_wide[s*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr_m),
            .wdata_in (wr_wide[s*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end
`endif
  end else begin : g_model
    // -------------------------------------------------------------------------
    // Behavioral model, also the flop array of small RAMs
    // -------------------------------------------------------------------------
`ifdef FORMAL
    // Plain flops in the proofs, where harnesses compare stored words
    logic [DEPTH-1:0][WIDTH-1:0] mem_q;
`else
    logic [WIDTH-1:0] mem_q[DEPTH];
`endif

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem_q[rd_addr];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_wr_addr_range;
    @(posedge clk) wr_en |-> (32'(wr_addr) < DEPTH);
  endproperty
  a_wr_addr_range :
  assert property (p_wr_addr_range);

  property p_rd_addr_range;
    @(posedge clk) rd_en |-> (32'(rd_addr) < DEPTH);
  endproperty
  a_rd_addr_range :
  assert property (p_rd_addr_range);

  property p_no_read_during_write;
    @(posedge clk) (rd_en && wr_en) |-> (rd_addr != wr_addr);
  endproperty
  a_no_read_during_write :
  assert property (p_no_read_during_write);
`endif

endmodule

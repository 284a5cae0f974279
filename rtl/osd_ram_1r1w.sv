// =============================================================================
// osd_ram_1r1w.sv : one-read one-write RAM, behavioral model
// =============================================================================

module osd_ram_1r1w
  import osd_pkg::*;
#(
    // CFG is kept for the common parameter list and sizes nothing here
    /* verilator lint_off UNUSEDPARAM */
    parameter osd_cfg_t    CFG   = OSD_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 32,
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

  // Read data one cycle after rd_en. A read of the address written in the
  // same cycle returns the old word.
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data <= mem_q[rd_addr];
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
`endif

endmodule

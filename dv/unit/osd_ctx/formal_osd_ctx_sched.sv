// =============================================================================
// formal_osd_ctx_sched.sv : scheduler proof harness, free eligibility inputs
// =============================================================================

module formal_osd_ctx_sched
  import osd_pkg::*;
#(
    parameter int unsigned NSC         = 2,
    parameter int unsigned SLOT_CYCLES = 1,
    parameter int unsigned LEAD        = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input osd_glb_cfg_t           glb_cfg,
    input osd_lock_e    [NSC-1:0] state,
    input logic         [NSC-1:0] clear
);

  localparam osd_cfg_t CFG = '{nsc: NSC, p: 2, ntaps: 7, slot_cycles: SLOT_CYCLES, lead: LEAD};

  osd_sched_t sched;
  logic       table_take;
  logic       round_tick;
  logic       first_q = 1'b1;

  osd_ctx_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .glb_cfg   (glb_cfg),
      .state     (state),
      .clear     (clear),
      .sched     (sched),
      .table_take(table_take),
      .round_tick(round_tick)
  );

  // Reset in the first cycle only
  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb assume (first_q == !rst_n);

endmodule

// =============================================================================
// osd_ctx.sv : lock state machines and slot scheduler
// =============================================================================

module osd_ctx
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    // rst_n also gates the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Registers
    input  osd_glb_cfg_t               glb_cfg,
    input  osd_ctx_cfg_t [CFG.nsc-1:0] ctx_cfg,
    input  logic         [CFG.nsc-1:0] reset_req,
    output logic                       table_take,

    // Lanes and shared units
    input osd_lane_evt_t [CFG.nsc-1:0]      evt,
    input osd_upd_rpt_t  [CFG.nsc-1:0]      rpt,
    input osd_foe_rsp_t                     foe_rsp,
    input osd_sync_t     [CFG.nsc-1:0]      sync,
    input logic          [CFG.nsc-1:0]      hdr_sf_miss,
    input logic          [CFG.nsc-1:0][1:0] hdr_shift,
    input logic          [CFG.nsc-1:0]      sing_done,
    input logic          [CFG.nsc-1:0]      sing_flag,

    // Control
    output osd_ctx_ctl_t [CFG.nsc-1:0]            ctl,
    output osd_sched_t                            sched,
    output osd_cmd_t     [CFG.nsc-1:0]            cmd,
    output logic         [CFG.nsc-1:0]            foe_req,
    output logic         [CFG.nsc-1:0]            sing_check,
    output osd_ctx_cnt_t [CFG.nsc-1:0]            cnt,
    output logic         [CFG.nsc-1:0]            lol,
    output logic         [CFG.nsc-1:0][NCO_W-1:0] foe_word
);

  logic                    round_tick;
  osd_lock_e [CFG.nsc-1:0] state;
  logic      [CFG.nsc-1:0] clear;

  // ---------------------------------------------------------------------------
  // Lock state machines, one per context
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < CFG.nsc; c++) begin : g_fsm
    osd_ctx_fsm #(
        .CFG(CFG),
        .CTX(c)
    ) u_fsm (
        .clk        (clk),
        .rst_n      (rst_n),
        .glb_cfg    (glb_cfg),
        .ctx_cfg    (ctx_cfg[c]),
        .reset_req  (reset_req[c]),
        .round_tick (round_tick),
        .evt        (evt[c]),
        .rpt        (rpt[c]),
        .foe_rsp    (foe_rsp),
        .sync       (sync[c]),
        .hdr_sf_miss(hdr_sf_miss[c]),
        .hdr_shift  (hdr_shift[c]),
        .sing_done  (sing_done[c]),
        .sing_flag  (sing_flag[c]),
        .ctl        (ctl[c]),
        .cmd        (cmd[c]),
        .foe_req    (foe_req[c]),
        .sing_check (sing_check[c]),
        .cnt        (cnt[c]),
        .lol        (lol[c]),
        .foe_word   (foe_word[c])
    );

    assign state[c] = ctl[c].state;
    assign clear[c] = ctl[c].clear;
  end

  // ---------------------------------------------------------------------------
  // Round counter and slot scheduler
  // ---------------------------------------------------------------------------
  osd_ctx_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk       (clk),
      .rst_n     (rst_n),
      .glb_cfg   (glb_cfg),
      .state     (state),
      .clear     (clear),
      .sched     (sched),
      .table_take(table_take),
      .round_tick(round_tick)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < CFG.nsc; c++) begin : g_sva
    // clear and FOE request never meet
    a_clear_drops_foe :
    assert property (@(posedge clk) disable iff (!rst_n) ctl[c].clear |-> !foe_req[c]);

    // a context's clear changes no other context's state
    for (genvar o = 0; o < CFG.nsc; o++) begin : g_other
      if (o != c) begin : g_pair
        a_clear_isolated :
        assert property (@(posedge clk) disable iff (!rst_n)
          ctl[c].clear && !ctl[o].clear |-> ctl[o].state != LOCK_OFF || $past(
            ctl[o].state
        ) == LOCK_OFF);
      end
    end
  end
`endif

endmodule

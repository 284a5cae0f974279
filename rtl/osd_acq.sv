// =============================================================================
// osd_acq.sv : shared frequency estimator, header search, singularity check
// =============================================================================

module osd_acq
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      eq_beat_t  = logic,
    parameter type      cpr_beat_t = logic
) (
    input logic clk,
    input logic rst_n,

    input osd_glb_cfg_t               glb_cfg,
    // Only the header threshold is read
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_cfg_t [CFG.nsc-1:0] ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input osd_ctx_ctl_t [CFG.nsc-1:0] ctl,

    // Frequency estimator
    input  logic         [CFG.nsc-1:0] foe_req,
    input  eq_beat_t     [CFG.nsc-1:0] eq_beat,
    output osd_foe_rsp_t               foe_rsp,

    // Header search
    input  cpr_beat_t [CFG.nsc-1:0]                  cpr_beat,
    input  logic      [CFG.nsc-1:0][NCO_EPOCH_W-1:0] nco_epoch,
    output osd_sync_t [CFG.nsc-1:0]                  sync,
    output logic      [CFG.nsc-1:0]                  hdr_sf_miss,
    output logic      [CFG.nsc-1:0][            1:0] hdr_shift,

    // Singularity check
    input  osd_upd_rpt_t [CFG.nsc-1:0] rpt,
    input  logic         [CFG.nsc-1:0] sing_check,
    output logic         [CFG.nsc-1:0] sing_done,
    output logic         [CFG.nsc-1:0] sing_flag
);

  // ---------------------------------------------------------------------------
  // Header search lanes
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < CFG.nsc; c++) begin : g_hdr
    osd_acq_hdr #(
        .CFG       (CFG),
        .cpr_beat_t(cpr_beat_t)
    ) u_hdr (
        .clk        (clk),
        .rst_n      (rst_n),
        .sync_thresh(ctx_cfg[c].sync_thresh),
        .ctl        (ctl[c]),
        .cpr_beat   (cpr_beat[c]),
        .nco_epoch  (nco_epoch[c]),
        .sync       (sync[c]),
        .shift      (hdr_shift[c]),
        .sf_miss    (hdr_sf_miss[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Frequency estimator
  // ---------------------------------------------------------------------------
  osd_acq_foe #(
      .CFG      (CFG),
      .eq_beat_t(eq_beat_t),
      .foe_rsp_t(osd_foe_rsp_t)
  ) u_foe (
      .clk    (clk),
      .rst_n  (rst_n),
      .glb_cfg(glb_cfg),
      .ctl    (ctl),
      .foe_req(foe_req),
      .eq_beat(eq_beat),
      .foe_rsp(foe_rsp)
  );

  // ---------------------------------------------------------------------------
  // Singularity checks
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < CFG.nsc; c++) begin : g_sing
    osd_acq_sing #(
        .CFG(CFG)
    ) u_sing (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (ctl[c].clear),
        .sing_thresh(glb_cfg.sing_thresh),
        .dc         (rpt[c].dc),
        .check      (sing_check[c]),
        .done       (sing_done[c]),
        .flag       (sing_flag[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar c = 0; c < CFG.nsc; c++) begin : g_sva
    property p_search_in_sync;
      @(posedge clk) disable iff (!rst_n) (sync[c].valid || hdr_shift[c] != 2'b00) |-> $past(
          ctl[c].state == LOCK_SYNC
      );
    endproperty
    a_search_in_sync :
    assert property (p_search_in_sync);

    property p_no_rsp_cleared;
      @(posedge clk) disable iff (!rst_n) (foe_rsp.valid && foe_rsp.ctx == CTX_W'(c)) |-> !$past(
          ctl[c].clear
      );
    endproperty
    a_no_rsp_cleared :
    assert property (p_no_rsp_cleared);
  end
`endif

endmodule

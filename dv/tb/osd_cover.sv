// =============================================================================
// osd_cover.sv : cover points of the verification plan
// =============================================================================

module osd_cover
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
  input logic                         clk,
  input logic                         rst_sync_n,
  input osd_ctx_ctl_t [CFG.nsc-1:0]   ctl,
  input osd_sched_t                   sched,
  input osd_cmd_t [CFG.nsc-1:0]       cmd,
  input osd_foe_rsp_t                 foe_rsp,
  input osd_sync_t [CFG.nsc-1:0]      sync,
  input osd_lane_evt_t [CFG.nsc-1:0]  evt,
  input logic [CFG.nsc-1:0]           hdr_sf_miss,
  input logic [CFG.nsc-1:0]           sing_flag,
  input logic [CFG.nsc-1:0]           sing_done,
  input logic [CFG.nsc-1:0]           reset_req,
  input logic                         table_take,
  input logic [CFG.nsc-1:0]           llr_tvalid,
  input logic [CFG.nsc-1:0]           llr_tlast,
  input logic [CFG.nsc-1:0]           sts_tvalid,
  input logic                         psel,
  input logic                         penable,
  input logic                         pslverr,
  input logic                         irq
);

  // ---------------------------------------------------------------------------
  // Context 0 stands for every context
  // ---------------------------------------------------------------------------
  osd_lock_e state;
  osd_lock_e state_q;

  assign state = ctl[0].state;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) state_q <= LOCK_OFF;
    else state_q <= state;
  end

  // Lock state transitions
  cov_off_cma: cover property (@(posedge clk) state_q == LOCK_OFF && state == LOCK_CMA);
  cov_cma_foe: cover property (@(posedge clk) state_q == LOCK_CMA && state == LOCK_FOE);
  cov_foe_sync: cover property (@(posedge clk) state_q == LOCK_FOE && state == LOCK_SYNC);
  cov_sync_track: cover property (@(posedge clk) state_q == LOCK_SYNC && state == LOCK_TRACK);
  cov_track_cma: cover property (@(posedge clk) state_q == LOCK_TRACK && state == LOCK_CMA);
  cov_to_backoff: cover property (@(posedge clk) state_q != LOCK_BACKOFF && state == LOCK_BACKOFF);
  cov_backoff_cma: cover property (@(posedge clk) state_q == LOCK_BACKOFF && state == LOCK_CMA);
  cov_track_off: cover property (@(posedge clk) state_q == LOCK_TRACK && state == LOCK_OFF);
  cov_clear: cover property (@(posedge clk) ctl[0].clear && state_q != LOCK_OFF);

  // Scheduler
  cov_slot_served: cover property (@(posedge clk) sched.slot_start && sched.now_valid);
  cov_slot_idle: cover property (@(posedge clk) sched.slot_start && !sched.now_valid);
  cov_table_take: cover property (@(posedge clk) table_take);

  // Engine commands
  cov_cmd_init: cover property (@(posedge clk) cmd[0].init);
  cov_cmd_apply_freq: cover property (@(posedge clk) cmd[0].apply_freq);

  // Acquisition
  cov_foe_ok: cover property (@(posedge clk) foe_rsp.valid && foe_rsp.ok);
  cov_sync_found: cover property (@(posedge clk) sync[0].valid);
  cov_sync_swap: cover property (@(posedge clk) sync[0].valid && sync[0].swap);
  cov_sync_quadrant: cover property (@(posedge clk) sync[0].valid && sync[0].quad_x != 2'd0);
  cov_foe_failed: cover property (@(posedge clk) foe_rsp.valid && !foe_rsp.ok);
  cov_foe_edge: cover property (@(posedge clk) foe_rsp.valid && foe_rsp.at_edge);
  cov_hdr_miss: cover property (@(posedge clk) hdr_sf_miss[0]);
  cov_sing_check: cover property (@(posedge clk) sing_done[0]);
  cov_sing_found: cover property (@(posedge clk) sing_done[0] && sing_flag[0]);

  // Lane events
  cov_sf_closed: cover property (@(posedge clk) evt[0].sf_closed);
  cov_snr_window: cover property (@(posedge clk) evt[0].snr_win_done && evt[0].snr_win_pass);
  cov_wd_expired: cover property (@(posedge clk) evt[0].wd_expired);
  cov_slip: cover property (@(posedge clk) evt[0].slip);
  cov_buf_error: cover property (@(posedge clk) evt[0].buf_error);

  // Controls and ports
  cov_soft_reset: cover property (@(posedge clk) reset_req[0]);
  cov_llr_last: cover property (@(posedge clk) llr_tvalid[0] && llr_tlast[0]);
  cov_status_beat: cover property (@(posedge clk) sts_tvalid[0]);
  cov_apb_error: cover property (@(posedge clk) psel && penable && pslverr);
  cov_irq: cover property (@(posedge clk) irq);

endmodule

bind osd_top osd_cover #(
  .CFG(CFG)
) u_cover (
  .clk        (clk),
  .rst_sync_n (rst_sync_n),
  .ctl        (ctl),
  .sched      (sched),
  .cmd        (cmd),
  .foe_rsp    (foe_rsp),
  .sync       (sync),
  .evt        (evt),
  .hdr_sf_miss(hdr_sf_miss),
  .sing_flag  (sing_flag),
  .sing_done  (sing_done),
  .reset_req  (reset_req),
  .table_take (table_take),
  .llr_tvalid (llr_tvalid),
  .llr_tlast  (llr_tlast),
  .sts_tvalid (sts_tvalid),
  .psel       (psel),
  .penable    (penable),
  .pslverr    (pslverr),
  .irq        (irq)
);

// =============================================================================
// osd_lane.sv : one subcarrier's line-rate receive path
// =============================================================================

module osd_lane
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
  parameter type      in_beat_t  = logic,
  parameter type      tr_beat_t  = logic,
  parameter type      eq_beat_t  = logic,
  parameter type      cpr_beat_t = logic,
  parameter type      win_t      = logic,
  parameter type      dd_ref_t   = logic,
  parameter type      bank_req_t = logic,
  parameter type      bank_rsp_t = logic,
  parameter type      llr_axis_t = logic,
  parameter type      sts_axis_t = logic
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // Context control
  input  osd_ctx_cfg_t            ctx_cfg,
  input  logic                    cfg_epoch,
  input  osd_glb_cfg_t            glb_cfg,
  input  osd_ctx_ctl_t            ctl,
  input  osd_ctx_cnt_t            cnt,
  input  osd_sync_t               sync,

  // Channelizer beat
  input  in_beat_t                in_beat,

  // Engine
  input  osd_tr_ctl_t             tr_ctl,
  input  bank_req_t               bank_req,
  output bank_rsp_t               bank_rsp,
  output win_t                    win,
  output dd_ref_t                 dd_ref,

  // Acquisition taps
  output eq_beat_t                eq_beat,
  output cpr_beat_t               cpr_beat,

  // Streams
  output llr_axis_t               llr,
  output sts_axis_t               sts,

  // Events and status
  output osd_lane_evt_t           evt,
  output logic                    framed,
  output logic [NCO_W-1:0]        nco_word,
  output logic [NCO_EPOCH_W-1:0]  nco_epoch,
  output logic                    ted_parity,
  output logic [CNT_W-1:0]        slip_count
);

  tr_beat_t                tr_beat;
  logic signed [NCO_W-1:0] ft_word;
  logic                    buf_error;
  logic                    wd_expired;

  // ---------------------------------------------------------------------------
  // Timing recovery
  // ---------------------------------------------------------------------------
  osd_tr #(
    .CFG      (CFG),
    .in_beat_t(in_beat_t),
    .tr_beat_t(tr_beat_t)
  ) u_tr (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctx_cfg    (ctx_cfg),
    .cfg_epoch  (cfg_epoch),
    .glb_cfg    (glb_cfg),
    .ctl        (ctl),
    .tr_ctl     (tr_ctl),
    .ft_word    (ft_word),
    .sync       (sync),
    .in_beat    (in_beat),
    .tr_beat    (tr_beat),
    .sf_boundary(evt.sf_boundary),
    .buf_error  (buf_error),
    .wd_expired (wd_expired),
    .framed     (framed),
    .nco_word   (nco_word),
    .nco_epoch  (nco_epoch),
    .ted_parity (ted_parity)
  );

  assign evt.buf_error  = buf_error;
  assign evt.wd_expired = wd_expired;

  // ---------------------------------------------------------------------------
  // Equalizer
  // ---------------------------------------------------------------------------
  osd_mimo #(
    .CFG       (CFG),
    .tr_beat_t (tr_beat_t),
    .eq_beat_t (eq_beat_t),
    .win_t     (win_t),
    .dd_ref_t  (dd_ref_t),
    .bank_req_t(bank_req_t),
    .bank_rsp_t(bank_rsp_t)
  ) u_mimo (
    .clk     (clk),
    .rst_n   (rst_n),
    .ctx_cfg (ctx_cfg),
    .ctl     (ctl),
    .tr_beat (tr_beat),
    .eq_beat (eq_beat),
    .dd_ref  (dd_ref),
    .win     (win),
    .bank_req(bank_req),
    .bank_rsp(bank_rsp)
  );

  // ---------------------------------------------------------------------------
  // Carrier phase recovery
  // ---------------------------------------------------------------------------
  osd_cpr #(
    .CFG       (CFG),
    .eq_beat_t (eq_beat_t),
    .cpr_beat_t(cpr_beat_t),
    .dd_ref_t  (dd_ref_t)
  ) u_cpr (
    .clk     (clk),
    .rst_n   (rst_n),
    .ctx_cfg (ctx_cfg),
    .ctl     (ctl),
    .sync    (sync),
    .eq_beat (eq_beat),
    .cpr_beat(cpr_beat),
    .dd_ref  (dd_ref),
    .ft_word (ft_word)
  );

  assign evt.slip          = cpr_beat.valid & cpr_beat.slip;
  assign evt.slip_repaired = cpr_beat.valid & cpr_beat.slip_repaired;

  // ---------------------------------------------------------------------------
  // Demapper and streams
  // ---------------------------------------------------------------------------
  osd_demap #(
    .CFG       (CFG),
    .cpr_beat_t(cpr_beat_t),
    .llr_axis_t(llr_axis_t),
    .sts_axis_t(sts_axis_t)
  ) u_demap (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctx_cfg     (ctx_cfg),
    .ctl         (ctl),
    .cnt         (cnt),
    .buf_error   (buf_error),
    .wd_expired  (wd_expired),
    .cpr_beat    (cpr_beat),
    .llr         (llr),
    .sts         (sts),
    .sf_closed   (evt.sf_closed),
    .llr_open    (evt.llr_open),
    .hdr_miss    (evt.hdr_miss),
    .snr_low     (evt.snr_low),
    .snr_win_done(evt.snr_win_done),
    .snr_win_pass(evt.snr_win_pass),
    .snr         (evt.snr),
    .slip_count  (slip_count)
  );

endmodule

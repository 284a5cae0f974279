// =============================================================================
// osd_demap_pnr.sv : osd_demap with the lane types for layout
// =============================================================================

// Ports are declared in the body because their types come from the lane
// structs, which are sized from CFG inside the module.
module osd_demap_pnr (
    clk,
    rst_n,
    ctx_cfg,
    ctl,
    cnt,
    buf_error,
    wd_expired,
    cpr_beat,
    llr,
    sts,
    sf_closed,
    llr_open,
    hdr_miss,
    snr_low,
    snr_win_done,
    snr_win_pass,
    snr,
    slip_count
);
  import osd_pkg::*;

  parameter osd_cfg_t CFG = OSD_CFG_DEFAULT;

  `include "osd_types.svh"

  input logic clk;
  input logic rst_n;

  input osd_ctx_cfg_t ctx_cfg;
  input osd_ctx_ctl_t ctl;
  input osd_ctx_cnt_t cnt;
  input logic buf_error;
  input logic wd_expired;

  input osd_cpr_beat_t cpr_beat;
  output osd_llr_axis_t llr;
  output osd_sts_axis_t sts;

  output logic sf_closed;
  output logic llr_open;
  output logic hdr_miss;
  output logic snr_low;
  output logic snr_win_done;
  output logic snr_win_pass;
  output logic signed [SNR_W-1:0] snr;
  output logic [CNT_W-1:0] slip_count;

  osd_demap #(
      .CFG       (CFG),
      .cpr_beat_t(osd_cpr_beat_t),
      .llr_axis_t(osd_llr_axis_t),
      .sts_axis_t(osd_sts_axis_t)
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
      .sf_closed   (sf_closed),
      .llr_open    (llr_open),
      .hdr_miss    (hdr_miss),
      .snr_low     (snr_low),
      .snr_win_done(snr_win_done),
      .snr_win_pass(snr_win_pass),
      .snr         (snr),
      .slip_count  (slip_count)
  );

endmodule

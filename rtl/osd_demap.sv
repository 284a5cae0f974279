// =============================================================================
// osd_demap.sv : max-log LLRs, SNR estimate and stream framing
// =============================================================================

module osd_demap
  import osd_pkg::*;
#(
  parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
  parameter type      cpr_beat_t = logic,
  parameter type      llr_axis_t = logic,
  parameter type      sts_axis_t = logic
) (
  input  logic                    clk,
  input  logic                    rst_n,

  input  osd_ctx_cfg_t            ctx_cfg,
  input  osd_ctx_ctl_t            ctl,
  input  osd_ctx_cnt_t            cnt,
  input  logic                    buf_error,
  input  logic                    wd_expired,

  // Beats
  input  cpr_beat_t               cpr_beat,

  // Streams
  output llr_axis_t               llr,
  output sts_axis_t               sts,

  // Events
  output logic                    sf_closed,
  output logic                    llr_open,
  output logic                    hdr_miss,
  output logic                    snr_low,
  output logic                    snr_win_done,
  output logic                    snr_win_pass,
  output logic signed [SNR_W-1:0] snr,
  output logic [CNT_W-1:0]        slip_count
);

endmodule

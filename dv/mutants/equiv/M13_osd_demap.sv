// =============================================================================
// M13_osd_demap.sv : osd_demap ports with the window pass qualified
// =============================================================================

// Beat types of the reduced build the proof runs in
package equiv_osd_demap_pkg;
  import osd_pkg::*;
  localparam osd_cfg_t CFG = '{nsc: 1, p: 4, ntaps: 7, slot_cycles: 16, lead: 4};
  `include "osd_types.svh"
endpackage

// The pass flag is meaningful only with snr_win_done, so it leaves this
// wrapper as two one-hot codes of the pair, done without pass and done with
// pass. Neither code bit is the done register itself, because eqy would
// otherwise cut the pass proof at that register.
module equiv_osd_demap
  import osd_pkg::*;
  import equiv_osd_demap_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  osd_ctx_cfg_t              ctx_cfg,
    input  osd_ctx_ctl_t              ctl,
    input  osd_ctx_cnt_t              cnt,
    input  logic                      buf_error,
    input  logic                      wd_expired,
    input  osd_cpr_beat_t             cpr_beat,
    output osd_llr_axis_t             llr,
    output osd_sts_axis_t             sts,
    output logic                      sf_closed,
    output logic                      llr_open,
    output logic                      hdr_miss,
    output logic                      snr_low,
    output logic          [      1:0] win_code,
    output logic signed   [SNR_W-1:0] snr,
    output logic          [CNT_W-1:0] slip_count
);

  logic win_done;
  logic win_pass;

  osd_demap #(
      .CFG       (equiv_osd_demap_pkg::CFG),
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
      .snr_win_done(win_done),
      .snr_win_pass(win_pass),
      .snr         (snr),
      .slip_count  (slip_count)
  );

  assign win_code[1] = win_done && !win_pass;
  assign win_code[0] = win_done && win_pass;

endmodule

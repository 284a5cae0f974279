// =============================================================================
// osd_demap_probe.sv : osd_demap ports checked against the model
// =============================================================================

// Bound to every osd_demap instance. It reads only the ports given in the
// osd_demap document, steps the model once per cycle and compares the LLR and
// status outputs cycle by cycle. The expected beats are also queued for the
// scoreboard, which compares them with the osd_top streams.
module osd_demap_probe
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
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
    snr_win_done,
    snr_win_pass
);

  `include "osd_types.svh"

  input logic clk;
  input logic rst_n;
  input osd_ctx_cfg_t ctx_cfg;
  input osd_ctx_ctl_t ctl;
  input osd_ctx_cnt_t cnt;
  input logic buf_error;
  input logic wd_expired;
  input osd_cpr_beat_t cpr_beat;
  input osd_llr_axis_t llr;
  input osd_sts_axis_t sts;
  input logic snr_win_done;
  input logic snr_win_pass;

  import "DPI-C" function void osd_dm_attach(
    input int lane,
    input int p
  );
  import "DPI-C" function void osd_dm_reset(input int lane);
  import "DPI-C" function void osd_dm_lol(
    input int lane,
    input int lol
  );
  import "DPI-C" function void osd_dm_step(
    input int lane,
    input int valid,
    input int beat_idx,
    input int sof,
    input int cfg_epoch,
    input int framed,
    input int track,
    input int slip,
    input int slip_repaired,
    input bit [8*24-1:0] xs,
    input bit [8*24-1:0] ys,
    input int mod16,
    input int llr_scale,
    input int llr_scale_16qam,
    input int snr_thresh,
    input int hdr_thresh,
    input int state,
    input int clear,
    input int clear_pending,
    input int snr_win_start,
    input int lock_count,
    input int lol_count,
    input int buf_error,
    input int wd_expired,
    output bit llr_valid,
    output bit [383:0] llr_tdata,
    output bit [10:0] llr_tuser,
    output bit llr_tlast,
    output bit sts_valid,
    output bit [127:0] sts_tdata,
    output bit win_done,
    output bit win_pass
  );

  int              lane;
  longint unsigned checked_llr;
  longint unsigned checked_sts;
  bit              verbose;
  int              model_on;

  // lane index from the first generate index in the instance path
  initial begin
    string path = $sformatf("%m");
    int    open_at = -1;
    lane = 0;
    for (int i = 0; i < path.len(); i++) begin
      if (path.getc(i) == "[" && open_at < 0) open_at = i;
      else if (path.getc(i) == "]" && open_at >= 0) begin
        lane = path.substr(open_at + 1, i - 1).atoi();
        break;
      end
    end
    verbose  = $test$plusargs("verbose");
    // +model=0 runs the RTL alone, for figures measured before a model change
    model_on = 1;
    void'($value$plusargs("model=%d", model_on));
    if (model_on != 0) begin
      osd_dm_attach(lane, CFG.p);
      $display("osd_demap model attached to lane %0d at %s", lane, path);
    end
  end

  always @(posedge clk) begin
    if (model_on != 0 && !rst_n) begin
      osd_dm_reset(lane);
    end else if (model_on != 0) begin
      bit [8*24-1:0] xs;
      bit [8*24-1:0] ys;
      bit            exp_llr_valid;
      bit [   383:0] exp_llr_tdata;
      bit [    10:0] exp_llr_tuser;
      bit            exp_llr_tlast;
      bit            exp_sts_valid;
      bit [   127:0] exp_sts_tdata;
      bit            exp_win_done;
      bit            exp_win_pass;
      xs = '0;
      ys = '0;
      for (int j = 0; j < CFG.p; j++) begin
        xs[24*j+:24] = cpr_beat.x[j];
        ys[24*j+:24] = cpr_beat.y[j];
      end
      osd_dm_lol(lane, int'(ctl.lol));
      osd_dm_step(lane, int'(cpr_beat.valid), int'(cpr_beat.tag.beat_idx), int'(cpr_beat.tag.sof),
                  int'(cpr_beat.tag.cfg_epoch), int'(cpr_beat.tag.framed), int'(cpr_beat.tag.track),
                  int'(cpr_beat.slip), int'(cpr_beat.slip_repaired), xs, ys, int'(ctx_cfg.mod16), int'(ctx_cfg.llr_scale_qpsk),
                  int'(ctx_cfg.llr_scale_16qam), int'(ctx_cfg.snr_thresh), int'(ctx_cfg.hdr_thresh), int'(ctl.state),
                  int'(ctl.clear), int'(ctl.clear_pending), int'(ctl.snr_win_start),
                  int'(cnt.lock_count),
                  int'(cnt.lol_count), int'(buf_error), int'(wd_expired), exp_llr_valid,
                  exp_llr_tdata, exp_llr_tuser, exp_llr_tlast, exp_sts_valid, exp_sts_tdata,
                  exp_win_done, exp_win_pass);

      // LLR stream
      if (llr.tvalid != exp_llr_valid)
        osd_tb_pkg::osd_log::fail(
            $sformatf(
            "osd_demap lane %0d: llr valid %0d, model %0d", lane, llr.tvalid, exp_llr_valid));
      else if (llr.tvalid) begin
        checked_llr++;
        if (384'(llr.tdata) != exp_llr_tdata || 11'(llr.tuser) != exp_llr_tuser || llr.tlast != exp_llr_tlast)
          osd_tb_pkg::osd_log::fail($sformatf(
                                    "osd_demap lane %0d: LLR beat differs\n  rtl   user %h last %0d data %h\n  model user %h last %0d data %h",
                                    lane,
                                    llr.tuser,
                                    llr.tlast,
                                    llr.tdata,
                                    exp_llr_tuser,
                                    exp_llr_tlast,
                                    exp_llr_tdata[CFG.p*48-1:0]
                                    ));
      end

      // status stream
      if (sts.tvalid != exp_sts_valid)
        osd_tb_pkg::osd_log::fail(
            $sformatf(
            "osd_demap lane %0d: status valid %0d, model %0d", lane, sts.tvalid, exp_sts_valid));
      else if (sts.tvalid) begin
        checked_sts++;
        if (verbose) $display("osd_demap lane %0d status %h", lane, sts.tdata);
        if (128'(sts.tdata) != exp_sts_tdata)
          osd_tb_pkg::osd_log::fail($sformatf(
                                    "osd_demap lane %0d: status differs\n  rtl   %h\n  model %h",
                                    lane,
                                    sts.tdata,
                                    exp_sts_tdata
                                    ));
      end

      // short SNR window
      if (snr_win_done != exp_win_done || (snr_win_done && snr_win_pass != exp_win_pass))
        osd_tb_pkg::osd_log::fail($sformatf(
                                  "osd_demap lane %0d: window done %0d pass %0d, model %0d %0d",
                                  lane,
                                  snr_win_done,
                                  snr_win_pass,
                                  exp_win_done,
                                  exp_win_pass
                                  ));
    end
  end

  final
    $display(
        "osd_demap lane %0d: %0d LLR and %0d status beats compared with the model",
        lane,
        checked_llr,
        checked_sts
    );

endmodule

bind osd_demap osd_demap_probe #(
    .CFG(CFG)
) u_demap_probe (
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
    .snr_win_done(snr_win_done),
    .snr_win_pass(snr_win_pass)
);

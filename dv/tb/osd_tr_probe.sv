// =============================================================================
// osd_tr_probe.sv : osd_tr ports checked against the model
// =============================================================================

// Bound to every osd_tr instance. It reads only the ports given in the
// osd_tr document and compares every output every cycle.
module osd_tr_probe
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    clk,
    rst_n,
    ctx_cfg,
    cfg_epoch,
    glb_cfg,
    ctl,
    tr_ctl,
    ft_word,
    sync,
    in_beat,
    tr_beat,
    sf_boundary,
    buf_error,
    wd_expired,
    framed,
    nco_word,
    ted_parity
);

  `include "osd_types.svh"

  input logic clk;
  input logic rst_n;
  input osd_ctx_cfg_t ctx_cfg;
  input logic cfg_epoch;
  input osd_glb_cfg_t glb_cfg;
  input osd_ctx_ctl_t ctl;
  input osd_tr_ctl_t tr_ctl;
  input logic [31:0] ft_word;
  input osd_sync_t sync;
  input osd_in_beat_t in_beat;
  input osd_tr_beat_t tr_beat;
  input logic sf_boundary;
  input logic buf_error;
  input logic wd_expired;
  input logic framed;
  input logic [31:0] nco_word;
  input logic ted_parity;

  import "DPI-C" function void osd_tr_attach(
    input int lane,
    input int p
  );
  import "DPI-C" function void osd_tr_reset(input int lane);
  import "DPI-C" function string osd_model_message();
  import "DPI-C" function int osd_tr_step(
    input int lane,
    input int valid,
    input bit [287:0] xs,
    input bit [287:0] ys,
    input int kp,
    input int ki,
    input int kp_acq,
    input int ki_acq,
    input int cent_kp,
    input int cent_ki,
    input int ted_window,
    input int ted_det_shift,
    input int cfg_epoch,
    input int watchdog_limit,
    input int state,
    input int clear,
    input int cma_entry,
    input int parity_flip,
    input int nco_wr,
    input int nco_word,
    input int cent_valid,
    input int centroid,
    input int ft_word,
    input int sync_valid,
    input int sync_beat_idx,
    input int sync_offset,
    input int out_valid,
    input int out_tag,
    input bit [319:0] out_xs,
    input bit [319:0] out_ys,
    input int sf_boundary,
    input int buf_error,
    input int wd_expired,
    input int framed,
    input int out_nco_word,
    input int out_ted_parity
  );

  function automatic int pack_tag(osd_tag_t tag);
    return int'(tag.beat_idx) | (int'(tag.sof) << 12) | (int'(tag.cfg_epoch) << 13) |
        (int'(tag.nco_epoch) << 14) | (int'(tag.framed) << 17) | (int'(tag.track) << 18) |
        (int'(tag.bank) << 19);
  endfunction

  localparam int REPORT_LIMIT = 10;

  int              lane;
  longint unsigned checked;
  longint unsigned mismatches;
  bit              nofail;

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
    nofail = $test$plusargs("model2_nofail");
    osd_tr_attach(lane, CFG.p);
    $display("osd_tr model attached to lane %0d at %s", lane, path);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      osd_tr_reset(lane);
    end else begin
      if (osd_tr_step(
              lane,
              int'(in_beat.valid),
              288'(in_beat.x),
              288'(in_beat.y),
              int'(ctx_cfg.tr_kp),
              int'(ctx_cfg.tr_ki),
              int'(ctx_cfg.tr_kp_acq),
              int'(ctx_cfg.tr_ki_acq),
              int'(ctx_cfg.cent_kp),
              int'(ctx_cfg.cent_ki),
              int'(ctx_cfg.ted_window),
              int'(ctx_cfg.ted_det_shift),
              int'(cfg_epoch),
              int'(glb_cfg.watchdog_limit),
              int'(ctl.state),
              int'(ctl.clear),
              int'(ctl.cma_entry),
              int'(ctl.parity_flip),
              int'(tr_ctl.nco_wr),
              int'(tr_ctl.nco_word),
              int'(tr_ctl.cent_valid),
              int'(tr_ctl.centroid),
              int'(ft_word),
              int'(sync.valid),
              int'(sync.beat_idx),
              int'(sync.offset),
              int'(tr_beat.valid),
              pack_tag(
                  tr_beat.tag
              ),
              320'(tr_beat.x),
              320'(tr_beat.y),
              int'(sf_boundary),
              int'(buf_error),
              int'(wd_expired),
              int'(framed),
              int'(nco_word),
              int'(ted_parity)
          ) != 0) begin
        mismatches++;
        if (!nofail)
          osd_tb_pkg::osd_log::fail($sformatf("osd_tr lane %0d: %s", lane, osd_model_message()));
        else if (mismatches <= REPORT_LIMIT)
          $display("osd_tr lane %0d mismatch: %s", lane, osd_model_message());
      end else if (tr_beat.valid) checked++;
    end
  end

  final
    $display(
        "osd_tr lane %0d: %0d beats compared with the model, %0d cycles with a mismatch",
        lane,
        checked,
        mismatches
    );

endmodule

bind osd_tr osd_tr_probe #(
    .CFG(CFG)
) u_tr_probe (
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
    .sf_boundary(sf_boundary),
    .buf_error  (buf_error),
    .wd_expired (wd_expired),
    .framed     (framed),
    .nco_word   (nco_word),
    .ted_parity (ted_parity)
);

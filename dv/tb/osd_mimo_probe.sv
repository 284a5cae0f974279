// =============================================================================
// osd_mimo_probe.sv : osd_mimo ports checked against the model
// =============================================================================

// Bound to every osd_mimo instance. It reads only the ports given in the
// osd_mimo document and compares eq_beat, win and bank_rsp every cycle.
module osd_mimo_probe
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    clk,
    rst_n,
    ctx_cfg,
    ctl,
    tr_beat,
    eq_beat,
    dd_ref,
    win,
    bank_req,
    bank_rsp
);

  `include "osd_types.svh"

  input logic clk;
  input logic rst_n;
  input osd_ctx_cfg_t ctx_cfg;
  input osd_ctx_ctl_t ctl;
  input osd_tr_beat_t tr_beat;
  input osd_eq_beat_t eq_beat;
  input osd_dd_ref_t dd_ref;
  input osd_win_t win;
  input osd_bank_req_t bank_req;
  input osd_bank_rsp_t bank_rsp;

  import "DPI-C" function void osd_mimo_attach(
    input int lane,
    input int p,
    input int ntaps
  );
  import "DPI-C" function void osd_mimo_reset(input int lane);
  import "DPI-C" function string osd_model_message();
  import "DPI-C" function int osd_mimo_step(
    input int lane,
    input int valid,
    input int tag,
    input bit [319:0] xs,
    input bit [319:0] ys,
    input int clear,
    input int load,
    input int swap,
    input bit [2015:0] taps,
    input int rot_cfg,
    input int state,
    input int cma_entry,
    input int ref_valid,
    input int ref_tag,
    input bit [95:0] refs,
    input int eq_valid,
    input int eq_tag,
    input bit [191:0] eq_xs,
    input bit [191:0] eq_ys,
    input int win_valid,
    input int win_tag,
    input bit [1679:0] win_samples,
    input int active,
    input int swap_pending,
    input int load_ok
  );

  function automatic int pack_tag(osd_tag_t tag);
    return int'(tag.beat_idx) | (int'(tag.sof) << 12) | (int'(tag.cfg_epoch) << 13) |
        (int'(tag.nco_epoch) << 14) | (int'(tag.framed) << 17) | (int'(tag.track) << 18) |
        (int'(tag.bank) << 19);
  endfunction

  int              lane;
  longint unsigned checked;
  longint unsigned loads;
  longint unsigned swaps;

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
    osd_mimo_attach(lane, CFG.p, CFG.ntaps);
    $display("osd_mimo model attached to lane %0d at %s", lane, path);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      osd_mimo_reset(lane);
    end else begin
      if (osd_mimo_step(
              lane,
              int'(tr_beat.valid),
              pack_tag(
                  tr_beat.tag
              ),
              320'(tr_beat.x),
              320'(tr_beat.y),
              int'(ctl.clear),
              int'(bank_req.load),
              int'(bank_req.swap),
              2016'(bank_req.taps),
              int'(ctx_cfg.rot_step) | (int'(ctx_cfg.rot_leak) << 8),
              int'(ctl.state),
              int'(ctl.cma_entry),
              int'(dd_ref.valid),
              pack_tag(
                  dd_ref.tag
              ),
              96'(dd_ref.ref_rot),
              int'(eq_beat.valid),
              pack_tag(
                  eq_beat.tag
              ),
              192'(eq_beat.x),
              192'(eq_beat.y),
              int'(win.valid),
              pack_tag(
                  win.tag
              ),
              1680'(win.win),
              int'(bank_rsp.active),
              int'(bank_rsp.swap_pending),
              int'(bank_rsp.load_ok)
          ) != 0)
        osd_tb_pkg::osd_log::fail($sformatf("osd_mimo lane %0d: %s", lane, osd_model_message()));
      else if (eq_beat.valid) checked++;
      if (bank_req.load && bank_rsp.load_ok && !ctl.clear) loads++;
      if (bank_req.swap && !ctl.clear) swaps++;
    end
  end

  final
    $display(
        "osd_mimo lane %0d: %0d beats compared with the model, %0d bank loads, %0d swap requests",
        lane,
        checked,
        loads,
        swaps
    );

endmodule

bind osd_mimo osd_mimo_probe #(
    .CFG(CFG)
) u_mimo_probe (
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

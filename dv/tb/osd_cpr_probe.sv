// =============================================================================
// osd_cpr_probe.sv : osd_cpr ports checked against the model
// =============================================================================

// Bound to every osd_cpr instance. It reads only the ports given in the
// osd_cpr document and compares cpr_beat, dd_ref and ft_word every cycle.
module osd_cpr_probe
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    clk,
    rst_n,
    ctx_cfg,
    ctl,
    sync,
    eq_beat,
    cpr_beat,
    dd_ref,
    ft_word
);

  `include "osd_types.svh"

  input logic clk;
  input logic rst_n;
  input osd_ctx_cfg_t ctx_cfg;
  input osd_ctx_ctl_t ctl;
  input osd_sync_t sync;
  input osd_eq_beat_t eq_beat;
  input osd_cpr_beat_t cpr_beat;
  input osd_dd_ref_t dd_ref;
  input logic [31:0] ft_word;

  import "DPI-C" function void osd_cpr_attach(
    input int lane,
    input int p
  );
  import "DPI-C" function void osd_cpr_reset(input int lane);
  import "DPI-C" function string osd_model_message();
  import "DPI-C" function int osd_cpr_step(
    input int lane,
    input int valid,
    input int tag,
    input bit [8*24-1:0] xs,
    input bit [8*24-1:0] ys,
    input int mod16,
    input int window,
    input int trk_step,
    input int trk_step_16qam,
    input int ft_gain,
    input int slip_pilots,
    input int state,
    input int clear,
    input int cma_entry,
    input int sync_valid,
    input int sync_swap,
    input int sync_quad_x,
    input int sync_quad_y,
    input int out_valid,
    input int out_tag,
    input bit [8*24-1:0] out_xs,
    input bit [8*24-1:0] out_ys,
    input int out_quad_x,
    input int out_quad_y,
    input int out_slip,
    input int out_slip_repaired,
    input int ref_valid,
    input int ref_tag,
    input bit [4*24-1:0] ref_rot,
    input int ft_word
  );

  function automatic int pack_tag(osd_tag_t tag);
    return int'(tag.beat_idx) | (int'(tag.sof) << 12) | (int'(tag.cfg_epoch) << 13) |
        (int'(tag.nco_epoch) << 14) | (int'(tag.framed) << 17) | (int'(tag.track) << 18) |
        (int'(tag.bank) << 19);
  endfunction

  int              lane;
  longint unsigned checked;
  longint unsigned ft_differences;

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
    osd_cpr_attach(lane, CFG.p);
    $display("osd_cpr model attached to lane %0d at %s", lane, path);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      osd_cpr_reset(lane);
    end else begin
      bit [8*24-1:0] xs;
      bit [8*24-1:0] ys;
      int            result;
      bit [8*24-1:0] out_xs;
      bit [8*24-1:0] out_ys;
      int            quad_x;
      int            quad_y;
      xs     = '0;
      ys     = '0;
      out_xs = '0;
      out_ys = '0;
      quad_x = 0;
      quad_y = 0;
      for (int j = 0; j < CFG.p; j++) begin
        xs[24*j+:24]     = eq_beat.x[j];
        ys[24*j+:24]     = eq_beat.y[j];
        out_xs[24*j+:24] = cpr_beat.x[j];
        out_ys[24*j+:24] = cpr_beat.y[j];
        quad_x |= int'(cpr_beat.quad_x[j]) << (2 * j);
        quad_y |= int'(cpr_beat.quad_y[j]) << (2 * j);
      end
      result = osd_cpr_step(
        lane,
        int'(eq_beat.valid),
        pack_tag(
          eq_beat.tag
        ),
        xs,
        ys,
        int'(ctx_cfg.mod16),
        int'(ctx_cfg.cpr_window),
        int'(ctx_cfg.trk_step),
        int'(ctx_cfg.trk_step_16qam),
        int'(ctx_cfg.ft_gain),
        int'(ctx_cfg.slip_pilots),
        int'(ctl.state),
        int'(ctl.clear),
        int'(ctl.cma_entry),
        int'(sync.valid),
        int'(sync.swap),
        int'(sync.quad_x),
        int'(sync.quad_y),
        int'(cpr_beat.valid),
        pack_tag(
          cpr_beat.tag
        ),
        out_xs,
        out_ys,
        quad_x,
        quad_y,
        int'(cpr_beat.slip),
        int'(cpr_beat.slip_repaired),
        int'(dd_ref.valid),
        pack_tag(
          dd_ref.tag
        ),
        96'(dd_ref.ref_rot),
        int'(ft_word)
      );
      if (result[0])
        osd_tb_pkg::osd_log::fail(
            $sformatf(
            "osd_cpr lane %0d beat %0d: %s", lane, cpr_beat.tag.beat_idx, osd_model_message()));
      else if (cpr_beat.valid) checked++;
      if (result[1]) begin
        if (ft_differences == 0)
          osd_tb_pkg::osd_log::fail(
              $sformatf("osd_cpr lane %0d: first ft_word difference:%s", lane, osd_model_message()
              ));
        ft_differences++;
      end
    end
  end

  final
    $display(
        "osd_cpr lane %0d: %0d beats compared with the model, %0d cycles with ft_word different",
        lane,
        checked,
        ft_differences
    );

endmodule

bind osd_cpr osd_cpr_probe #(
    .CFG(CFG)
) u_cpr_probe (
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

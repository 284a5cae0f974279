// =============================================================================
// osd_acq_probe.sv : osd_acq ports checked against the model
// =============================================================================

// Bound to the osd_acq instance. It steps the model from the unit inputs and
// compares foe_rsp, sync, hdr_sf_miss, hdr_shift, sing_done and sing_flag
// every cycle. Fields are passed as int arrays in the layout of the
// shared-unit section of osd_dpi.cpp.
module osd_acq_probe
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    clk,
    rst_n,
    glb_cfg,
    ctx_cfg,
    ctl,
    foe_req,
    eq_beat,
    foe_rsp,
    cpr_beat,
    nco_epoch,
    sync,
    hdr_sf_miss,
    hdr_shift,
    rpt,
    sing_check,
    sing_done,
    sing_flag
);

  `include "osd_types.svh"

  input logic clk;
  input logic rst_n;
  input osd_glb_cfg_t glb_cfg;
  input osd_ctx_cfg_t [CFG.nsc-1:0] ctx_cfg;
  input osd_ctx_ctl_t [CFG.nsc-1:0] ctl;
  input logic [CFG.nsc-1:0] foe_req;
  input osd_eq_beat_t [CFG.nsc-1:0] eq_beat;
  input osd_foe_rsp_t foe_rsp;
  input osd_cpr_beat_t [CFG.nsc-1:0] cpr_beat;
  input logic [CFG.nsc-1:0][NCO_EPOCH_W-1:0] nco_epoch;
  input osd_sync_t [CFG.nsc-1:0] sync;
  input logic [CFG.nsc-1:0] hdr_sf_miss;
  input logic [CFG.nsc-1:0][1:0] hdr_shift;
  input osd_upd_rpt_t [CFG.nsc-1:0] rpt;
  input logic [CFG.nsc-1:0] sing_check;
  input logic [CFG.nsc-1:0] sing_done;
  input logic [CFG.nsc-1:0] sing_flag;

  // ---------------------------------------------------------------------------
  // Field layout, shared with osd_dpi.cpp
  // ---------------------------------------------------------------------------
  localparam int AI_CTX = 32;
  localparam int AI_STRIDE = 48;
  localparam int AO_CTX = 8;
  localparam int AO_STRIDE = 16;
  localparam int REPORT_LIMIT = 10;

  int report_limit = REPORT_LIMIT;
  int summary_every = 0;
  initial void'($value$plusargs("model2_summary=%d", summary_every));
  initial void'($value$plusargs("model2_limit=%d", report_limit));

  import "DPI-C" function void osd_acq_attach(
    input int nsc,
    input int p
  );
  import "DPI-C" function void osd_acq_reset();
  import "DPI-C" function int osd_acq_step(
    input int iv[256],
    input int ov[128]
  );
  import "DPI-C" function void osd_acq_counts(
    output longint syncs,
    output longint shifts,
    output longint misses,
    output longint services,
    output longint responses,
    output longint checks
  );
  import "DPI-C" function string osd_shared_message();

  int              iv         [256];
  int              ov         [128];
  longint unsigned cycle;
  longint unsigned mismatches;

  initial begin
    osd_acq_attach(CFG.nsc, CFG.p);
    $display("osd_acq model attached at %m");
  end

  function automatic int pack_tag(osd_tag_t tag);
    return int'(tag.beat_idx) | (int'(tag.sof) << 12) | (int'(tag.cfg_epoch) << 13) |
        (int'(tag.nco_epoch) << 14) | (int'(tag.framed) << 17) | (int'(tag.track) << 18) |
        (int'(tag.bank) << 19);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      osd_acq_reset();
      cycle = 0;
    end else begin
      for (int i = 0; i < 256; i++) iv[i] = 0;
      for (int i = 0; i < 128; i++) ov[i] = 0;
      iv[23] = int'(glb_cfg.foe_limit);
      iv[24] = int'(glb_cfg.foe_thresh);
      iv[25] = int'(glb_cfg.sing_thresh);
      for (int c = 0; c < CFG.nsc; c++) begin
        automatic int b = AI_CTX + AI_STRIDE * c;
        automatic int o = AO_CTX + AO_STRIDE * c;
        iv[b+0]  = int'(ctl[c].state);
        iv[b+1]  = int'(ctl[c].mode);
        iv[b+2]  = int'(ctl[c].clear);
        iv[b+3]  = int'(ctl[c].cma_entry);
        iv[b+4]  = int'(foe_req[c]);
        iv[b+5]  = int'(eq_beat[c].valid);
        iv[b+6]  = pack_tag(eq_beat[c].tag);
        iv[b+7]  = int'(cpr_beat[c].valid);
        iv[b+8]  = pack_tag(cpr_beat[c].tag);
        iv[b+9]  = int'(cpr_beat[c].quad_x);
        iv[b+10] = int'(cpr_beat[c].quad_y);
        iv[b+11] = int'(sing_check[c]);
        iv[b+40] = int'(ctx_cfg[c].sync_thresh);
        iv[b+41] = int'(nco_epoch[c]);
        iv[b+42] = int'(ctl[c].search_hold);
        for (int f = 0; f < 4; f++) begin
          iv[b+12+2*f]   = int'(rpt[c].dc[f].re);
          iv[b+12+2*f+1] = int'(rpt[c].dc[f].im);
        end
        for (int j = 0; j < CFG.p; j++) begin
          iv[b+20+2*j]   = int'(eq_beat[c].x[j].re);
          iv[b+20+2*j+1] = int'(eq_beat[c].x[j].im);
        end
        ov[o+0] = int'(sync[c].valid);
        ov[o+1] = int'(sync[c].beat_idx);
        ov[o+2] = int'(sync[c].offset);
        ov[o+3] = int'(sync[c].swap);
        ov[o+4] = int'(sync[c].quad_x);
        ov[o+5] = int'(sync[c].quad_y);
        ov[o+6] = int'(hdr_sf_miss[c]);
        ov[o+7] = int'(hdr_shift[c]);
        ov[o+8] = int'(sing_done[c]);
        ov[o+9] = int'(sing_flag[c]);
      end
      ov[0] = int'(foe_rsp.valid);
      ov[1] = int'(foe_rsp.ctx);
      ov[2] = int'(foe_rsp.ok);
      ov[3] = int'(foe_rsp.at_edge);
      ov[4] = int'(foe_rsp.freq);

      if (osd_acq_step(iv, ov) != 0) begin
        mismatches++;
        if (mismatches <= report_limit)
          $display(
              "MODEL2 osd_acq mismatch cycle %0d (%0t):%s", cycle, $time, osd_shared_message()
          );
        if (mismatches == 1 && !$test$plusargs("model2_nofail"))
          osd_tb_pkg::osd_log::fail($sformatf("osd_acq: model mismatch at cycle %0d", cycle));
      end
      cycle++;
      if (summary_every != 0 && cycle % summary_every == 0) summary();
    end
  end

  task automatic summary();
    longint syncs, shifts, misses, services, responses, checks;
    osd_acq_counts(syncs, shifts, misses, services, responses, checks);
    $display("osd_acq model: %0d cycles compared, %0d with a mismatch", cycle, mismatches);
    $display(
        "osd_acq model: %0d syncs, %0d shifts, %0d miss pulses, %0d services, %0d responses, %0d checks",
        syncs, shifts, misses, services, responses, checks);
  endtask

  final summary();

endmodule

bind osd_acq osd_acq_probe #(
    .CFG(CFG)
) u_acq_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .glb_cfg    (glb_cfg),
    .ctx_cfg    (ctx_cfg),
    .ctl        (ctl),
    .foe_req    (foe_req),
    .eq_beat    (eq_beat),
    .foe_rsp    (foe_rsp),
    .cpr_beat   (cpr_beat),
    .nco_epoch  (nco_epoch),
    .sync       (sync),
    .hdr_sf_miss(hdr_sf_miss),
    .hdr_shift  (hdr_shift),
    .rpt        (rpt),
    .sing_check (sing_check),
    .sing_done  (sing_done),
    .sing_flag  (sing_flag)
);

// =============================================================================
// osd_upd_probe.sv : osd_upd ports checked against the model
// =============================================================================

// Bound to the osd_upd instance. It steps the model from the unit inputs and
// compares bank_req, tr_ctl and rpt every cycle. Fields are passed as int
// arrays in the layout of the shared-unit section of osd_dpi.cpp.
module osd_upd_probe
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    clk,
    rst_n,
    ctx_cfg,
    ctl,
    sched,
    cmd,
    win,
    dd_ref,
    bank_req,
    bank_rsp,
    tr_ctl,
    rpt,
    ted_parity
);

  `include "osd_types.svh"

  input logic clk;
  input logic rst_n;
  input osd_ctx_cfg_t [CFG.nsc-1:0] ctx_cfg;
  input osd_ctx_ctl_t [CFG.nsc-1:0] ctl;
  input osd_sched_t sched;
  input osd_cmd_t [CFG.nsc-1:0] cmd;
  input osd_win_t [CFG.nsc-1:0] win;
  input osd_dd_ref_t [CFG.nsc-1:0] dd_ref;
  input osd_bank_req_t [CFG.nsc-1:0] bank_req;
  input osd_bank_rsp_t [CFG.nsc-1:0] bank_rsp;
  input osd_tr_ctl_t [CFG.nsc-1:0] tr_ctl;
  input osd_upd_rpt_t [CFG.nsc-1:0] rpt;
  input logic [CFG.nsc-1:0] ted_parity;

  // ---------------------------------------------------------------------------
  // Field layout, shared with osd_dpi.cpp
  // ---------------------------------------------------------------------------
  localparam int UI_CTX = 8;
  localparam int UI_STRIDE = 48;
  localparam int UO_STRIDE = 24;
  localparam int DATA_STRIDE = 200;
  localparam int REPORT_LIMIT = 10;

  int report_limit = REPORT_LIMIT;
  int summary_every = 0;
  initial void'($value$plusargs("model2_summary=%d", summary_every));
  initial void'($value$plusargs("model2_limit=%d", report_limit));

  import "DPI-C" function void osd_upd_attach(
    input int nsc,
    input int p,
    input int ntaps,
    input int slot_cycles,
    input int lead
  );
  import "DPI-C" function void osd_upd_reset();
  import "DPI-C" function int osd_upd_step(
    input int iv[256],
    input int wv[800],
    input int ov[128],
    input int tv[800]
  );
  import "DPI-C" function void osd_upd_counts(
    output longint issued,
    output longint landed,
    output longint loads,
    output longint commands
  );
  import "DPI-C" function string osd_shared_message();

  int              iv           [256];
  int              wv           [800];
  int              ov           [128];
  int              tv           [800];
  longint unsigned cycle;
  longint unsigned mismatches;
  longint unsigned slot_reports;

  initial begin
    osd_upd_attach(CFG.nsc, CFG.p, CFG.ntaps, CFG.slot_cycles, CFG.lead);
    $display("osd_upd model attached at %m");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      osd_upd_reset();
      cycle = 0;
    end else begin
      for (int i = 0; i < 256; i++) iv[i] = 0;
      for (int i = 0; i < 128; i++) ov[i] = 0;
      iv[0] = int'(sched.slot_start);
      iv[1] = int'(sched.slot_idx);
      iv[2] = int'(sched.next_valid);
      iv[3] = int'(sched.next_ctx);
      iv[4] = int'(sched.now_valid);
      iv[5] = int'(sched.now_ctx);
      for (int c = 0; c < CFG.nsc; c++) begin
        automatic int b = UI_CTX + UI_STRIDE * c;
        automatic int o = UO_STRIDE * c;
        iv[b+0]  = int'(ctx_cfg[c].enable);
        iv[b+1]  = int'(ctx_cfg[c].mod16);
        iv[b+2]  = int'(ctx_cfg[c].step_cma);
        iv[b+3]  = int'(ctx_cfg[c].step_rde);
        iv[b+4]  = int'(ctx_cfg[c].step_dd);
        iv[b+5]  = int'(ctx_cfg[c].miss_limit);
        iv[b+6]  = int'(ctx_cfg[c].cma_thresh);
        iv[b+7]  = int'(ctx_cfg[c].cma_updates);
        iv[b+8]  = int'(ctx_cfg[c].rde_updates);
        iv[b+9]  = int'(ctx_cfg[c].dd_updates);
        iv[b+10] = int'(ctl[c].state);
        iv[b+11] = int'(ctl[c].mode);
        iv[b+12] = int'(ctl[c].clear);
        iv[b+13] = int'(ctl[c].cma_entry);
        iv[b+14] = int'(cmd[c].init);
        iv[b+15] = int'(cmd[c].orth);
        iv[b+16] = int'(cmd[c].apply_freq);
        iv[b+17] = int'(cmd[c].freq);
        iv[b+18] = int'(cmd[c].shift_row);
        iv[b+19] = int'(win[c].valid);
        iv[b+20] = pack_tag(win[c].tag);
        iv[b+21] = int'(dd_ref[c].valid);
        iv[b+22] = pack_tag(dd_ref[c].tag);
        for (int q = 0; q < 2; q++)
        for (int p = 0; p < 2; p++) begin
          iv[b+23+2*(2*q+p)]   = int'(dd_ref[c].ref_rot[q][p].re);
          iv[b+23+2*(2*q+p)+1] = int'(dd_ref[c].ref_rot[q][p].im);
        end
        iv[b+31] = int'(bank_rsp[c].active);
        iv[b+32] = int'(bank_rsp[c].swap_pending);
        iv[b+33] = int'(bank_rsp[c].load_ok);
        iv[b+34] = int'(ted_parity[c]);
        iv[b+40] = int'(ctx_cfg[c].step_cma_16qam);
        iv[b+41] = int'(ctx_cfg[c].step_dd_16qam);
        for (int q = 0; q < 2; q++)
        for (int p = 0; p < 2; p++)
        for (int k = 0; k < CFG.ntaps; k++) begin
          wv[DATA_STRIDE*c+((q*2+p)*CFG.ntaps+k)*2]   = int'(win[c].win[q][p][k].re);
          wv[DATA_STRIDE*c+((q*2+p)*CFG.ntaps+k)*2+1] = int'(win[c].win[q][p][k].im);
        end

        ov[o+0] = int'(bank_req[c].load);
        ov[o+1] = int'(bank_req[c].swap);
        ov[o+2] = int'(tr_ctl[c].nco_wr);
        ov[o+3] = int'(tr_ctl[c].nco_word);
        ov[o+4] = int'(tr_ctl[c].cent_valid);
        ov[o+5] = int'(tr_ctl[c].centroid);
        for (int f = 0; f < 4; f++) begin
          ov[o+6+2*f]   = int'(rpt[c].dc[f].re);
          ov[o+6+2*f+1] = int'(rpt[c].dc[f].im);
        end
        ov[o+14] = int'(rpt[c].slot_done);
        ov[o+15] = int'(rpt[c].err_energy);
        ov[o+16] = int'(rpt[c].updates);
        ov[o+17] = int'(rpt[c].cmd_done);
        ov[o+18] = int'(rpt[c].freq_done);
        ov[o+19] = int'(rpt[c].spread);
        for (int f = 0; f < 4; f++)
        for (int k = 0; k < CFG.ntaps; k++) begin
          tv[DATA_STRIDE*c+(f*CFG.ntaps+k)*2]   = int'(bank_req[c].taps[f][k].re);
          tv[DATA_STRIDE*c+(f*CFG.ntaps+k)*2+1] = int'(bank_req[c].taps[f][k].im);
        end
        if (rpt[c].slot_done) slot_reports++;
      end

      if (osd_upd_step(iv, wv, ov, tv) != 0) begin
        mismatches++;
        if (mismatches <= report_limit)
          $display(
              "MODEL2 osd_upd mismatch cycle %0d (%0t):%s", cycle, $time, osd_shared_message()
          );
        if (mismatches == 1 && !$test$plusargs("model2_nofail"))
          osd_tb_pkg::osd_log::fail($sformatf("osd_upd: model mismatch at cycle %0d", cycle));
      end
      cycle++;
      if (summary_every != 0 && cycle % summary_every == 0) summary();
    end
  end

  function automatic int pack_tag(osd_tag_t tag);
    return int'(tag.beat_idx) | (int'(tag.sof) << 12) | (int'(tag.cfg_epoch) << 13) |
        (int'(tag.nco_epoch) << 14) | (int'(tag.framed) << 17) | (int'(tag.track) << 18) |
        (int'(tag.bank) << 19);
  endfunction

  task automatic summary();
    longint issued, landed, loads, commands;
    osd_upd_counts(issued, landed, loads, commands);
    $display("osd_upd model: %0d cycles compared, %0d with a mismatch", cycle, mismatches);
    $display(
        "osd_upd model: %0d updates issued, %0d landed, %0d loads, %0d commands, %0d slot reports",
        issued, landed, loads, commands, slot_reports);
  endtask

  final summary();

endmodule

bind osd_upd osd_upd_probe #(
    .CFG(CFG)
) u_upd_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_cfg   (ctx_cfg),
    .ctl       (ctl),
    .sched     (sched),
    .cmd       (cmd),
    .win       (win),
    .dd_ref    (dd_ref),
    .bank_req  (bank_req),
    .bank_rsp  (bank_rsp),
    .tr_ctl    (tr_ctl),
    .rpt       (rpt),
    .ted_parity(ted_parity)
);

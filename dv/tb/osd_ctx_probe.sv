// =============================================================================
// osd_ctx_probe.sv : osd_ctx ports checked against the model
// =============================================================================

// Bound to the osd_ctx instance. It steps the model from the unit inputs and
// compares every output every cycle. Fields are passed as int arrays in the
// layout of the shared-unit section of osd_dpi.cpp.
module osd_ctx_probe
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    clk,
    rst_n,
    glb_cfg,
    ctx_cfg,
    reset_req,
    table_take,
    evt,
    rpt,
    foe_rsp,
    sync,
    hdr_sf_miss,
    hdr_shift,
    sing_done,
    sing_flag,
    ctl,
    sched,
    cmd,
    foe_req,
    sing_check,
    cnt,
    lol,
    foe_word
);

  input logic clk;
  input logic rst_n;
  input osd_glb_cfg_t glb_cfg;
  input osd_ctx_cfg_t [CFG.nsc-1:0] ctx_cfg;
  input logic [CFG.nsc-1:0] reset_req;
  input logic table_take;
  input osd_lane_evt_t [CFG.nsc-1:0] evt;
  input osd_upd_rpt_t [CFG.nsc-1:0] rpt;
  input osd_foe_rsp_t foe_rsp;
  input osd_sync_t [CFG.nsc-1:0] sync;
  input logic [CFG.nsc-1:0] hdr_sf_miss;
  input logic [CFG.nsc-1:0][1:0] hdr_shift;
  input logic [CFG.nsc-1:0] sing_done;
  input logic [CFG.nsc-1:0] sing_flag;
  input osd_ctx_ctl_t [CFG.nsc-1:0] ctl;
  input osd_sched_t sched;
  input osd_cmd_t [CFG.nsc-1:0] cmd;
  input logic [CFG.nsc-1:0] foe_req;
  input logic [CFG.nsc-1:0] sing_check;
  input osd_ctx_cnt_t [CFG.nsc-1:0] cnt;
  input logic [CFG.nsc-1:0] lol;
  input logic [CFG.nsc-1:0][NCO_W-1:0] foe_word;

  // ---------------------------------------------------------------------------
  // Field layout, shared with osd_dpi.cpp
  // ---------------------------------------------------------------------------
  localparam int G_COUNT = 32;
  localparam int CI_CTX = 40;
  localparam int CI_STRIDE = 32;
  localparam int CO_CTX = 8;
  localparam int CO_STRIDE = 20;
  localparam int REPORT_LIMIT = 10;

  int report_limit = REPORT_LIMIT;
  int summary_every = 0;
  initial void'($value$plusargs("model2_summary=%d", summary_every));
  initial void'($value$plusargs("model2_limit=%d", report_limit));

  import "DPI-C" function void osd_ctx_attach(
    input int nsc,
    input int slot_cycles,
    input int lead
  );
  import "DPI-C" function void osd_ctx_reset();
  import "DPI-C" function int osd_ctx_step(
    input int iv[256],
    input int ov[256]
  );
  import "DPI-C" function string osd_shared_message();
  import "DPI-C" function void osd_shared_skip(input string field);

  int                            iv         [256];
  int                            ov         [256];
  longint unsigned               cycle;
  longint unsigned               mismatches;
  longint unsigned               served     [  4];
  int                            states_seen[  4];

  bit                            trace;
  osd_ctx_ctl_t    [CFG.nsc-1:0] ctl_prev;

  initial begin
    string skip;
    trace = $test$plusargs("model2_trace");
    if ($value$plusargs("model2_skip=%s", skip)) osd_shared_skip(skip);
    osd_ctx_attach(CFG.nsc, CFG.slot_cycles, CFG.lead);
    $display("osd_ctx model attached at %m");
  end

  function automatic void pack_cfg(int base, osd_ctx_cfg_t c);
    iv[base+0] = int'(c.enable);
    iv[base+1] = int'(c.mod16);
    iv[base+2] = int'(c.mod16 ? c.step_cma_16qam : c.step_cma);
    iv[base+3] = int'(c.step_rde);
    iv[base+4] = int'(c.mod16 ? c.step_dd_16qam : c.step_dd);
    iv[base+5] = int'(c.miss_limit);
    iv[base+6] = int'(c.cma_thresh);
    iv[base+7] = int'(c.cma_updates);
    iv[base+8] = int'(c.rde_updates);
    iv[base+9] = int'(c.dd_updates);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      osd_ctx_reset();
      cycle = 0;
    end else begin
      for (int i = 0; i < 256; i++) begin
        iv[i] = 0;
        ov[i] = 0;
      end

      // global inputs
      for (int s = 0; s < ROUND_SLOTS; s++)
      iv[s] = int'({glb_cfg.slot_table[s].reserved, glb_cfg.slot_table[s].ctx});
      for (int c = 0; c < MAX_NSC; c++) iv[16+c] = int'(glb_cfg.cap[c]);
      iv[20] = int'(glb_cfg.backoff_base);
      iv[21] = int'(glb_cfg.backoff_limit);
      iv[22] = int'(glb_cfg.acq_window);
      iv[23] = int'(glb_cfg.foe_limit);
      iv[24] = int'(glb_cfg.foe_thresh);
      iv[25] = int'(glb_cfg.sing_thresh);
      iv[G_COUNT+0] = int'(foe_rsp.valid);
      iv[G_COUNT+1] = int'(foe_rsp.ctx);
      iv[G_COUNT+2] = int'(foe_rsp.ok);
      iv[G_COUNT+3] = int'(foe_rsp.at_edge);
      iv[G_COUNT+4] = int'(foe_rsp.freq);

      // per-context inputs
      for (int c = 0; c < CFG.nsc; c++) begin
        automatic int b = CI_CTX + CI_STRIDE * c;
        pack_cfg(b, ctx_cfg[c]);
        iv[b+10] = int'(reset_req[c]);
        iv[b+11] = int'(evt[c].sf_closed);
        iv[b+12] = int'(evt[c].llr_open);
        iv[b+13] = int'(evt[c].hdr_miss);
        iv[b+14] = int'(evt[c].snr_low);
        iv[b+15] = int'(evt[c].snr_win_done);
        iv[b+16] = int'(evt[c].snr_win_pass);
        iv[b+17] = int'(evt[c].buf_error);
        iv[b+18] = int'(evt[c].wd_expired);
        iv[b+19] = int'(rpt[c].slot_done);
        iv[b+20] = int'(rpt[c].err_energy);
        iv[b+21] = int'(rpt[c].updates);
        iv[b+22] = int'(rpt[c].freq_done);
        iv[b+23] = int'(sync[c].valid);
        iv[b+24] = int'(hdr_sf_miss[c]);
        iv[b+25] = int'(hdr_shift[c]);
        iv[b+26] = int'(sing_done[c]);
        iv[b+27] = int'(sing_flag[c]);
        iv[b+28] = int'(rpt[c].spread);
      end

      // outputs
      ov[0] = int'(table_take);
      ov[1] = int'(sched.slot_start);
      ov[2] = int'(sched.slot_idx);
      ov[3] = int'(sched.next_valid);
      ov[4] = int'(sched.next_ctx);
      ov[5] = int'(sched.now_valid);
      ov[6] = int'(sched.now_ctx);
      for (int c = 0; c < CFG.nsc; c++) begin
        automatic int b = CO_CTX + CO_STRIDE * c;
        ov[b+0]  = int'(ctl[c].state);
        ov[b+1]  = int'(ctl[c].mode);
        ov[b+2]  = int'(ctl[c].clear);
        ov[b+3]  = int'(ctl[c].cma_entry);
        ov[b+4]  = int'(ctl[c].snr_win_start);
        ov[b+5]  = int'(cmd[c].init);
        ov[b+6]  = int'(cmd[c].orth);
        ov[b+7]  = int'(cmd[c].apply_freq);
        ov[b+8]  = int'(cmd[c].freq);
        ov[b+9]  = int'(cmd[c].shift_row);
        ov[b+10] = int'(foe_req[c]);
        ov[b+11] = int'(sing_check[c]);
        ov[b+12] = int'(cnt[c].lock_count);
        ov[b+13] = int'(cnt[c].lol_count);
        ov[b+14] = int'(cnt[c].attempts);
        ov[b+15] = int'(cnt[c].failures);
        ov[b+16] = int'(foe_word[c]);
        ov[b+17] = int'(lol[c]);
        ov[b+18] = int'(ctl[c].clear_pending);
        ov[b+19] = int'(ctl[c].parity_flip);
        ov[104+c] = int'(ctl[c].search_hold);
        ov[108+c] = int'(ctl[c].lol);
        states_seen[c] |= 1 << int'(ctl[c].state);
      end
      if (sched.now_valid) served[sched.now_ctx]++;
      if (trace && ctl != ctl_prev)
        $display(
            "MODEL2 osd_ctx trace cycle %0d: slot %0d next %0d/%0d now %0d/%0d state %p",
            cycle,
            sched.slot_idx,
            sched.next_valid,
            sched.next_ctx,
            sched.now_valid,
            sched.now_ctx,
            ctl
        );
      ctl_prev = ctl;

      if (osd_ctx_step(iv, ov) != 0) begin
        mismatches++;
        if (mismatches <= report_limit)
          $display(
              "MODEL2 osd_ctx mismatch cycle %0d (%0t):%s", cycle, $time, osd_shared_message()
          );
        if (mismatches == 1 && !$test$plusargs("model2_nofail"))
          osd_tb_pkg::osd_log::fail($sformatf("osd_ctx: model mismatch at cycle %0d", cycle));
      end
      cycle++;
      if (summary_every != 0 && cycle % summary_every == 0) summary();
    end
  end

  task automatic summary();
    $display("osd_ctx model: %0d cycles compared, %0d with a mismatch", cycle, mismatches);
    for (int c = 0; c < CFG.nsc; c++)
      $display(
          "osd_ctx model: context %0d served %0d slots, states seen %06b (bit = state code)",
          c,
          served[c],
          states_seen[c]
      );
  endtask

  final summary();

endmodule

bind osd_ctx osd_ctx_probe #(
    .CFG(CFG)
) u_ctx_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .glb_cfg    (glb_cfg),
    .ctx_cfg    (ctx_cfg),
    .reset_req  (reset_req),
    .table_take (table_take),
    .evt        (evt),
    .rpt        (rpt),
    .foe_rsp    (foe_rsp),
    .sync       (sync),
    .hdr_sf_miss(hdr_sf_miss),
    .hdr_shift  (hdr_shift),
    .sing_done  (sing_done),
    .sing_flag  (sing_flag),
    .ctl        (ctl),
    .sched      (sched),
    .cmd        (cmd),
    .foe_req    (foe_req),
    .sing_check (sing_check),
    .cnt        (cnt),
    .lol        (lol),
    .foe_word   (foe_word)
);

// =============================================================================
// tb_osd_mimo.sv : osd_mimo alone against the model
// =============================================================================

module tb_osd_mimo #(
    parameter int P     = 4,
    parameter int NTAPS = 7
);

  timeunit 1ps; timeprecision 1ps;

  import osd_pkg::*;
  import osd_tb_pkg::*;

  localparam osd_cfg_t CFG = '{nsc: 1, p: P, ntaps: NTAPS, slot_cycles: 16, lead: 4};

  `include "osd_types.svh"

  // ---------------------------------------------------------------------------
  // Clock and device
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1250 clk = ~clk;
  end

  osd_ctx_cfg_t  ctx_cfg;
  osd_ctx_ctl_t  ctl;
  osd_tr_beat_t  tr_beat;
  osd_eq_beat_t  eq_beat;
  osd_dd_ref_t   dd_ref;
  osd_win_t      win;
  osd_bank_req_t bank_req;
  osd_bank_rsp_t bank_rsp;

  osd_mimo #(
      .CFG       (CFG),
      .tr_beat_t (osd_tr_beat_t),
      .eq_beat_t (osd_eq_beat_t),
      .win_t     (osd_win_t),
      .dd_ref_t  (osd_dd_ref_t),
      .bank_req_t(osd_bank_req_t),
      .bank_rsp_t(osd_bank_rsp_t)
  ) u_mimo (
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

  // ---------------------------------------------------------------------------
  // Stimulus: random samples, random loads and swaps, clears, references
  // ---------------------------------------------------------------------------
  osd_rng   rng;
  int       beat_idx;
  osd_tag_t eq_tags[$];

  // References return for the beats on eq_beat after a lag of a few beats,
  // some with a wrong beat index, around the outputs so the errors stay small
  always @(posedge clk) begin
    if (eq_beat.valid) eq_tags.push_back(eq_beat.tag);
  end

  task automatic drive_ref();
    dd_ref = '0;
    if (eq_tags.size() < 4 || rng.range(0, 9) < 2) return;
    dd_ref.valid = 1'b1;
    dd_ref.tag   = eq_tags.pop_front();
    if (rng.range(0, 49) == 0) dd_ref.tag.beat_idx = dd_ref.tag.beat_idx + 12'd1;
    for (int pick = 0; pick < 2; pick++)
    for (int pol = 0; pol < 2; pol++)
    dd_ref.ref_rot[pick][pol] = {12'(rng.range(-400, 400)), 12'(rng.range(-400, 400))};
    while (eq_tags.size() > 8) void'(eq_tags.pop_front());
  endtask

  task automatic drive(bit valid);
    tr_beat = '0;
    tr_beat.valid = valid;
    if (!valid) return;
    tr_beat.tag.beat_idx = 12'(beat_idx);
    tr_beat.tag.sof      = beat_idx == 0;
    for (int s = 0; s < 2 * P; s++) begin
      tr_beat.x[s] = {10'(rng.range(-512, 511)), 10'(rng.range(-512, 511))};
      tr_beat.y[s] = {10'(rng.range(-512, 511)), 10'(rng.range(-512, 511))};
    end
    beat_idx = (beat_idx + 1) % (8192 / P);
  endtask

  initial begin
    int unsigned seed = 1;
    int          cycles = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    rng = new(64'(seed));
    rst_n = 1'b0;
    ctl = '0;
    ctl.state = LOCK_SYNC;
    ctx_cfg = '0;
    ctx_cfg.rot_step = 5'd6;
    ctx_cfg.rot_leak = 5'd10;
    dd_ref = '0;
    tr_beat = '0;
    bank_req = '0;
    beat_idx = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      ctl.clear = rng.range(0, 2999) == 0;
      ctl.cma_entry = rng.range(0, 1999) == 0;
      if (rng.range(0, 499) == 0) ctl.state = osd_lock_e'(rng.range(1, 4));
      if (rng.range(0, 999) == 0) begin
        ctx_cfg.rot_step = 5'(rng.range(0, 12));
        ctx_cfg.rot_leak = 5'(rng.range(0, 16));
      end
      drive_ref();
      bank_req.load = rng.range(0, 9) == 0;
      bank_req.swap = rng.range(0, 7) == 0;
      if (bank_req.load)
        for (int f = 0; f < 4; f++)
        for (int k = 0; k < NTAPS; k++)
        bank_req.taps[f][k] = {12'(rng.range(-2048, 2047)), 12'(rng.range(-2048, 2047))};
      drive(rng.range(0, 999) < 977);
    end
    tr_beat  = '0;
    bank_req = '0;
    dd_ref   = '0;
    repeat (20) @(negedge clk);
    if (osd_log::errors != 0) $fatal(1, "TEST FAILED with %0d errors", osd_log::errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2500 * 400000);
    $fatal(1, "watchdog");
  end

endmodule

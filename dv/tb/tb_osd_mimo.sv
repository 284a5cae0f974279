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

  osd_ctx_ctl_t  ctl;
  osd_tr_beat_t  tr_beat;
  osd_eq_beat_t  eq_beat;
  osd_win_t      win;
  osd_bank_req_t bank_req;
  osd_bank_rsp_t bank_rsp;

  osd_mimo #(
      .CFG       (CFG),
      .tr_beat_t (osd_tr_beat_t),
      .eq_beat_t (osd_eq_beat_t),
      .win_t     (osd_win_t),
      .bank_req_t(osd_bank_req_t),
      .bank_rsp_t(osd_bank_rsp_t)
  ) u_mimo (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl),
      .tr_beat (tr_beat),
      .eq_beat (eq_beat),
      .win     (win),
      .bank_req(bank_req),
      .bank_rsp(bank_rsp)
  );

  // ---------------------------------------------------------------------------
  // Stimulus: random samples, random loads and swaps, clears
  // ---------------------------------------------------------------------------
  osd_rng rng;
  int     beat_idx;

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
    tr_beat = '0;
    bank_req = '0;
    beat_idx = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      ctl.clear = rng.range(0, 2999) == 0;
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

// =============================================================================
// tb_osd_cpr.sv : osd_cpr alone against the model
// =============================================================================

module tb_osd_cpr #(
    parameter int P = 4
);

  timeunit 1ps; timeprecision 1ps;

  import osd_pkg::*;
  import osd_tb_pkg::*;

  localparam osd_cfg_t CFG = '{nsc: 1, p: P, ntaps: 7, slot_cycles: 16, lead: 4};
  localparam int LAST = SF_SYMBOLS / P - 1;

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

  osd_ctx_cfg_t         ctx_cfg;
  osd_ctx_ctl_t         ctl;
  osd_sync_t            sync;
  osd_eq_beat_t         eq_beat;
  osd_cpr_beat_t        cpr_beat;
  osd_dd_ref_t          dd_ref;
  logic signed   [31:0] ft_word;

  osd_cpr #(
      .CFG       (CFG),
      .eq_beat_t (osd_eq_beat_t),
      .cpr_beat_t(osd_cpr_beat_t),
      .dd_ref_t  (osd_dd_ref_t)
  ) u_cpr (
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

  // ---------------------------------------------------------------------------
  // Stimulus: constellation points turned by a drifting phase, with noise
  // ---------------------------------------------------------------------------
  osd_rng rng;
  int     beat_idx;
  bit     epoch;
  real    phase;
  real    drift;

  function automatic logic signed [11:0] clip12(real v);
    int i = int'(v);
    return 12'(i > 2047 ? 2047 : (i < -2048 ? -2048 : i));
  endfunction

  function automatic osd_sym_t point(bit mod16, int noise, real turn);
    real re = mod16 ? real'(rng.range(0, 3) * 256 - 384) : real'(rng.range(0, 1) * 768 - 384);
    real im = mod16 ? real'(rng.range(0, 3) * 256 - 384) : real'(rng.range(0, 1) * 768 - 384);
    real c = $cos(turn);
    real s = $sin(turn);
    osd_sym_t out;
    out.re = clip12(re * c - im * s + real'(rng.range(-noise, noise)));
    out.im = clip12(re * s + im * c + real'(rng.range(-noise, noise)));
    return out;
  endfunction

  task automatic drive(bit valid, int noise);
    eq_beat = '0;
    eq_beat.valid = valid;
    if (!valid) return;
    eq_beat.tag.beat_idx  = 12'(beat_idx);
    eq_beat.tag.sof       = beat_idx == 0;
    eq_beat.tag.cfg_epoch = epoch;
    eq_beat.tag.framed    = ctl.state >= LOCK_SYNC;
    eq_beat.tag.track     = ctl.state == LOCK_TRACK;
    for (int j = 0; j < P; j++) begin
      phase += drift;
      eq_beat.x[j] = point(ctx_cfg.mod16, noise, phase);
      eq_beat.y[j] = point(ctx_cfg.mod16, noise, phase + 0.3);
    end
    beat_idx = (beat_idx == LAST) ? 0 : beat_idx + 1;
  endtask

  task automatic new_cfg();
    ctx_cfg.mod16          = rng.range(0, 1) == 1;
    ctx_cfg.cpr_window     = 6'(rng.range(0, 40));
    ctx_cfg.trk_step       = 5'(rng.range(8, 14));
    ctx_cfg.trk_step_16qam = 5'(rng.range(8, 14));
    ctx_cfg.ft_gain        = 5'(rng.range(5, 12));
    ctx_cfg.slip_pilots    = 4'(rng.range(0, 4));
    epoch                  = !epoch;
  endtask

  initial begin
    int unsigned seed = 1;
    int          cycles = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    rng = new(64'(seed));
    rst_n = 1'b0;
    ctx_cfg = '0;
    ctl = '0;
    sync = '0;
    eq_beat = '0;
    beat_idx = 0;
    epoch = 1'b0;
    phase = 0.0;
    drift = 0.002;
    new_cfg();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ctl.state = LOCK_CMA;

    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      ctl.clear     = 1'b0;
      ctl.cma_entry = 1'b0;
      sync          = '0;

      // state walk: CMA, SYNC with a frame sync, TRACK, back to CMA
      case (c % 5000)
        100:     ctl.state = LOCK_SYNC;
        400: begin
          sync.valid  = 1'b1;
          sync.swap   = rng.range(0, 1) == 1;
          sync.quad_x = 2'(rng.range(0, 3));
          sync.quad_y = 2'(rng.range(0, 3));
        end
        1500:    ctl.state = LOCK_TRACK;
        3000: begin
          ctl.state     = LOCK_CMA;
          ctl.cma_entry = 1'b1;
        end
        3500: begin
          ctl.clear = rng.range(0, 1) == 1;
          drift     = real'(rng.range(-40, 40)) / 10000.0;
        end
        default: ;
      endcase
      if (beat_idx == 0 && rng.range(0, 3) == 0) new_cfg();
      drive(rng.range(0, 999) < 977, 40);
    end
    eq_beat = '0;
    repeat (40) @(negedge clk);
    if (osd_log::errors != 0) $fatal(1, "TEST FAILED with %0d errors", osd_log::errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2500 * 400000);
    $fatal(1, "watchdog");
  end

endmodule

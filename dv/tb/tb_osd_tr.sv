// =============================================================================
// tb_osd_tr.sv : osd_tr alone against the model
// =============================================================================

module tb_osd_tr #(
    parameter int P = 4
);

  timeunit 1ps; timeprecision 1ps;

  import osd_pkg::*;
  import osd_tb_pkg::*;

  localparam osd_cfg_t CFG = '{nsc: 1, p: P, ntaps: 7, slot_cycles: 16, lead: 4};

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

  osd_ctx_cfg_t        ctx_cfg;
  logic                cfg_epoch;
  osd_glb_cfg_t        glb_cfg;
  osd_ctx_ctl_t        ctl;
  osd_tr_ctl_t         tr_ctl;
  logic signed  [31:0] ft_word;
  osd_sync_t           sync;
  osd_in_beat_t        in_beat;
  osd_tr_beat_t        tr_beat;
  logic                sf_boundary;
  logic                buf_error;
  logic                wd_expired;
  logic                framed;
  logic         [31:0] nco_word;
  logic                ted_parity;

  osd_tr #(
      .CFG      (CFG),
      .in_beat_t(osd_in_beat_t),
      .tr_beat_t(osd_tr_beat_t)
  ) u_tr (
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

  // ---------------------------------------------------------------------------
  // Stimulus: a sine pair per polarization with noise, random controls
  // ---------------------------------------------------------------------------
  osd_rng rng;
  real    t;

  function automatic logic signed [8:0] clip9(real v);
    int i = int'(v);
    return 9'(i > 255 ? 255 : (i < -256 ? -256 : i));
  endfunction

  task automatic drive(bit valid);
    in_beat = '0;
    in_beat.valid = valid;
    if (!valid) return;
    for (int s = 0; s < 2 * P; s++) begin
      t += 1.0;
      in_beat.x[s] = {
        clip9(90.0 * $cos(0.9 * t) + real'(rng.range(-20, 20))),
        clip9(90.0 * $sin(0.7 * t) + real'(rng.range(-20, 20)))
      };
      in_beat.y[s] = {
        clip9(80.0 * $sin(1.1 * t) + real'(rng.range(-20, 20))),
        clip9(80.0 * $cos(0.5 * t) + real'(rng.range(-20, 20)))
      };
    end
  endtask

  initial begin
    int unsigned seed = 1;
    int          cycles = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    rng = new(64'(seed));
    t = 0.0;
    rst_n = 1'b0;
    ctx_cfg = '0;
    ctx_cfg.tr_kp = 5'd12;
    ctx_cfg.tr_ki = 5'd17;
    ctx_cfg.tr_kp_acq = 5'd11;
    ctx_cfg.tr_ki_acq = 5'd16;
    ctx_cfg.cent_kp = 5'd4;
    ctx_cfg.cent_ki = 5'd9;
    ctx_cfg.ted_window = 6'(3 * P);
    ctx_cfg.ted_det_shift = 5'd12;
    cfg_epoch = 1'b0;
    glb_cfg = '0;
    glb_cfg.watchdog_limit = 16'd40;
    ctl = '0;
    tr_ctl = '0;
    ft_word = '0;
    sync = '0;
    in_beat = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      ctl.clear       = 1'b0;
      ctl.cma_entry   = 1'b0;
      ctl.parity_flip = 1'b0;
      tr_ctl          = '0;
      sync            = '0;
      case (c % 6000)
        10: begin
          ctl.state     = LOCK_CMA;
          ctl.cma_entry = 1'b1;
        end
        300: ctl.parity_flip = 1'b1;
        500: begin
          tr_ctl.nco_wr   = 1'b1;
          tr_ctl.nco_word = rng.next();
        end
        900:  ctl.state = LOCK_SYNC;
        1200: begin
          sync.valid    = 1'b1;
          sync.beat_idx = 12'(rng.range(0, 8191 / P));
          sync.offset   = 3'(rng.range(0, P - 1));
        end
        2000: ctl.state = LOCK_TRACK;
        2500: cfg_epoch = !cfg_epoch;
        2600: ctx_cfg.ted_window = 6'd1;
        3500: ctx_cfg.ted_window = 6'(3 * P);
        4000: ctl.clear = 1'b1;
        4100: ctl.state = LOCK_OFF;
        4300: ctl.state = LOCK_CMA;
        default: ;
      endcase
      if (rng.range(0, 199) == 0) begin
        tr_ctl.cent_valid = 1'b1;
        tr_ctl.centroid   = 12'(rng.range(-300, 300));
      end
      if (ctl.state >= LOCK_SYNC) ft_word = 32'(rng.range(-20000, 20000));

      // gaps, an outage for the watchdog and a burst for the buffer
      if (c % 6000 >= 3000 && c % 6000 < 3100) drive(1'b0);
      else drive(rng.range(0, 999) < 977);
    end
    in_beat = '0;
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

// =============================================================================
// tb_osd_demap.sv : osd_demap alone against the model
// =============================================================================

module tb_osd_demap #(
    parameter int P = 4
);

  timeunit 1ps; timeprecision 1ps;

  import osd_pkg::*;
  import osd_tb_pkg::*;

  localparam osd_cfg_t CFG = '{nsc: 1, p: P, ntaps: 7, slot_cycles: 16, lead: 4};
  localparam int LAST = SF_SYMBOLS / P - 1;

  `include "osd_types.svh"

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1250 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  osd_ctx_cfg_t  ctx_cfg;
  osd_ctx_ctl_t  ctl;
  osd_ctx_cnt_t  cnt;
  logic          buf_error;
  logic          wd_expired;
  osd_cpr_beat_t cpr_beat;
  osd_llr_axis_t llr;
  osd_sts_axis_t sts;

  osd_demap #(
      .CFG       (CFG),
      .cpr_beat_t(osd_cpr_beat_t),
      .llr_axis_t(osd_llr_axis_t),
      .sts_axis_t(osd_sts_axis_t)
  ) u_demap (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx_cfg   (ctx_cfg),
      .ctl       (ctl),
      .cnt       (cnt),
      .buf_error (buf_error),
      .wd_expired(wd_expired),
      .cpr_beat  (cpr_beat),
      .llr       (llr),
      .sts       (sts)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  osd_rng rng;
  int     beat_idx;
  bit     epoch;

  function automatic logic signed [11:0] level(bit mod16, int noise);
    int l = mod16 ? (rng.range(0, 3) * 256 - 384) : (rng.range(0, 1) * 768 - 384);
    return 12'(l + rng.range(-noise, noise));
  endfunction

  task automatic drive_beat(bit valid, bit track, int noise);
    cpr_beat = '0;
    cpr_beat.valid = valid;
    if (!valid) return;
    cpr_beat.tag.beat_idx  = 12'(beat_idx);
    cpr_beat.tag.sof       = beat_idx == 0;
    cpr_beat.tag.cfg_epoch = epoch;
    cpr_beat.tag.framed    = 1'b1;
    cpr_beat.tag.track     = track;
    cpr_beat.slip          = rng.range(0, 150) == 0;
    cpr_beat.slip_repaired = cpr_beat.slip && rng.range(0, 1) == 0;
    for (int j = 0; j < P; j++) begin
      int n = beat_idx * P + j;
      if (n < 64) begin
        bit [1:0] cx = osd_frame_pkg::HDR_X[n] ^ 2'(rng.range(0, 7) == 0);
        bit [1:0] cy = osd_frame_pkg::HDR_Y[n];
        cpr_beat.x[j] = {12'(cx[1] ? -384 : 384), 12'(cx[0] ? -384 : 384)};
        cpr_beat.y[j] = {12'(cy[1] ? -384 : 384), 12'(cy[0] ? -384 : 384)};
      end else begin
        cpr_beat.x[j] = {level(ctx_cfg.mod16, noise), level(ctx_cfg.mod16, noise)};
        cpr_beat.y[j] = {level(ctx_cfg.mod16, noise), level(ctx_cfg.mod16, noise)};
      end
    end
    beat_idx = (beat_idx == LAST) ? 0 : beat_idx + 1;
  endtask

  // apply a new control set with the next superframe
  task automatic new_cfg();
    ctx_cfg.mod16      = rng.range(0, 1) == 1;
    ctx_cfg.llr_scale_qpsk = 8'(rng.range(8, 255));
    ctx_cfg.llr_scale_16qam = 8'(rng.range(8, 255));
    ctx_cfg.snr_thresh = 16'(rng.range(8, 20) * 256);
    ctx_cfg.hdr_thresh = 8'(rng.range(90, 128));
    epoch              = !epoch;
  endtask

  initial begin
    int unsigned seed = 1;
    int          superframes = 7;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("superframes=%d", superframes));
    rng = new(64'(seed));
    rst_n = 1'b0;
    ctx_cfg = '0;
    ctl = '0;
    cnt = '0;
    buf_error = 1'b0;
    wd_expired = 1'b0;
    cpr_beat = '0;
    beat_idx = rng.range(0, LAST);
    epoch = 1'b0;
    new_cfg();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ctl.state = LOCK_SYNC;

    for (int sf = 0; sf < superframes; sf++) begin
      int noise;
      bit cut;
      noise = rng.range(10, 120);
      cut   = sf == 2;
      // frame-lock preset after the free-running LAST beat, so no sof beat follows
      if (sf == 5) beat_idx = LAST / 2 + 3;
      do begin
        @(negedge clk);
        ctl.clear = 1'b0;
        ctl.snr_win_start = rng.range(0, 3000) == 0;
        buf_error = rng.range(0, 5000) == 0;
        if (beat_idx == LAST && sf == 0) ctl.state = LOCK_TRACK;
        if (beat_idx == 0 && rng.range(0, 1) == 1) new_cfg();
        cnt.lock_count = 16'(sf);
        drive_beat(rng.range(0, 999) < 977, ctl.state == LOCK_TRACK, noise);
        if (cut && beat_idx == LAST / 2) begin
          ctl.clear = 1'b1;
          cut = 1'b0;
        end

        // input watchdog in the middle of superframe 1, no beats meanwhile
        if (sf == 1 && beat_idx == LAST / 3 && cpr_beat.valid) begin
          repeat (rng.range(
              1, 40
          )) begin
            @(negedge clk);
            cpr_beat.valid = 1'b0;
            wd_expired = 1'b1;
          end
          @(negedge clk);
          wd_expired = 1'b0;
        end

        // OFF for the rest of superframe 3, then a clear and CMA
        if (sf == 3 && beat_idx == LAST / 4 && cpr_beat.valid) begin
          @(negedge clk);
          cpr_beat.valid = 1'b0;
          ctl.state = LOCK_OFF;
          ctl.clear = 1'b1;
          @(negedge clk);
          ctl.clear = 1'b0;
          repeat (200) begin
            @(negedge clk);
            drive_beat(1'b1, 1'b0, 30);
          end
          ctl.state = LOCK_CMA;
        end
        if (sf == 3 && beat_idx == LAST - 100 && ctl.state == LOCK_CMA) ctl.state = LOCK_SYNC;
        if (sf == 5 && beat_idx == LAST - 20) ctl.state = LOCK_TRACK;
      end while (beat_idx != 0 || !cpr_beat.valid);
    end
    @(negedge clk);
    cpr_beat.valid = 1'b0;
    repeat (20) @(negedge clk);
    if (osd_log::errors != 0) $fatal(1, "TEST FAILED with %0d errors", osd_log::errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2500 * 200000);
    $fatal(1, "watchdog");
  end

endmodule

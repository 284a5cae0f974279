// =============================================================================
// osd_mimo.sv : input rotator and T/2-spaced 2x2 butterfly
// =============================================================================

module osd_mimo
  import osd_pkg::*;
  import osd_mimo_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      tr_beat_t  = logic,
    parameter type      eq_beat_t  = logic,
    parameter type      win_t      = logic,
    parameter type      dd_ref_t   = logic,
    parameter type      bank_req_t = logic,
    parameter type      bank_rsp_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Only the rotator fields and the state, clear and CMA entry are used
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_cfg_t ctx_cfg,
    input osd_ctx_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beats
    input  tr_beat_t tr_beat,
    output eq_beat_t eq_beat,

    // References from osd_cpr
    input dd_ref_t dd_ref,

    // Engine
    output win_t      win,
    input  bank_req_t bank_req,
    output bank_rsp_t bank_rsp
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned HIST = NTAPS - 1;
  localparam int unsigned EXT = HIST + 2 * P;
  localparam int unsigned HALF_P = P / 2;
  localparam int unsigned SMP_SUM_W = SMP_W + 1;
  localparam int unsigned TAP_SUM_W = TAP_W + 1;
  localparam int unsigned STAGES = MIMO_LAT;
  localparam int unsigned CENTRE = 2 * (NTAPS / 4);

  localparam logic [BEAT_IDX_W-1:0] PICK_MASK = BEAT_IDX_W'(HALF_P - 1);

  typedef osd_tap_t [3:0][NTAPS-1:0] bank_t;

  // ---------------------------------------------------------------------------
  // Input rotator
  // ---------------------------------------------------------------------------
  osd_rot_mat_t                     rot;
  tr_beat_t                         rot_beat;
  osd_tap_t     [ROT_TAPS-1:0][3:0] grad_taps;

  osd_mimo_rot #(
      .CFG      (CFG),
      .tr_beat_t(tr_beat_t)
  ) u_rot (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (ctl.clear),
      .rot     (rot),
      .tr_beat (tr_beat),
      .rot_beat(rot_beat)
  );

  osd_mimo_rot_upd #(
      .CFG      (CFG),
      .tr_beat_t(tr_beat_t),
      .eq_beat_t(eq_beat_t),
      .dd_ref_t (dd_ref_t)
  ) u_rot_upd (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx_cfg  (ctx_cfg),
      .ctl      (ctl),
      .tr_beat  (tr_beat),
      .eq_beat  (eq_beat),
      .dd_ref   (dd_ref),
      .grad_taps(grad_taps),
      .rot      (rot)
  );

  // ---------------------------------------------------------------------------
  // Bank control
  // ---------------------------------------------------------------------------
  bank_t    [       1:0] bank;
  logic                  active_q;
  logic                  swap_pending_q;
  logic                  loaded_q;
  logic                  inactive;
  logic                  beat_in;
  logic                  inactive_in_use;
  logic                  load_ok;
  logic                  load_accept;
  logic                  swap_accept;

  logic     [  STAGES:1] stage_valid;
  osd_tag_t [STAGES-1:1] stage_tag;

  assign inactive        = ~active_q;
  assign beat_in         = rot_beat.valid & ~ctl.clear;
  assign inactive_in_use = stage_valid[1] & (stage_tag[1].bank == inactive);
  assign load_ok         = ~swap_pending_q & ~inactive_in_use;
  assign load_accept     = bank_req.load & load_ok & ~ctl.clear;
  assign swap_accept     = bank_req.swap & (loaded_q | load_accept) & ~swap_pending_q & ~ctl.clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      swap_pending_q <= 1'b0;
      loaded_q       <= 1'b0;
    end else if (ctl.clear) begin
      active_q       <= 1'b0;
      swap_pending_q <= 1'b0;
      loaded_q       <= 1'b0;
    end else begin
      if (swap_accept) begin
        active_q       <= inactive;
        swap_pending_q <= 1'b1;
        loaded_q       <= 1'b0;
      end else begin
        if (beat_in) begin
          swap_pending_q <= 1'b0;
        end
        if (load_accept) begin
          loaded_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank <= '0;
    end else if (ctl.clear) begin
      bank <= '0;
    end else if (load_accept) begin
      bank[inactive] <= bank_req.taps;
    end
  end

  always_comb begin
    for (int a = 0; a < ROT_TAPS; a++) begin
      for (int f = 0; f < 4; f++) begin
        grad_taps[a][f] = bank[active_q][f][CENTRE-ROT_SPAN+a];
      end
    end
  end

  always_comb begin
    bank_rsp              = '0;
    bank_rsp.active       = active_q;
    bank_rsp.swap_pending = swap_pending_q;
    bank_rsp.load_ok      = load_ok;
  end

  // ---------------------------------------------------------------------------
  // Sample history and extended window, rotated samples
  // ---------------------------------------------------------------------------
  osd_smp_t [1:0][2*P-1:0] rot_smp;
  osd_smp_t [1:0][EXT-1:0] ext;

  assign rot_smp[0] = rot_beat.x;
  assign rot_smp[1] = rot_beat.y;

  osd_mimo_hist #(
      .CFG  (CFG),
      .DEPTH(HIST)
  ) u_hist (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (ctl.clear),
      .advance(beat_in),
      .smp    (rot_smp),
      .ext    (ext)
  );

  // ---------------------------------------------------------------------------
  // Valid and tag pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (ctl.clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], beat_in};
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[1]      <= rot_beat.tag;
    stage_tag[1].bank <= active_q;
    for (int s = 2; s < STAGES; s++) begin
      stage_tag[s] <= stage_tag[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: extended samples and engine windows
  // ---------------------------------------------------------------------------
  osd_smp_t [1:0][EXT-1:0]            s1_ext;
  logic                               win_valid_q;
  osd_tag_t                           win_tag_q;
  osd_smp_t [1:0][    1:0][NTAPS-1:0] win_smp_q;

  always_ff @(posedge clk) begin
    s1_ext <= ext;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= beat_in;
    end
  end

  always_ff @(posedge clk) begin
    win_tag_q      <= rot_beat.tag;
    win_tag_q.bank <= active_q;
    for (int jj = 0; jj < HALF_P; jj++) begin
      if ((rot_beat.tag.beat_idx & PICK_MASK) == BEAT_IDX_W'(jj)) begin
        for (int q = 0; q < 2; q++) begin
          for (int k = 0; k < NTAPS; k++) begin
            win_smp_q[0][q][k] <= ext[q][HIST+2*jj-k];
            win_smp_q[1][q][k] <= ext[q][HIST+2*(jj+HALF_P)-k];
          end
        end
      end
    end
  end

  always_comb begin
    win       = '0;
    win.valid = win_valid_q;
    win.tag   = win_tag_q;
    win.win   = win_smp_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 2 inputs: taps of the beat's bank and pre-added terms
  // ---------------------------------------------------------------------------
  bank_t                                       s1_taps;
  logic signed [3:0][NTAPS-1:0][TAP_SUM_W-1:0] s1_tap_diff;
  logic signed [3:0][NTAPS-1:0][TAP_SUM_W-1:0] s1_tap_sum;
  logic signed [1:0][  EXT-1:0][SMP_SUM_W-1:0] s1_smp_sum;

  assign s1_taps = bank[stage_tag[1].bank];

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        s1_tap_diff[f][k] = TAP_SUM_W'($signed(s1_taps[f][k].im)) -
            TAP_SUM_W'($signed(s1_taps[f][k].re));
        s1_tap_sum[f][k] = TAP_SUM_W'($signed(s1_taps[f][k].im)) +
            TAP_SUM_W'($signed(s1_taps[f][k].re));
      end
    end
    for (int q = 0; q < 2; q++) begin
      for (int n = 0; n < EXT; n++) begin
        s1_smp_sum[q][n] = SMP_SUM_W'($signed(s1_ext[q][n].re)) +
            SMP_SUM_W'($signed(s1_ext[q][n].im));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 8: one slice per output polarization and symbol
  // ---------------------------------------------------------------------------
  osd_sym_t [1:0][P-1:0] eq_sym;

  for (genvar o = 0; o < 2; o++) begin : g_out
    for (genvar j = 0; j < P; j++) begin : g_sym
      osd_smp_t    [1:0][NTAPS-1:0]                slice_smp;
      logic signed [1:0][NTAPS-1:0][SMP_SUM_W-1:0] slice_smp_sum;
      logic signed [1:0][NTAPS-1:0][    TAP_W-1:0] slice_tap_re;
      logic signed [1:0][NTAPS-1:0][TAP_SUM_W-1:0] slice_tap_diff;
      logic signed [1:0][NTAPS-1:0][TAP_SUM_W-1:0] slice_tap_sum;

      // Filter 2o + q from input polarization q
      always_comb begin
        for (int q = 0; q < 2; q++) begin
          for (int k = 0; k < NTAPS; k++) begin
            slice_smp[q][k]      = s1_ext[q][HIST+2*j-k];
            slice_smp_sum[q][k]  = s1_smp_sum[q][HIST+2*j-k];
            slice_tap_re[q][k]   = s1_taps[2*o+q][k].re;
            slice_tap_diff[q][k] = s1_tap_diff[2*o+q][k];
            slice_tap_sum[q][k]  = s1_tap_sum[2*o+q][k];
          end
        end
      end

      osd_mimo_slice #(
          .CFG(CFG)
      ) u_slice (
          .clk     (clk),
          .smp     (slice_smp),
          .smp_sum (slice_smp_sum),
          .tap_re  (slice_tap_re),
          .tap_diff(slice_tap_diff),
          .tap_sum (slice_tap_sum),
          .sym     (eq_sym[o][j])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  osd_tag_t eq_tag_q;

  always_ff @(posedge clk) begin
    eq_tag_q <= stage_tag[STAGES-1];
  end

  always_comb begin
    eq_beat       = '0;
    eq_beat.valid = stage_valid[STAGES];
    eq_beat.tag   = eq_tag_q;
    eq_beat.x     = eq_sym[0];
    eq_beat.y     = eq_sym[1];
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (NTAPS >= 7 && NTAPS <= 21 && NTAPS % 2 == 1)
    else $fatal(1, "osd_mimo: ntaps %0d out of range", NTAPS);
    assert (P == 2 || P == 4 || P == 8)
    else $fatal(1, "osd_mimo: p %0d out of range", P);
  end

  // No filter block mixes tap banks
  a_bank_unmixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_accept |-> !(stage_valid[1] && stage_tag[1].bank == inactive));

  a_load_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_accept |-> !swap_pending_q && !inactive_in_use);

  a_swap_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) swap_accept |-> loaded_q || load_accept);

  a_one_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n) swap_accept |-> !swap_pending_q);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_in ##1 (!ctl.clear) [* STAGES - 1] |=> eq_beat.valid);

  a_latency_with_rotator :
  assert property (@(posedge clk) disable iff (!rst_n)
    tr_beat.valid && !ctl.clear ##1 (!ctl.clear) [* ROT_LAT + STAGES - 1] |=> eq_beat.valid);

  a_no_spurious_output :
  assert property (@(posedge clk) disable iff (!rst_n) eq_beat.valid |-> $past(beat_in, STAGES));
`endif

endmodule

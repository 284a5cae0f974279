// =============================================================================
// osd_cpr.sv : polarization tracker and carrier phase recovery
// =============================================================================

module osd_cpr
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      eq_beat_t  = logic,
    parameter type      cpr_beat_t = logic,
    parameter type      dd_ref_t   = logic
) (
    input logic clk,
    input logic rst_n,

    // The context set carries the fields of every unit, five are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_cfg_t ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input osd_ctx_ctl_t ctl,
    input osd_sync_t    sync,

    // Beats
    input  eq_beat_t  eq_beat,
    output cpr_beat_t cpr_beat,

    // Engine reference and frequency tracking
    output dd_ref_t                 dd_ref,
    output logic signed [NCO_W-1:0] ft_word
);

  // ---------------------------------------------------------------------------
  // Sizes and formats
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned JACC_W = 24;
  localparam int unsigned JACC_FR = 17;
  localparam int unsigned J_W = 16;
  localparam int unsigned J_FR = 14;
  localparam int unsigned VV_IN_W = 8;
  localparam int unsigned PROD_W = J_W + SYM_W;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned ERR_W = SYM_W + 1;
  localparam int unsigned GPROD_W = ERR_W + SYM_W;
  localparam int unsigned GRAD_W = GPROD_W + 2;
  localparam int unsigned WIN_W = 6;
  localparam int unsigned STEP_W = 5;

  typedef logic signed [JACC_W-1:0] jacc_t;
  typedef logic signed [J_W-1:0] jtap_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [GRAD_W-1:0] grad_t;

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  function automatic logic signed [SYM_W-1:0] sat_sym(input logic signed [SUM_W-1:0] v);
    if (v > sum_t'((1 <<< (SYM_W - 1)) - 1)) return {1'b0, {(SYM_W - 1) {1'b1}}};
    if (v < -sum_t'(1 <<< (SYM_W - 1))) return {1'b1, {(SYM_W - 1) {1'b0}}};
    return v[SYM_W-1:0];
  endfunction

  function automatic logic signed [VV_IN_W-1:0] sat_vv(input logic signed [SUM_W-1:0] v);
    if (v > sum_t'((1 <<< (VV_IN_W - 1)) - 1)) return {1'b0, {(VV_IN_W - 1) {1'b1}}};
    if (v < -sum_t'(1 <<< (VV_IN_W - 1))) return {1'b1, {(VV_IN_W - 1) {1'b0}}};
    return v[VV_IN_W-1:0];
  endfunction

  function automatic jtap_t sat_jtap(input jacc_t v);
    jacc_t rounded;
    rounded = (v + jacc_t'(4)) >>> (JACC_FR - J_FR);
    if (rounded > jacc_t'((1 <<< (J_W - 1)) - 1)) return {1'b0, {(J_W - 1) {1'b1}}};
    if (rounded < -jacc_t'(1 <<< (J_W - 1))) return {1'b1, {(J_W - 1) {1'b0}}};
    return rounded[J_W-1:0];
  endfunction

  // Jacc stops at the range that J16 can show, so it never winds up past
  // the applied tap while a row is dark.
  localparam int unsigned JACC_LIM_W = J_W + JACC_FR - J_FR;

  function automatic jacc_t sat_jacc(input logic signed [JACC_W+1:0] v);
    if (v > (JACC_W + 2)'((1 <<< (JACC_LIM_W - 1)) - 1)) return jacc_t'((1 <<< (JACC_LIM_W - 1)) - 1);
    if (v < -(JACC_W + 2)'(1 <<< (JACC_LIM_W - 1))) return -jacc_t'(1 <<< (JACC_LIM_W - 1));
    return v[JACC_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Control set latch
  // ---------------------------------------------------------------------------
  logic              cfg_taken;
  logic              cfg_epoch_last;
  logic              cfg_mod16;
  logic [ WIN_W-1:0] cfg_window;
  logic [STEP_W-1:0] cfg_trk_step;
  logic [STEP_W-1:0] cfg_ft_gain;
  logic [       3:0] cfg_slip_pilots;
  logic              cfg_load;
  logic              beat_mod16;
  logic [ WIN_W-1:0] beat_window;
  logic [ WIN_W-1:0] window_clamped;

  always_comb begin
    if (ctx_cfg.cpr_window == '0) window_clamped = WIN_W'(1);
    else if (ctx_cfg.cpr_window > WIN_W'(CPR_WIN_MAX)) window_clamped = WIN_W'(CPR_WIN_MAX);
    else window_clamped = ctx_cfg.cpr_window;
  end

  assign cfg_load    = eq_beat.valid && (!cfg_taken || eq_beat.tag.sof || (eq_beat.tag.cfg_epoch != cfg_epoch_last));
  assign beat_mod16 = cfg_load ? ctx_cfg.mod16 : cfg_mod16;
  assign beat_window = cfg_load ? window_clamped : cfg_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_taken       <= 1'b0;
      cfg_epoch_last  <= 1'b0;
      cfg_mod16       <= 1'b0;
      cfg_window      <= WIN_W'(1);
      cfg_trk_step    <= '0;
      cfg_ft_gain     <= '0;
      cfg_slip_pilots <= '0;
    end else if (ctl.clear) begin
      cfg_taken       <= 1'b0;
      cfg_epoch_last  <= 1'b0;
      cfg_mod16       <= 1'b0;
      cfg_window      <= WIN_W'(1);
      cfg_trk_step    <= '0;
      cfg_ft_gain     <= '0;
      cfg_slip_pilots <= '0;
    end else if (eq_beat.valid) begin
      cfg_taken      <= 1'b1;
      cfg_epoch_last <= eq_beat.tag.cfg_epoch;
      if (cfg_load) begin
        cfg_mod16    <= ctx_cfg.mod16;
        cfg_window   <= window_clamped;
        cfg_trk_step <= ctx_cfg.mod16 ? ctx_cfg.trk_step_16qam : ctx_cfg.trk_step;
        cfg_ft_gain  <= ctx_cfg.ft_gain;
        cfg_slip_pilots <= ctx_cfg.slip_pilots;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker taps
  // ---------------------------------------------------------------------------
  localparam int unsigned NT = osd_cpr_trig_pkg::TRK_TAPS;
  localparam int unsigned CENTRE = (NT - 1) / 2;
  localparam int unsigned EXT = P + 2 * CENTRE;
  localparam int unsigned TSUM_W = PROD_W + 2;

  typedef logic signed [TSUM_W-1:0] tsum_t;

  jacc_t jacc_re   [NT][2][2];
  jacc_t jacc_im   [NT][2][2];
  jtap_t jtap_re   [NT][2][2];
  jtap_t jtap_im   [NT][2][2];
  logic  trk_reset;
  logic  trk_adapt;

  // Error path registers, declared here for the update below
  logic  g3_valid;
  grad_t [NT-1:0][2-1:0][2-1:0] g3_grad_re;
  grad_t [NT-1:0][2-1:0][2-1:0] g3_grad_im;

  assign trk_reset = ctl.clear || ctl.cma_entry;
  assign trk_adapt = g3_valid && (ctl.state == LOCK_SYNC || ctl.state == LOCK_TRACK);

  for (genvar gt = 0; gt < NT; gt++) begin : g_jtap
    for (genvar gp = 0; gp < 2; gp++) begin : g_jrow
      for (genvar gq = 0; gq < 2; gq++) begin : g_jcol
        localparam jacc_t JACC_INIT = (gt == CENTRE && gp == gq) ? jacc_t'(1 <<< JACC_FR) : '0;
        localparam bit IM_FREE = !(gt == CENTRE && gp == gq);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            jacc_re[gt][gp][gq] <= JACC_INIT;
            jacc_im[gt][gp][gq] <= '0;
            jtap_re[gt][gp][gq] <= sat_jtap(JACC_INIT);
            jtap_im[gt][gp][gq] <= '0;
          end else if (trk_reset) begin
            jacc_re[gt][gp][gq] <= JACC_INIT;
            jacc_im[gt][gp][gq] <= '0;
            jtap_re[gt][gp][gq] <= sat_jtap(JACC_INIT);
            jtap_im[gt][gp][gq] <= '0;
          end else begin
            if (trk_adapt) begin
              jacc_re[gt][gp][gq] <= sat_jacc(
                  (JACC_W + 2)'(jacc_re[gt][gp][gq])
                  + (JACC_W + 2)'(g3_grad_re[gt][gp][gq] >>> cfg_trk_step)
              );
              // The row phase belongs to the phase estimate, so the centre diagonal stays real
              if (IM_FREE) begin
                jacc_im[gt][gp][gq] <= sat_jacc((JACC_W + 2)'(jacc_im[gt][gp][gq])
                    + (JACC_W + 2)'(g3_grad_im[gt][gp][gq] >>> cfg_trk_step));
              end
            end
            jtap_re[gt][gp][gq] <= sat_jtap(jacc_re[gt][gp][gq]);
            jtap_im[gt][gp][gq] <= sat_jtap(jacc_im[gt][gp][gq]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held symbols of the previous beat
  // ---------------------------------------------------------------------------
  osd_sym_t [2*CENTRE-1:0][2-1:0] hold_sym;
  osd_sym_t [   EXT-1:0][2-1:0] ext_sym;

  // Symbol e of the extended beat is s(mP - 2 * CENTRE + e)
  always_comb begin
    for (int e = 0; e < 2 * CENTRE; e++) ext_sym[e] = hold_sym[e];
    for (int j = 0; j < P; j++) begin
      ext_sym[2*CENTRE+j][0] = eq_beat.x[j];
      ext_sym[2*CENTRE+j][1] = eq_beat.y[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_sym <= '0;
    end else if (ctl.clear) begin
      hold_sym <= '0;
    end else if (eq_beat.valid) begin
      for (int e = 0; e < 2 * CENTRE; e++) hold_sym[e] <= ext_sym[P+e];
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker products
  // ---------------------------------------------------------------------------
  // Output j of a beat is u(mP - CENTRE + j), one symbol behind the beat
  logic                                       t1_valid;
  osd_tag_t                                   t1_tag;
  logic                                       t1_mod16;
  logic     [WIN_W-1:0]                       t1_window;
  osd_sym_t [    P-1:0][2-1:0]                t1_sym;
  logic [NT-1:0][1:0][1:0][J_W-1:0] trk_re;
  logic [NT-1:0][1:0][1:0][J_W-1:0] trk_im;
  logic [NT-1:0][1:0][1:0][  J_W:0] trk_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
    end else begin
      t1_valid <= eq_beat.valid && !ctl.clear;
    end
  end

  always_ff @(posedge clk) begin
    t1_tag    <= eq_beat.tag;
    t1_mod16  <= beat_mod16;
    t1_window <= beat_window;
    for (int j = 0; j < P; j++) begin
      t1_sym[j] <= ext_sym[j+CENTRE];
    end
  end

  // Taps and the sums of their parts, shared by the output symbols
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      for (int p = 0; p < 2; p++) begin
        for (int q = 0; q < 2; q++) begin
          trk_re[t][p][q]  = jtap_re[t][p][q];
          trk_im[t][p][q]  = jtap_im[t][p][q];
          trk_sum[t][p][q] = (J_W + 1)'(jtap_re[t][p][q]) + (J_W + 1)'(jtap_im[t][p][q]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker sums per tap
  // ---------------------------------------------------------------------------
  logic                                t2_valid;
  osd_tag_t                            t2_tag;
  logic                                t2_mod16;
  logic     [WIN_W-1:0]                t2_window;
  osd_sym_t [    P-1:0][2-1:0]         t2_sym;
  tsum_t    [    P-1:0][2-1:0][NT-1:0] t2_tap_re;
  tsum_t    [    P-1:0][2-1:0][NT-1:0] t2_tap_im;

  for (genvar j = 0; j < P; j++) begin : g_track
    osd_cpr_track u_track (
        .clk    (clk),
        .sym    (ext_sym[j+NT-1:j]),
        .tap_re (trk_re),
        .tap_im (trk_im),
        .tap_sum(trk_sum),
        .sum_re (t2_tap_re[j]),
        .sum_im (t2_tap_im[j])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid <= 1'b0;
    end else begin
      t2_valid <= t1_valid && !ctl.clear;
    end
  end

  always_ff @(posedge clk) begin
    t2_tag    <= t1_tag;
    t2_mod16  <= t1_mod16;
    t2_window <= t1_window;
    t2_sym    <= t1_sym;
  end

  // ---------------------------------------------------------------------------
  // Tracker output rounding
  // ---------------------------------------------------------------------------
  logic                                     t3_valid;
  osd_tag_t                                 t3_tag;
  logic                                     t3_mod16;
  logic     [WIN_W-1:0]                     t3_window;
  osd_sym_t [    P-1:0][2-1:0]              t3_sym;
  osd_sym_t [    P-1:0][2-1:0]              t3_u;
  logic     [    P-1:0][  1:0][VV_IN_W-1:0] t3_v_re;
  logic     [    P-1:0][  1:0][VV_IN_W-1:0] t3_v_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t3_valid <= 1'b0;
    end else begin
      t3_valid <= t2_valid && !ctl.clear;
    end
  end

  always_ff @(posedge clk) begin
    t3_tag    <= t2_tag;
    t3_mod16  <= t2_mod16;
    t3_window <= t2_window;
    t3_sym    <= t2_sym;
    for (int j = 0; j < P; j++) begin
      for (int p = 0; p < 2; p++) begin
        sum_t sum_re;
        sum_t sum_im;
        sum_re = '0;
        sum_im = '0;
        for (int t = 0; t < NT; t++) begin
          sum_re = sum_re + sum_t'(t2_tap_re[j][p][t]);
          sum_im = sum_im + sum_t'(t2_tap_im[j][p][t]);
        end
        t3_u[j][p].re <= sat_sym((sum_re + sum_t'(1 <<< (J_FR - 1))) >>> J_FR);
        t3_u[j][p].im <= sat_sym((sum_im + sum_t'(1 <<< (J_FR - 1))) >>> J_FR);
        t3_v_re[j][p] <= sat_vv((sum_re + sum_t'(1 <<< (J_FR + 2))) >>> (J_FR + 3));
        t3_v_im[j][p] <= sat_vv((sum_im + sum_t'(1 <<< (J_FR + 2))) >>> (J_FR + 3));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------
  logic                                  w_valid;
  osd_tag_t                              w_tag;
  logic                                  w_mod16;
  osd_sym_t [P-1:0][ 2-1:0]              w_u;
  osd_sym_t [2-1:0][ 2-1:0]              w_pick_u;
  osd_sym_t [2-1:0][NT-1:0][2-1:0]       w_pick_s;
  logic     [P-1:0][   1:0][ 15:0][12:0] w_bps;
  logic     [P-1:0][   1:0][ 21:0]       w_vv_re;
  logic     [P-1:0][   1:0][ 21:0]       w_vv_im;
  logic     [P-1:0][   1:0][ 21:0]       w_vv_nre;
  logic     [P-1:0][   1:0][ 21:0]       w_vv_nim;

  osd_cpr_window #(
      .CFG(CFG)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl.clear),
      .in_valid  (t3_valid),
      .in_tag    (t3_tag),
      .in_mod16  (t3_mod16),
      .in_window (t3_window),
      .in_sym    (t3_sym),
      .in_u      (t3_u),
      .in_v_re   (t3_v_re),
      .in_v_im   (t3_v_im),
      .out_valid (w_valid),
      .out_tag   (w_tag),
      .out_mod16 (w_mod16),
      .out_u     (w_u),
      .out_pick_u(w_pick_u),
      .out_pick_s(w_pick_s),
      .out_bps   (w_bps),
      .out_vv_re (w_vv_re),
      .out_vv_im (w_vv_im),
      .out_vv_nre(w_vv_nre),
      .out_vv_nim(w_vv_nim)
  );

  // ---------------------------------------------------------------------------
  // Phase estimate and derotation
  // ---------------------------------------------------------------------------
  logic                           d_valid;
  osd_tag_t                       d_tag;
  logic                           d_mod16;
  osd_sym_t [P-1:0][   1:0]       d_z;
  logic     [P-1:0][   1:0][15:0] d_phi;
  logic                           d_init;
  logic     [P-1:0][   1:0][11:0] d_cos;
  logic     [P-1:0][   1:0][11:0] d_sin;
  osd_sym_t [  1:0][   1:0]       d_pick_u;
  osd_sym_t [  1:0][NT-1:0][ 1:0] d_pick_s;

  osd_cpr_phase #(
      .CFG(CFG)
  ) u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ctl),
      .ft_gain   (cfg_ft_gain),
      .in_valid  (w_valid),
      .in_tag    (w_tag),
      .in_mod16  (w_mod16),
      .in_u      (w_u),
      .in_pick_u (w_pick_u),
      .in_pick_s (w_pick_s),
      .in_bps    (w_bps),
      .in_vv_re  (w_vv_re),
      .in_vv_im  (w_vv_im),
      .in_vv_nre (w_vv_nre),
      .in_vv_nim (w_vv_nim),
      .out_valid (d_valid),
      .out_tag   (d_tag),
      .out_mod16 (d_mod16),
      .out_z     (d_z),
      .out_phi   (d_phi),
      .out_init  (d_init),
      .out_cos   (d_cos),
      .out_sin   (d_sin),
      .out_pick_u(d_pick_u),
      .out_pick_s(d_pick_s),
      .ft_word   (ft_word)
  );

  // ---------------------------------------------------------------------------
  // Reference rule, references and output beat
  // ---------------------------------------------------------------------------
  osd_sym_t  [1:0][1:0]          o_pick_u;
  osd_sym_t  [1:0][NT-1:0][1:0]  o_pick_s;
  cpr_beat_t                     r_beat;
  logic                          r_swap;
  logic      [1:0][1:0]          r_turn;
  logic                          r_fresh;
  logic      [1:0][1:0]          r_step;
  logic      [1:0][1:0]          r_rep_q;
  logic      [1:0][1:0]          r_rng_on;
  logic      [1:0][1:0][4:0]     r_rng_dist;

  osd_cpr_out #(
      .CFG       (CFG),
      .cpr_beat_t(cpr_beat_t),
      .dd_ref_t  (dd_ref_t)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (ctl),
      .sync       (sync),
      .slip_pilots(cfg_slip_pilots),
      .in_valid   (d_valid),
      .in_tag     (d_tag),
      .in_mod16   (d_mod16),
      .in_z       (d_z),
      .in_phi     (d_phi),
      .in_init    (d_init),
      .in_cos     (d_cos),
      .in_sin     (d_sin),
      .in_pick_u  (d_pick_u),
      .in_pick_s  (d_pick_s),
      .out_beat    (r_beat),
      .out_swap    (r_swap),
      .out_turn    (r_turn),
      .out_fresh   (r_fresh),
      .out_step    (r_step),
      .out_rep_q   (r_rep_q),
      .out_rng_on  (r_rng_on),
      .out_rng_dist(r_rng_dist),
      .dd_ref     (dd_ref),
      .out_pick_u (o_pick_u),
      .out_pick_s (o_pick_s)
  );

  // ---------------------------------------------------------------------------
  // Delay line and repair
  // ---------------------------------------------------------------------------
  osd_cpr_repair #(
      .CFG       (CFG),
      .cpr_beat_t(cpr_beat_t)
  ) u_repair (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (ctl),
      .in_beat    (r_beat),
      .in_swap    (r_swap),
      .in_turn    (r_turn),
      .in_fresh   (r_fresh),
      .in_step    (r_step),
      .in_rep_q   (r_rep_q),
      .in_rng_on  (r_rng_on),
      .in_rng_dist(r_rng_dist),
      .cpr_beat   (cpr_beat)
  );

  // ---------------------------------------------------------------------------
  // Tracker error
  // ---------------------------------------------------------------------------
  logic g1_valid;
  err_t [2-1:0][2-1:0] g1_err_re;
  err_t [2-1:0][2-1:0] g1_err_im;
  osd_sym_t [2-1:0][NT-1:0][2-1:0] g1_sym;
  osd_sym_t [2-1:0][2-1:0] g1_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
    end else begin
      g1_valid <= dd_ref.valid && !ctl.clear;
    end
  end

  always_ff @(posedge clk) begin
    g1_sym <= o_pick_s;
    g1_ref <= dd_ref.ref_rot;
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 2; p++) begin
        g1_err_re[i][p] <= err_t'(dd_ref.ref_rot[i][p].re) - err_t'(o_pick_u[i][p].re);
        g1_err_im[i][p] <= err_t'(dd_ref.ref_rot[i][p].im) - err_t'(o_pick_u[i][p].im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker gradient products
  // ---------------------------------------------------------------------------
  // With the error a + jb and the operand c + jd, e conj(x) is
  // c (a + b) - b (c - d) + j (c (a + b) - a (c + d)), exact like the four
  // real products it replaces.
  typedef logic signed [GPROD_W:0] gauss_t;

  logic g2_valid;
  gauss_t [2-1:0][NT-1:0][2-1:0][2-1:0] g2_c;
  gauss_t [2-1:0][NT-1:0][2-1:0][2-1:0] g2_b;
  gauss_t [2-1:0][NT-1:0][2-1:0][2-1:0] g2_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g2_valid <= 1'b0;
    end else begin
      g2_valid <= g1_valid && !ctl.clear;
    end
  end

  // Index order [pick][tap][output p][input q]
  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int t = 0; t < NT; t++) begin
        for (int p = 0; p < 2; p++) begin
          for (int q = 0; q < 2; q++) begin
            gauss_t c;
            gauss_t d;
            // The centre diagonal correlates with the reference for an unbiased row gain
            if (t == CENTRE && p == q) begin
              c = gauss_t'(g1_ref[i][p].re);
              d = gauss_t'(g1_ref[i][p].im);
            end else begin
              c = gauss_t'(g1_sym[i][t][q].re);
              d = gauss_t'(g1_sym[i][t][q].im);
            end
            g2_c[i][t][p][q] <= c * (gauss_t'(g1_err_re[i][p]) + gauss_t'(g1_err_im[i][p]));
            g2_b[i][t][p][q] <= gauss_t'(g1_err_im[i][p]) * (c - d);
            g2_a[i][t][p][q] <= gauss_t'(g1_err_re[i][p]) * (c + d);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker gradient sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g3_valid <= 1'b0;
    end else begin
      g3_valid <= g2_valid && !ctl.clear;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NT; t++) begin
      for (int p = 0; p < 2; p++) begin
        for (int q = 0; q < 2; q++) begin
          g3_grad_re[t][p][q] <= grad_t'(g2_c[0][t][p][q]) - grad_t'(g2_b[0][t][p][q])
                               + grad_t'(g2_c[1][t][p][q]) - grad_t'(g2_b[1][t][p][q]);
          g3_grad_im[t][p][q] <= grad_t'(g2_c[0][t][p][q]) - grad_t'(g2_a[0][t][p][q])
                               + grad_t'(g2_c[1][t][p][q]) - grad_t'(g2_a[1][t][p][q]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic bit side_taps_zero();
    for (int t = 0; t < NT; t++) begin
      for (int p = 0; p < 2; p++) begin
        for (int q = 0; q < 2; q++) begin
          if (t != CENTRE && (jacc_re[t][p][q] != '0 || jacc_im[t][p][q] != '0)) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  initial begin
    assert (P == 2 || P == 4 || P == 8)
    else $fatal(1, "osd_cpr supports P of 2, 4 and 8");
    assert (NT % 2 == 1 && CENTRE >= 1)
    else $fatal(1, "osd_cpr needs an odd tracker of three taps or more");
  end

  a_in_clear_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.clear |=> !t1_valid);

  a_trk_identity_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_reset |=> (jacc_re[CENTRE][0][0] == jacc_t'(1 <<< JACC_FR)
                   && jacc_re[CENTRE][1][1] == jacc_t'(1 <<< JACC_FR)
                   && jacc_re[CENTRE][0][1] == '0 && jacc_re[CENTRE][1][0] == '0
                   && jacc_im[CENTRE][0][1] == '0 && jacc_im[CENTRE][1][0] == '0
                   && jacc_im[CENTRE][0][0] == '0 && jacc_im[CENTRE][1][1] == '0
                   && side_taps_zero()));

  a_trk_centre_real :
  assert property (@(posedge clk) disable iff (!rst_n)
    jacc_im[CENTRE][0][0] == '0 && jacc_im[CENTRE][1][1] == '0);

  a_trk_hold_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.clear |=> hold_sym == '0);

  a_window_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_beat.valid |-> (beat_window >= WIN_W'(1) && beat_window <= WIN_W'(CPR_WIN_MAX)));

  // Repaired stream: the quarter turns of consecutive framed symbols differ
  // only at a repaired crossing or a counted correction, by the marked step.
  logic [1:0][1:0] chk_last_turn;
  logic            chk_last_framed;
  logic            chk_repair_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_last_framed <= 1'b0;
    end else if (ctl.clear) begin
      chk_last_framed <= 1'b0;
    end else if (cpr_beat.valid) begin
      chk_last_framed <= cpr_beat.tag.framed;
      chk_last_turn   <= u_repair.chk_out_turn[P-1];
    end
  end

  always_comb begin
    chk_repair_ok = 1'b1;
    for (int j = 0; j < P; j++) begin
      for (int m = 0; m < 2; m++) begin
        logic [1:0] prev;
        logic       prev_framed;
        prev = (j == 0) ? chk_last_turn[m] : u_repair.chk_out_turn[j-1][m];
        prev_framed = (j == 0) ? chk_last_framed && !u_repair.chk_out_fresh : 1'b1;
        if (cpr_beat.tag.framed && prev_framed
            && (u_repair.chk_out_turn[j][m] - prev) != u_repair.chk_out_mark[j][m])
          chk_repair_ok = 1'b0;
      end
    end
  end

  a_repair_continuous :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_beat.valid |-> chk_repair_ok);
`endif

endmodule

// =============================================================================
// osd_upd_grad.sv : output, error and gradient pipeline of one update
// =============================================================================

module osd_upd_grad
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Issue
    input logic                                 issue_valid,
    input logic      [CTX_W-1:0]                issue_ctx,
    input osd_mode_e                            issue_mode,
    input logic                                 issue_mod16,
    input logic      [      4:0]                issue_step,
    input osd_mtap_t [      3:0][CFG.ntaps-1:0] issue_taps,
    input osd_sym_t  [      1:0][          1:0] issue_ref,

    // Window of the update issued in the cycle before, from the capture RAM
    input osd_smp_t [1:0][1:0][CFG.ntaps-1:0] read_win,

    // Per-context drop of updates in flight
    input logic [CFG.nsc-1:0] flush,

    // Landing
    output logic                                    land_valid,
    output logic      [   CTX_W-1:0]                land_ctx,
    output osd_mtap_t [         3:0][CFG.ntaps-1:0] land_inc,
    output logic      [ENERGY_W-1:0]                land_energy
);

  // ---------------------------------------------------------------------------
  // Sizes and stages
  // ---------------------------------------------------------------------------
  function automatic int unsigned tree_levels(input int unsigned terms_in);
    int unsigned n;
    int unsigned levels;
    n      = terms_in;
    levels = 0;
    while (n > 1) begin
      n      = (n + 3) / 4;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned NS = tree_levels(NTAPS);
  localparam int unsigned G_W = 16;  // product tap and error
  localparam int unsigned PROD_W = G_W + SMP_W;
  localparam int unsigned TERM_W = PROD_W + 2;
  localparam int unsigned SUM_W = TERM_W + 2 * NS;
  localparam int unsigned SQ_W = 2 * G_W;
  localparam int unsigned POW_W = 25;
  localparam int unsigned GRAD_W = PROD_W + 2;

  // Stage s holds the registers written at the end of issue cycle + s - 1
  localparam int unsigned S_IN = 1;
  localparam int unsigned S_SUM = 3 + NS;  // products at 2, terms at 3
  localparam int unsigned S_Y = S_SUM + 1;
  localparam int unsigned S_SQ = S_Y + 1;
  localparam int unsigned S_POW = S_SQ + 1;
  localparam int unsigned S_DIST = S_POW + 1;
  localparam int unsigned S_ERRP = S_DIST + 1;
  localparam int unsigned S_ERR = S_ERRP + 1;
  localparam int unsigned S_GMUL = S_ERR + 1;
  localparam int unsigned S_GSUM = S_GMUL + 1;
  localparam int unsigned S_INC = S_GSUM + 1;
  localparam int unsigned STAGES = S_INC;

  // Radii in symbol scale squared
  localparam logic signed [POW_W:0] RC_QPSK = 26'sd294912;
  localparam logic signed [POW_W:0] RC_16 = 26'sd216269;
  localparam logic signed [POW_W:0] RR_1 = 26'sd32768;
  localparam logic signed [POW_W:0] RR_2 = 26'sd163840;
  localparam logic signed [POW_W:0] RR_3 = 26'sd294912;
  localparam logic [POW_W-1:0] TR_12 = 25'd85788;
  localparam logic [POW_W-1:0] TR_23 = 25'd224595;

  typedef logic signed [G_W-1:0] g_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [GRAD_W-1:0] grad_t;

  typedef struct packed {
    g_t re;
    g_t im;
  } cg_t;

  typedef osd_smp_t [1:0][1:0][NTAPS-1:0] win_arr_t;
  typedef osd_sym_t [1:0][1:0] ref_arr_t;

  // ---------------------------------------------------------------------------
  // Saturation helpers
  // ---------------------------------------------------------------------------
  function automatic g_t sat16_from(input logic signed [39:0] value);
    if (value > 40'sd32767) begin
      return 16'sh7fff;
    end else if (value < -40'sd32768) begin
      return 16'sh8000;
    end
    return g_t'(value);
  endfunction

  function automatic logic signed [MTAP_W-1:0] sat24_from(input logic signed [39:0] value);
    if (value > 40'sd8388607) begin
      return 24'sh7fffff;
    end else if (value < -40'sd8388608) begin
      return 24'sh800000;
    end
    return MTAP_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Valid, context and side data
  // ---------------------------------------------------------------------------
  logic      [MAX_NSC-1:0]            flush_all;
  logic      [   STAGES:1]            vld_q;
  logic      [   STAGES:1][CTX_W-1:0] ctx_q;
  osd_mode_e [   STAGES:1]            mode_q;
  logic      [   STAGES:1]            mod16_q;
  logic      [   STAGES:1][      4:0] step_q;

  assign flush_all = MAX_NSC'(flush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= '0;
      ctx_q <= '0;
    end else begin
      vld_q[1] <= issue_valid & ~flush_all[issue_ctx];
      ctx_q[1] <= issue_ctx;
      for (int unsigned s = 2; s <= STAGES; s++) begin
        vld_q[s] <= vld_q[s-1] & ~flush_all[ctx_q[s-1]];
        ctx_q[s] <= ctx_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    mode_q[1]  <= issue_mode;
    mod16_q[1] <= issue_mod16;
    step_q[1]  <= issue_step;
    for (int unsigned s = 2; s <= STAGES; s++) begin
      mode_q[s]  <= mode_q[s-1];
      mod16_q[s] <= mod16_q[s-1];
      step_q[s]  <= step_q[s-1];
    end
  end

  // Windows travel to the gradient products, references to the error. The
  // RAM output register stands in for the window flops of stage S_IN.
  win_arr_t [S_ERR:S_IN+1]            win_q;
  ref_arr_t [       S_Y:1]            ref_q;
  cg_t      [         3:0][NTAPS-1:0] tap_q;

  always_ff @(posedge clk) begin
    win_q[S_IN+1] <= read_win;
    ref_q[1]      <= issue_ref;
    for (int unsigned s = S_IN + 2; s <= S_ERR; s++) begin
      win_q[s] <= win_q[s-1];
    end
    for (int unsigned s = 2; s <= S_Y; s++) begin
      ref_q[s] <= ref_q[s-1];
    end
    for (int unsigned f = 0; f < 4; f++) begin
      for (int unsigned k = 0; k < NTAPS; k++) begin
        tap_q[f][k].re <= g_t'(issue_taps[f][k].re >>> (MTAP_W - G_W));
        tap_q[f][k].im <= g_t'(issue_taps[f][k].im >>> (MTAP_W - G_W));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output products, [pick][output][tap][input]
  // ---------------------------------------------------------------------------
  prod_t [1:0][1:0][NTAPS-1:0][1:0] p_rr_q;
  prod_t [1:0][1:0][NTAPS-1:0][1:0] p_ii_q;
  prod_t [1:0][1:0][NTAPS-1:0][1:0] p_ri_q;
  prod_t [1:0][1:0][NTAPS-1:0][1:0] p_ir_q;

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        for (int unsigned k = 0; k < NTAPS; k++) begin
          for (int unsigned i = 0; i < 2; i++) begin
            p_rr_q[q][o][k][i] <= tap_q[2*o+i][k].re * read_win[q][i][k].re;
            p_ii_q[q][o][k][i] <= tap_q[2*o+i][k].im * read_win[q][i][k].im;
            p_ri_q[q][o][k][i] <= tap_q[2*o+i][k].re * read_win[q][i][k].im;
            p_ir_q[q][o][k][i] <= tap_q[2*o+i][k].im * read_win[q][i][k].re;
          end
        end
      end
    end
  end

  // Complex products of both inputs of one tap
  term_t [1:0][1:0][1:0][NTAPS-1:0] term_q;

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        for (int unsigned k = 0; k < NTAPS; k++) begin
          term_q[q][o][0][k] <= (TERM_W'(p_rr_q[q][o][k][0]) - TERM_W'(p_ii_q[q][o][k][0]))
                              + (TERM_W'(p_rr_q[q][o][k][1]) - TERM_W'(p_ii_q[q][o][k][1]));
          term_q[q][o][1][k] <= (TERM_W'(p_ri_q[q][o][k][0]) + TERM_W'(p_ir_q[q][o][k][0]))
                              + (TERM_W'(p_ri_q[q][o][k][1]) + TERM_W'(p_ir_q[q][o][k][1]));
        end
      end
    end
  end

  // Tap sums, [pick][output][part]
  sum_t [1:0][1:0][1:0] out_sum;

  for (genvar q = 0; q < 2; q++) begin : g_pick
    for (genvar o = 0; o < 2; o++) begin : g_out
      for (genvar part = 0; part < 2; part++) begin : g_part
        osd_upd_sum #(
            .CFG   (CFG),
            .TERMS (NTAPS),
            .TERM_W(TERM_W),
            .SUM_W (SUM_W)
        ) u_sum (
            .clk  (clk),
            .terms(term_q[q][o][part]),
            .sum  (out_sum[q][o][part])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs y, [pick][output]
  // ---------------------------------------------------------------------------
  cg_t [S_ERRP:S_Y][1:0][1:0] y_q;

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        y_q[S_Y][q][o].re <= sat16_from(40'(sum_t'(out_sum[q][o][0]) >>> 8));
        y_q[S_Y][q][o].im <= sat16_from(40'(sum_t'(out_sum[q][o][1]) >>> 8));
      end
    end
    for (int unsigned s = S_Y + 1; s <= S_ERRP; s++) begin
      y_q[s] <= y_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  sq_t  [        1:0][1:0]            sq_re_q;
  sq_t  [        1:0][1:0]            sq_im_q;
  cg_t  [S_ERRP:S_SQ][1:0][      1:0] edd_q;
  logic [        1:0][1:0][POW_W-1:0] pow_q;
  g_t   [        1:0][1:0]            dist_q;
  g_t   [        1:0][1:0]            dist_d_q;
  sq_t  [        1:0][1:0]            ep_re_q;
  sq_t  [        1:0][1:0]            ep_im_q;
  cg_t  [        1:0][1:0]            err_q;
  cg_t  [        1:0][1:0]            nrg_q;

  // Error of the DD mode from the reference
  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        sq_re_q[q][o] <= y_q[S_Y][q][o].re * y_q[S_Y][q][o].re;
        sq_im_q[q][o] <= y_q[S_Y][q][o].im * y_q[S_Y][q][o].im;
        edd_q[S_SQ][q][o].re <= sat16_from(
            40'(ref_q[S_Y][q][o].re) * 40'sd16 - 40'(y_q[S_Y][q][o].re)
        );
        edd_q[S_SQ][q][o].im <= sat16_from(
            40'(ref_q[S_Y][q][o].im) * 40'sd16 - 40'(y_q[S_Y][q][o].im)
        );
      end
    end
    for (int unsigned s = S_SQ + 1; s <= S_ERRP; s++) begin
      edd_q[s] <= edd_q[s-1];
    end
  end

  // Power in symbol scale squared
  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        pow_q[q][o] <= POW_W'(({1'b0, sq_re_q[q][o]} + {1'b0, sq_im_q[q][o]}) >> 8);
      end
    end
  end

  // Radius distance
  always_ff @(posedge clk) begin
    logic signed [POW_W:0] radius;
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        if (mode_q[S_POW] == MODE_RDE) begin
          if (pow_q[q][o] < TR_12) begin
            radius = RR_1;
          end else if (pow_q[q][o] < TR_23) begin
            radius = RR_2;
          end else begin
            radius = RR_3;
          end
        end else begin
          radius = mod16_q[S_POW] ? RC_16 : RC_QPSK;
        end
        dist_q[q][o] <= sat16_from((40'(radius) - 40'($signed({1'b0, pow_q[q][o]}))) >>> 5);
      end
    end
  end

  // Error products
  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        ep_re_q[q][o]  <= y_q[S_DIST][q][o].re * dist_q[q][o];
        ep_im_q[q][o]  <= y_q[S_DIST][q][o].im * dist_q[q][o];
        dist_d_q[q][o] <= dist_q[q][o];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        if (mode_q[S_ERRP] == MODE_DD) begin
          err_q[q][o] <= edd_q[S_ERRP][q][o];
          nrg_q[q][o] <= edd_q[S_ERRP][q][o];
        end else begin
          nrg_q[q][o].re <= dist_d_q[q][o];
          nrg_q[q][o].im <= '0;
          err_q[q][o].re <= sat16_from(40'(ep_re_q[q][o] >>> 13));
          err_q[q][o].im <= sat16_from(40'(ep_im_q[q][o] >>> 13));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gradient products, [pick][filter][tap]
  // ---------------------------------------------------------------------------
  prod_t [1:0][3:0][NTAPS-1:0] gp_rr_q;
  prod_t [1:0][3:0][NTAPS-1:0] gp_ii_q;
  prod_t [1:0][3:0][NTAPS-1:0] gp_ir_q;
  prod_t [1:0][3:0][NTAPS-1:0] gp_ri_q;
  sq_t   [1:0][1:0][      1:0] esq_q;

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned f = 0; f < 4; f++) begin
        for (int unsigned k = 0; k < NTAPS; k++) begin
          gp_rr_q[q][f][k] <= err_q[q][f/2].re * win_q[S_ERR][q][f%2][k].re;
          gp_ii_q[q][f][k] <= err_q[q][f/2].im * win_q[S_ERR][q][f%2][k].im;
          gp_ir_q[q][f][k] <= err_q[q][f/2].im * win_q[S_ERR][q][f%2][k].re;
          gp_ri_q[q][f][k] <= err_q[q][f/2].re * win_q[S_ERR][q][f%2][k].im;
        end
      end
      for (int unsigned o = 0; o < 2; o++) begin
        esq_q[q][o][0] <= nrg_q[q][o].re * nrg_q[q][o].re;
        esq_q[q][o][1] <= nrg_q[q][o].im * nrg_q[q][o].im;
      end
    end
  end

  // Sum of both picks, e times conj(x)
  grad_t [3:0][NTAPS-1:0] grad_re_q;
  grad_t [3:0][NTAPS-1:0] grad_im_q;
  logic  [1:0][ SQ_W+1:0] eacc_q;

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < 4; f++) begin
      for (int unsigned k = 0; k < NTAPS; k++) begin
        grad_re_q[f][k] <= (GRAD_W'(gp_rr_q[0][f][k]) + GRAD_W'(gp_ii_q[0][f][k]))
                         + (GRAD_W'(gp_rr_q[1][f][k]) + GRAD_W'(gp_ii_q[1][f][k]));
        grad_im_q[f][k] <= (GRAD_W'(gp_ir_q[0][f][k]) - GRAD_W'(gp_ri_q[0][f][k]))
                         + (GRAD_W'(gp_ir_q[1][f][k]) - GRAD_W'(gp_ri_q[1][f][k]));
      end
    end
    for (int unsigned q = 0; q < 2; q++) begin
      eacc_q[q] <= ((SQ_W + 2)'(unsigned'(esq_q[q][0][0])) + (SQ_W + 2)'(unsigned'(esq_q[q][0][1])))
                 + ((SQ_W + 2)'(unsigned'(esq_q[q][1][0])) + (SQ_W + 2)'(unsigned'(esq_q[q][1][1])));
    end
  end

  // ---------------------------------------------------------------------------
  // Step and energy
  // ---------------------------------------------------------------------------
  osd_mtap_t [         3:0][NTAPS-1:0] inc_q;
  logic      [ENERGY_W-1:0]            energy_q;

  function automatic logic signed [MTAP_W-1:0] step_part(input grad_t grad, input logic [4:0] step);
    logic signed [39:0] wide;
    logic signed [39:0] half;
    wide = 40'(grad);
    half = (step == 5'd0) ? 40'sd0 : (40'sd1 <<< (step - 5'd1));
    return sat24_from((wide + half) >>> step);
  endfunction

  always_ff @(posedge clk) begin
    logic [SQ_W+2:0] total;
    for (int unsigned f = 0; f < 4; f++) begin
      for (int unsigned k = 0; k < NTAPS; k++) begin
        inc_q[f][k].re <= step_part(grad_re_q[f][k], step_q[S_GSUM]);
        inc_q[f][k].im <= step_part(grad_im_q[f][k], step_q[S_GSUM]);
      end
    end
    total = ((SQ_W + 3)'(eacc_q[0]) + (SQ_W + 3)'(eacc_q[1])) >> 12;
    if (total > (SQ_W + 3)'({ENERGY_W{1'b1}})) begin
      energy_q <= '1;
    end else begin
      energy_q <= ENERGY_W'(total);
    end
  end

  assign land_valid  = vld_q[STAGES];
  assign land_ctx    = ctx_q[STAGES];
  assign land_inc    = inc_q;
  assign land_energy = energy_q;

endmodule

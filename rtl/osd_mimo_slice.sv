// =============================================================================
// osd_mimo_slice.sv : one butterfly output symbol, stages 2 to 8
// =============================================================================

module osd_mimo_slice
  import osd_pkg::*;
#(
    parameter  osd_cfg_t    CFG       = OSD_CFG_DEFAULT,
    localparam int unsigned NTAPS     = CFG.ntaps,
    localparam int unsigned SMP_SUM_W = SMP_W + 1,
    localparam int unsigned TAP_SUM_W = TAP_W + 1
) (
    input logic clk,

    // Window of both input polarizations, newest sample at tap 0
    input osd_smp_t    [1:0][NTAPS-1:0]                smp,
    input logic signed [1:0][NTAPS-1:0][SMP_SUM_W-1:0] smp_sum,

    // Filters from input polarization 0 and 1
    input logic signed [1:0][NTAPS-1:0][    TAP_W-1:0] tap_re,
    input logic signed [1:0][NTAPS-1:0][TAP_SUM_W-1:0] tap_diff,
    input logic signed [1:0][NTAPS-1:0][TAP_SUM_W-1:0] tap_sum,

    output osd_sym_t sym
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PROD_W = SMP_SUM_W + TAP_W;
  localparam int unsigned SUM1_N = NTAPS;
  localparam int unsigned SUM2_N = (SUM1_N + 3) / 4;
  localparam int unsigned SUM3_N = (SUM2_N + 3) / 4;
  localparam int unsigned SUM4_N = (SUM3_N + 3) / 4;
  localparam int unsigned SUM1_W = SMP_W + TAP_W + 2;
  localparam int unsigned SUM2_W = SUM1_W + 2;
  localparam int unsigned SUM3_W = SUM2_W + 2;
  localparam int unsigned ACC_W = SUM3_W + 2;
  localparam int unsigned RND_W = ACC_W - TAP_FRAC;

  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (TAP_FRAC - 1);
  localparam logic signed [RND_W-1:0] SYM_MAX = RND_W'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [RND_W-1:0] SYM_MIN = -RND_W'(1 << (SYM_W - 1));

  // ---------------------------------------------------------------------------
  // Stage 2: three real products per complex tap
  // ---------------------------------------------------------------------------
  // With sample a + jb and tap c + jd, the products are c(a + b), a(d - c)
  // and b(c + d). Every one is exact, so the sums below equal those of the
  // four-product form bit for bit.
  logic signed [1:0][NTAPS-1:0][PROD_W-1:0] prod_shared;
  logic signed [1:0][NTAPS-1:0][PROD_W-1:0] prod_by_re;
  logic signed [1:0][NTAPS-1:0][PROD_W-1:0] prod_by_im;

  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      for (int k = 0; k < NTAPS; k++) begin
        prod_shared[q][k] <= $signed(smp_sum[q][k]) * $signed(tap_re[q][k]);
        prod_by_re[q][k]  <= $signed(smp[q][k].re) * $signed(tap_diff[q][k]);
        prod_by_im[q][k]  <= $signed(smp[q][k].im) * $signed(tap_sum[q][k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: complex products, both input polarizations
  // ---------------------------------------------------------------------------
  // Indexed [re, im][tap]
  logic signed [1:0][SUM1_N-1:0][SUM1_W-1:0] sum1;

  function automatic logic signed [SUM1_W-1:0] wide1(input logic [PROD_W-1:0] value);
    return SUM1_W'($signed(value));
  endfunction

  always_ff @(posedge clk) begin
    for (int m = 0; m < SUM1_N; m++) begin
      sum1[0][m] <= (wide1(
          prod_shared[0][m]
      ) - wide1(
          prod_by_im[0][m]
      )) + (wide1(
          prod_shared[1][m]
      ) - wide1(
          prod_by_im[1][m]
      ));
      sum1[1][m] <= (wide1(
          prod_shared[0][m]
      ) + wide1(
          prod_by_re[0][m]
      )) + (wide1(
          prod_shared[1][m]
      ) + wide1(
          prod_by_re[1][m]
      ));
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 to 6: adder tree, four terms per stage
  // ---------------------------------------------------------------------------
  logic signed [1:0][SUM2_N-1:0][SUM2_W-1:0] sum2;
  logic signed [1:0][SUM3_N-1:0][SUM3_W-1:0] sum3;
  logic signed [1:0][ ACC_W-1:0]             acc;

  function automatic logic signed [SUM2_W-1:0] tree4_sum2(
      input logic signed [SUM1_N-1:0][SUM1_W-1:0] terms, input int group);
    logic signed [SUM2_W-1:0] total;
    total = '0;
    for (int n = 4 * group; n < 4 * group + 4; n++) begin
      if (n < SUM1_N) begin
        total = total + SUM2_W'($signed(terms[n]));
      end
    end
    return total;
  endfunction

  function automatic logic signed [SUM3_W-1:0] tree4_sum3(
      input logic signed [SUM2_N-1:0][SUM2_W-1:0] terms, input int group);
    logic signed [SUM3_W-1:0] total;
    total = '0;
    for (int n = 4 * group; n < 4 * group + 4; n++) begin
      if (n < SUM2_N) begin
        total = total + SUM3_W'($signed(terms[n]));
      end
    end
    return total;
  endfunction

  function automatic logic signed [ACC_W-1:0] tree4_acc(
      input logic signed [SUM3_N-1:0][SUM3_W-1:0] terms);
    logic signed [ACC_W-1:0] total;
    total = '0;
    for (int n = 0; n < SUM3_N; n++) begin
      total = total + ACC_W'($signed(terms[n]));
    end
    return total;
  endfunction

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      for (int m = 0; m < SUM2_N; m++) begin
        sum2[c][m] <= tree4_sum2(sum1[c], m);
      end
      for (int m = 0; m < SUM3_N; m++) begin
        sum3[c][m] <= tree4_sum3(sum2[c], m);
      end
      acc[c] <= tree4_acc(sum3[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: rounding
  // ---------------------------------------------------------------------------
  logic signed [1:0][RND_W-1:0] rnd;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      rnd[c] <= RND_W'(($signed(acc[c]) + ROUND_HALF) >>> TAP_FRAC);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: saturation
  // ---------------------------------------------------------------------------
  function automatic logic signed [SYM_W-1:0] saturate(input logic signed [RND_W-1:0] value);
    if (value > SYM_MAX) begin
      return SYM_MAX[SYM_W-1:0];
    end else if (value < SYM_MIN) begin
      return SYM_MIN[SYM_W-1:0];
    end
    return value[SYM_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    sym.re <= saturate(rnd[0]);
    sym.im <= saturate(rnd[1]);
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (SUM4_N == 1)
    else $fatal(1, "osd_mimo_slice: adder tree too shallow");
    assert (RND_W > SYM_W)
    else $fatal(1, "osd_mimo_slice: rounded sum narrower than a symbol");
  end

  // Three-product form against the plain complex product, from the third
  // cycle on because the products are not reset
  logic signed [1:0][SUM1_N-1:0][SUM1_W-1:0] plain1;

  always_comb begin
    for (int m = 0; m < SUM1_N; m++) begin
      plain1[0][m] = '0;
      plain1[1][m] = '0;
      for (int q = 0; q < 2; q++) begin
        logic signed [SUM1_W-1:0] sample_re;
        logic signed [SUM1_W-1:0] sample_im;
        logic signed [SUM1_W-1:0] coef_re;
        logic signed [SUM1_W-1:0] coef_im;
        sample_re = SUM1_W'($signed(smp[q][m].re));
        sample_im = SUM1_W'($signed(smp[q][m].im));
        coef_re   = SUM1_W'($signed(tap_re[q][m]));
        coef_im   = coef_re + SUM1_W'($signed(tap_diff[q][m]));
        plain1[0][m] += sample_re * coef_re - sample_im * coef_im;
        plain1[1][m] += sample_re * coef_im + sample_im * coef_re;
      end
    end
  end

  a_three_products :
  assert property (@(posedge clk) 1'b1 |-> ##2 sum1 == $past(plain1, 2));
`endif

endmodule

// =============================================================================
// osd_cpr_track.sv : polarization tracker products of one output symbol
// =============================================================================

module osd_cpr_track
  import osd_pkg::*;
  import osd_cpr_trig_pkg::*;
#(
    localparam int unsigned J_W    = 16,
    localparam int unsigned TSUM_W = J_W + SYM_W + 2
) (
    input logic clk,

    // Symbols s(j + t) of both inputs, [tap][input]
    input osd_sym_t [TRK_TAPS-1:0][1:0] sym,

    // Tracker taps and the sums of their parts, [tap][output][input]
    input logic [TRK_TAPS-1:0][1:0][1:0][J_W-1:0] tap_re,
    input logic [TRK_TAPS-1:0][1:0][1:0][J_W-1:0] tap_im,
    input logic [TRK_TAPS-1:0][1:0][1:0][  J_W:0] tap_sum,

    // Complex products of both inputs, two cycles later, [output][tap]
    output logic [1:0][TRK_TAPS-1:0][TSUM_W-1:0] sum_re,
    output logic [1:0][TRK_TAPS-1:0][TSUM_W-1:0] sum_im
);

  localparam int unsigned NT = TRK_TAPS;
  localparam int unsigned GAUSS_W = J_W + SYM_W + 1;

  typedef logic signed [GAUSS_W-1:0] gauss_t;
  typedef logic signed [TSUM_W-1:0] tsum_t;

  // ---------------------------------------------------------------------------
  // Products, [output][tap][input]
  // ---------------------------------------------------------------------------
  // With the tap a + jb and the symbol c + jd, the product is
  // c (a + b) - b (c + d) + j (c (a + b) + a (d - c)), exact like the four
  // real products it replaces.
  gauss_t [1:0][NT-1:0][1:0] prod_c_q;
  gauss_t [1:0][NT-1:0][1:0] prod_b_q;
  gauss_t [1:0][NT-1:0][1:0] prod_a_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < NT; t++) begin
        for (int q = 0; q < 2; q++) begin
          gauss_t c;
          gauss_t d;
          c = gauss_t'(sym[t][q].re);
          d = gauss_t'(sym[t][q].im);
          prod_c_q[p][t][q] <= c * gauss_t'($signed(tap_sum[t][p][q]));
          prod_b_q[p][t][q] <= gauss_t'($signed(tap_im[t][p][q])) * (c + d);
          prod_a_q[p][t][q] <= gauss_t'($signed(tap_re[t][p][q])) * (d - c);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums per tap
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < NT; t++) begin
        sum_re[p][t] <= tsum_t'(prod_c_q[p][t][0]) - tsum_t'(prod_b_q[p][t][0])
                      + tsum_t'(prod_c_q[p][t][1]) - tsum_t'(prod_b_q[p][t][1]);
        sum_im[p][t] <= tsum_t'(prod_c_q[p][t][0]) + tsum_t'(prod_a_q[p][t][0])
                      + tsum_t'(prod_c_q[p][t][1]) + tsum_t'(prod_a_q[p][t][1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The three-product form needs the tap sums of the parts
  logic sums_match;

  always_comb begin
    sums_match = 1'b1;
    for (int t = 0; t < NT; t++) begin
      for (int p = 0; p < 2; p++) begin
        for (int q = 0; q < 2; q++) begin
          logic signed [J_W:0] sum;
          sum = (J_W + 1)'($signed(tap_re[t][p][q])) + (J_W + 1)'($signed(tap_im[t][p][q]));
          sums_match &= $signed(tap_sum[t][p][q]) == sum;
        end
      end
    end
  end

  a_tap_sums :
  assert property (@(posedge clk) sums_match);

  // Against the four real products, from the third cycle on because the
  // products are not reset
  tsum_t [1:0][NT-1:0] plain_re;
  tsum_t [1:0][NT-1:0] plain_im;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < NT; t++) begin
        plain_re[p][t] = '0;
        plain_im[p][t] = '0;
        for (int q = 0; q < 2; q++) begin
          tsum_t a;
          tsum_t b;
          tsum_t c;
          tsum_t d;
          a = tsum_t'($signed(tap_re[t][p][q]));
          b = tsum_t'($signed(tap_im[t][p][q]));
          c = tsum_t'(sym[t][q].re);
          d = tsum_t'(sym[t][q].im);
          plain_re[p][t] += a * c - b * d;
          plain_im[p][t] += a * d + b * c;
        end
      end
    end
  end

  tsum_t [1:0][1:0][NT-1:0] plain;
  tsum_t [1:0][1:0][NT-1:0] sums;

  assign plain = {plain_re, plain_im};
  assign sums  = {sum_re, sum_im};

  a_products :
  assert property (@(posedge clk) 1'b1 |-> ##2 sums == $past(plain, 2));
`endif

endmodule

// =============================================================================
// osd_upd_out.sv : equalizer output of one pick and polarization
// =============================================================================

module osd_upd_out
  import osd_pkg::*;
  import osd_upd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    // Assertions on, every stage filled since time zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic settled,
    /* verilator lint_on UNUSEDSIGNAL */

    // Product taps of the two filters of this output and the sums of their
    // parts, [input][tap]
    input cg_t   [1:0][CFG.ntaps-1:0] tap,
    input gsum_t [1:0][CFG.ntaps-1:0] tap_sum,

    // Window of the pick from the capture RAM, [input][tap]
    input osd_smp_t [1:0][CFG.ntaps-1:0] win,

    output cg_t y
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned NS = tree_levels(NTAPS);
  localparam int unsigned GAUSS_W = PROD_W + 1;
  localparam int unsigned TERM_W = PROD_W + 2;
  localparam int unsigned SUM_W = TERM_W + 2 * NS;

  typedef logic signed [GAUSS_W-1:0] gauss_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Products, [tap][input]
  // ---------------------------------------------------------------------------
  // With the tap a + jb and the sample c + jd, the product is
  // c (a + b) - b (c + d) + j (c (a + b) + a (d - c)), exact like the four
  // real products it replaces.
  gauss_t [NTAPS-1:0][1:0] p_c_q;
  gauss_t [NTAPS-1:0][1:0] p_b_q;
  gauss_t [NTAPS-1:0][1:0] p_a_q;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NTAPS; k++) begin
      for (int unsigned i = 0; i < 2; i++) begin
        p_c_q[k][i] <= gauss_t'(win[i][k].re) * gauss_t'(tap_sum[i][k]);
        p_b_q[k][i] <= gauss_t'(tap[i][k].im) * (gauss_t'(win[i][k].re) + gauss_t'(win[i][k].im));
        p_a_q[k][i] <= gauss_t'(tap[i][k].re) * (gauss_t'(win[i][k].im) - gauss_t'(win[i][k].re));
      end
    end
  end

  // Complex products of both inputs of one tap, [part][tap]
  term_t [1:0][NTAPS-1:0] term_q;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NTAPS; k++) begin
      term_q[0][k] <= (TERM_W'(p_c_q[k][0]) - TERM_W'(p_b_q[k][0]))
                    + (TERM_W'(p_c_q[k][1]) - TERM_W'(p_b_q[k][1]));
      term_q[1][k] <= (TERM_W'(p_c_q[k][0]) + TERM_W'(p_a_q[k][0]))
                    + (TERM_W'(p_c_q[k][1]) + TERM_W'(p_a_q[k][1]));
    end
  end

  // ---------------------------------------------------------------------------
  // Tap sums and rounding
  // ---------------------------------------------------------------------------
  sum_t [1:0] out_sum;

  for (genvar part = 0; part < 2; part++) begin : g_part
    osd_upd_sum #(
        .TERMS (NTAPS),
        .TERM_W(TERM_W),
        .SUM_W (SUM_W)
    ) u_sum (
        .clk(clk),
        .settled(settled),
        .terms(term_q[part]),
        .sum(out_sum[part])
    );
  end

  always_ff @(posedge clk) begin
    y.re <= sat16_from(40'(out_sum[0] >>> 8));
    y.im <= sat16_from(40'(out_sum[1] >>> 8));
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned LAT = 3 + NS;
  cg_t plain_y;

  // Output from the four-product complex form
  always_comb begin
    logic signed [39:0] acc_re;
    logic signed [39:0] acc_im;
    acc_re = '0;
    acc_im = '0;
    for (int unsigned k = 0; k < NTAPS; k++) begin
      for (int unsigned i = 0; i < 2; i++) begin
        acc_re = acc_re + 40'(tap[i][k].re) * 40'(win[i][k].re) - 40'(tap[i][k].im) * 40'(win[i][k].im);
        acc_im = acc_im + 40'(tap[i][k].re) * 40'(win[i][k].im) + 40'(tap[i][k].im) * 40'(win[i][k].re);
      end
    end
    plain_y.re = sat16_from(acc_re >>> 8);
    plain_y.im = sat16_from(acc_im >>> 8);
  end

  // The pre-added operand is the sum of the tap parts
  for (genvar i = 0; i < 2; i++) begin : g_sva_input
    for (genvar k = 0; k < NTAPS; k++) begin : g_tap
      a_out_tap_sum :
      assert property (@(posedge clk) disable iff (!settled)
        (tap_sum[i][k] == gsum_t'(tap[i][k].re) + gsum_t'(tap[i][k].im)));
    end
  end

  // The three-product form gives exactly the plain output
  a_out_plain :
  assert property (@(posedge clk) disable iff (!settled) (y == $past(plain_y, LAT)));
`endif

endmodule

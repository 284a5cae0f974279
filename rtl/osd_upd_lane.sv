// =============================================================================
// osd_upd_lane.sv : gradient and tap increment of one filter
// =============================================================================

module osd_upd_lane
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

    // Error of the filter output and window of the filter input, [pick]
    input cg_t      [1:0]                err,
    input osd_smp_t [1:0][CFG.ntaps-1:0] win,

    // Step of stage S_GSUM
    input logic [4:0] step,

    output osd_mtap_t [CFG.ntaps-1:0] inc
);

  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned GAUSS_W = PROD_W + 1;
  localparam int unsigned GRAD_W = PROD_W + 2;

  typedef logic signed [GAUSS_W-1:0] gauss_t;
  typedef logic signed [GRAD_W-1:0] grad_t;

  // ---------------------------------------------------------------------------
  // Products e times conj(x), [pick][tap]
  // ---------------------------------------------------------------------------
  // With the error a + jb and the sample c + jd, the product is
  // c (a + b) - b (c - d) + j (c (a + b) - a (c + d)), exact like the four
  // real products it replaces.
  gsum_t  [1:0]           err_sum;
  gauss_t [1:0][NTAPS-1:0] gp_c_q;
  gauss_t [1:0][NTAPS-1:0] gp_b_q;
  gauss_t [1:0][NTAPS-1:0] gp_a_q;

  always_comb begin
    for (int unsigned q = 0; q < 2; q++) begin
      err_sum[q] = gsum_t'(err[q].re) + gsum_t'(err[q].im);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned k = 0; k < NTAPS; k++) begin
        gp_c_q[q][k] <= gauss_t'(win[q][k].re) * gauss_t'(err_sum[q]);
        gp_b_q[q][k] <= gauss_t'(err[q].im) * (gauss_t'(win[q][k].re) - gauss_t'(win[q][k].im));
        gp_a_q[q][k] <= gauss_t'(err[q].re) * (gauss_t'(win[q][k].re) + gauss_t'(win[q][k].im));
      end
    end
  end

  // Sum of both picks
  grad_t [NTAPS-1:0] grad_re_q;
  grad_t [NTAPS-1:0] grad_im_q;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NTAPS; k++) begin
      grad_re_q[k] <= (GRAD_W'(gp_c_q[0][k]) - GRAD_W'(gp_b_q[0][k]))
                    + (GRAD_W'(gp_c_q[1][k]) - GRAD_W'(gp_b_q[1][k]));
      grad_im_q[k] <= (GRAD_W'(gp_c_q[0][k]) - GRAD_W'(gp_a_q[0][k]))
                    + (GRAD_W'(gp_c_q[1][k]) - GRAD_W'(gp_a_q[1][k]));
    end
  end

  // ---------------------------------------------------------------------------
  // Step shift with rounding
  // ---------------------------------------------------------------------------
  function automatic logic signed [MTAP_W-1:0] step_part(input grad_t grad, input logic [4:0] shift);
    logic signed [39:0] wide;
    logic signed [39:0] half;
    wide = 40'(grad);
    half = (shift == 5'd0) ? 40'sd0 : (40'sd1 <<< (shift - 5'd1));
    return sat24_from((wide + half) >>> shift);
  endfunction

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NTAPS; k++) begin
      inc[k].re <= step_part(grad_re_q[k], step);
      inc[k].im <= step_part(grad_im_q[k], step);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  grad_t [NTAPS-1:0] plain_re;
  grad_t [NTAPS-1:0] plain_im;

  // Gradient from the four-product form of e times conj(x)
  always_comb begin
    for (int unsigned k = 0; k < NTAPS; k++) begin
      plain_re[k] = '0;
      plain_im[k] = '0;
      for (int unsigned q = 0; q < 2; q++) begin
        plain_re[k] = plain_re[k] + GRAD_W'(err[q].re) * GRAD_W'(win[q][k].re)
                    + GRAD_W'(err[q].im) * GRAD_W'(win[q][k].im);
        plain_im[k] = plain_im[k] + GRAD_W'(err[q].im) * GRAD_W'(win[q][k].re)
                    - GRAD_W'(err[q].re) * GRAD_W'(win[q][k].im);
      end
    end
  end

  for (genvar k = 0; k < NTAPS; k++) begin : g_sva_tap
    // The three-product form gives exactly the plain gradient
    a_lane_grad :
    assert property (@(posedge clk) disable iff (!settled)
      (grad_re_q[k] == $past(plain_re[k], 2))
                           && (grad_im_q[k] == $past(plain_im[k], 2)));

    // Rounding and saturation never turn the sign of a gradient part
    a_lane_sign :
    assert property (@(posedge clk) disable iff (!settled)
      (inc[k].re[MTAP_W-1] ? $past(grad_re_q[k] < 0) : 1'b1)
                           && (inc[k].im[MTAP_W-1] ? $past(grad_im_q[k] < 0) : 1'b1));
  end
`endif

endmodule

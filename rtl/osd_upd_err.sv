// =============================================================================
// osd_upd_err.sv : error of one pick and polarization
// =============================================================================

module osd_upd_err
  import osd_pkg::*;
  import osd_upd_pkg::*;
(
    input logic clk,
    // Assertions on, every stage filled since time zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic settled,
    /* verilator lint_on UNUSEDSIGNAL */

    // Output and reference of stage S_Y
    input cg_t      y,
    input osd_sym_t dd_ref,

    // Mode of stage S_POW for the radius, of stage S_ERRP for the error
    input logic rde,
    input logic mod16,
    input logic dd,

    // Error and energy term of stage S_ERR
    output cg_t err,
    output cg_t nrg
);

  // ---------------------------------------------------------------------------
  // Stages from the output register
  // ---------------------------------------------------------------------------
  localparam int unsigned S_Y = 0;
  localparam int unsigned S_SQ = S_Y + 1;
  localparam int unsigned S_DIST = S_SQ + 2;
  localparam int unsigned S_ERRP = S_DIST + 1;
  localparam int unsigned SQ_W = 2 * G_W;
  localparam int unsigned POW_W = 25;

  // Radii in symbol scale squared
  localparam logic signed [POW_W:0] RC_QPSK = 26'sd294912;
  localparam logic signed [POW_W:0] RC_16 = 26'sd216269;
  localparam logic signed [POW_W:0] RR_1 = 26'sd32768;
  localparam logic signed [POW_W:0] RR_2 = 26'sd163840;
  localparam logic signed [POW_W:0] RR_3 = 26'sd294912;
  localparam logic [POW_W-1:0] TR_12 = 25'd85788;
  localparam logic [POW_W-1:0] TR_23 = 25'd224595;

  typedef logic signed [SQ_W-1:0] sq_t;

  cg_t [S_ERRP:S_Y+1] y_q;

  always_ff @(posedge clk) begin
    y_q[S_Y+1] <= y;
    for (int unsigned s = S_Y + 2; s <= S_ERRP; s++) begin
      y_q[s] <= y_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Squares and the error of the DD mode
  // ---------------------------------------------------------------------------
  sq_t                    sq_re_q;
  sq_t                    sq_im_q;
  cg_t  [S_ERRP:S_SQ]     edd_q;
  logic [   POW_W-1:0]    pow_q;
  g_t                     dist_q;
  g_t                     dist_d_q;
  sq_t                    ep_re_q;
  sq_t                    ep_im_q;

  always_ff @(posedge clk) begin
    sq_re_q <= y.re * y.re;
    sq_im_q <= y.im * y.im;
    edd_q[S_SQ].re <= sat16_from(40'(dd_ref.re) * 40'sd16 - 40'(y.re));
    edd_q[S_SQ].im <= sat16_from(40'(dd_ref.im) * 40'sd16 - 40'(y.im));
    for (int unsigned s = S_SQ + 1; s <= S_ERRP; s++) begin
      edd_q[s] <= edd_q[s-1];
    end
  end

  // Power in symbol scale squared
  always_ff @(posedge clk) begin
    pow_q <= POW_W'(({1'b0, sq_re_q} + {1'b0, sq_im_q}) >> 8);
  end

  // Radius distance
  always_ff @(posedge clk) begin
    logic signed [POW_W:0] radius;
    if (rde) begin
      if (pow_q < TR_12) begin
        radius = RR_1;
      end else if (pow_q < TR_23) begin
        radius = RR_2;
      end else begin
        radius = RR_3;
      end
    end else begin
      radius = mod16 ? RC_16 : RC_QPSK;
    end
    dist_q <= sat16_from((40'(radius) - 40'($signed({1'b0, pow_q}))) >>> 5);
  end

  // ---------------------------------------------------------------------------
  // Error of the mode
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    ep_re_q  <= y_q[S_DIST].re * dist_q;
    ep_im_q  <= y_q[S_DIST].im * dist_q;
    dist_d_q <= dist_q;
  end

  always_ff @(posedge clk) begin
    if (dd) begin
      err <= edd_q[S_ERRP];
      nrg <= edd_q[S_ERRP];
    end else begin
      nrg.re <= dist_d_q;
      nrg.im <= '0;
      err.re <= sat16_from(40'(ep_re_q >>> 13));
      err.im <= sat16_from(40'(ep_im_q >>> 13));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned LAT = S_ERRP + 1;
  // The distance is largest for an output of zero power on the QPSK radius
  localparam logic signed [G_W-1:0] DIST_MAX = G_W'(RC_QPSK >>> 5);
  cg_t        dd_err;

  always_comb begin
    dd_err.re = sat16_from(40'(dd_ref.re) * 40'sd16 - 40'(y.re));
    dd_err.im = sat16_from(40'(dd_ref.im) * 40'sd16 - 40'(y.im));
  end

  // DD error of the output and reference LAT cycles before
  a_err_dd :
  assert property (@(posedge clk) disable iff (!settled)
    $past(dd) |-> (err == $past(dd_err, LAT)) && (nrg == err));

  // The CMA and RDE energy term is a real distance below the largest radius
  a_err_dist_range :
  assert property (@(posedge clk) disable iff (!settled)
    !$past(dd) |->
      (nrg.im == '0) && (nrg.re <= DIST_MAX));
`endif

endmodule

// =============================================================================
// osd_acq_quad.sv : fourth power of one symbol for the estimator
// =============================================================================

module osd_acq_quad
  import osd_pkg::*;
  import osd_acq_pkg::*;
(
    input  logic     clk,
    input  logic     en,
    input  osd_sym_t sym,
    output cpx_t     quad
);

  logic signed [2*SYM_W-1:0] sq_aa_q;
  logic signed [2*SYM_W-1:0] sq_bb_q;
  logic signed [2*SYM_W-1:0] sq_ab_q;
  cpx_t                      sq_q;
  logic signed [2*FFT_W-1:0] qd_rr_q;
  logic signed [2*FFT_W-1:0] qd_ii_q;
  logic signed [2*FFT_W-1:0] qd_ri_q;

  always_ff @(posedge clk) begin
    if (en) begin
      sq_aa_q <= sym.re * sym.re;
      sq_bb_q <= sym.im * sym.im;
      sq_ab_q <= sym.re * sym.im;
      sq_q.re <= sat16((40'(sq_aa_q) - 40'(sq_bb_q) + 40'sd128) >>> 8);
      sq_q.im <= sat16((40'(sq_ab_q) + 40'sd64) >>> 7);
      qd_rr_q <= sq_q.re * sq_q.re;
      qd_ii_q <= sq_q.im * sq_q.im;
      qd_ri_q <= sq_q.re * sq_q.im;
      quad.re <= sat16((40'(qd_rr_q) - 40'(qd_ii_q) + 40'sd64) >>> 7);
      quad.im <= sat16((40'(qd_ri_q) + 40'sd32) >>> 6);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam logic signed [FFT_W-1:0] SQ_LIMIT = FFT_W'(1) <<< (2 * SYM_W - 2 - 8);

  a_squares :
  assert property (@(posedge clk) en |=> sq_aa_q >= 0 && sq_bb_q >= 0);

  // The real part of the square has headroom, so it never saturates
  a_square_range :
  assert property (@(posedge clk) en ##1 en [-> 1] |=> sq_q.re >= -SQ_LIMIT && sq_q.re <= SQ_LIMIT);

  logic sym_known;
  logic quad_known;

  assign sym_known  = !$isunknown(sym);
  assign quad_known = !$isunknown(quad);

  a_quad_known :
  assert property (@(posedge clk) en && sym_known ##1 en [-> 1] ##1 en [-> 1] ##1 en [-> 1] |=> quad_known);

  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en));
`endif

endmodule

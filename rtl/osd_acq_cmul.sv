// =============================================================================
// osd_acq_cmul.sv : FFT twiddle read and product
// =============================================================================

module osd_acq_cmul
  import osd_acq_pkg::*;
(
    input logic clk,
    input logic en,

    // Twiddle exponent at the next advance, and a forced exponent 0
    input logic [7:0] exponent,
    input logic       unit,

    // Data of the advance, product three advances later. data_next is what
    // data loads at an advance, so its pre-add is registered here alongside.
    input  cpx_t data_next,
    input  cpx_t data,
    output cpx_t product
);

  cpx_t                    base_q;
  logic          [    1:0] quadrant_q;
  twiddle_sums_t           twiddle_q;
  logic signed   [FFT_W:0] data_sum_q;
  cprod_t                  prod_q;

  // Quarter-circle entry, read a cycle ahead so that only the quadrant turn
  // and the twiddle pre-adds sit in front of twiddle_q. It loads in every
  // cycle because the next advance can come in the next cycle.
  always_ff @(posedge clk) begin
    base_q     <= twiddle_base(exponent[5:0]);
    quadrant_q <= exponent[7:6];
  end

  always_ff @(posedge clk) begin
    if (en) begin
      twiddle_q  <= twiddle_sums(unit ? twiddle_at(8'd0) : twiddle_turn(base_q, quadrant_q));
      data_sum_q <= data_preadd(data_next);
      prod_q     <= cmul_products(data, data_sum_q, twiddle_q);
      product    <= cmul_round(prod_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned NORM_W = 2 * FFT_W + 1;
  localparam logic signed [NORM_W-1:0] NORM_ONE = NORM_W'(1) <<< (2 * TW_FRAC);
  localparam logic signed [NORM_W-1:0] NORM_TOL = NORM_W'(1) <<< (TW_FRAC + 2);

  logic signed [ FFT_W-1:0] twiddle_im;
  logic signed [NORM_W-1:0] norm_re;
  logic signed [NORM_W-1:0] norm_im;
  logic signed [NORM_W-1:0] norm;

  assign twiddle_im = twiddle_q.sum - twiddle_q.re;
  assign norm_re    = NORM_W'(twiddle_q.re) * NORM_W'(twiddle_q.re);
  assign norm_im    = NORM_W'(twiddle_im) * NORM_W'(twiddle_im);
  assign norm       = norm_re + norm_im;

  // A loaded twiddle lies on the unit circle within its rounding, from the
  // second cycle on because the table read is not reset
  a_twiddle_norm :
  assert property (@(posedge clk) 1'b1 ##1 en |=> norm > NORM_ONE - NORM_TOL && norm < NORM_ONE + NORM_TOL);

  a_data_sum :
  assert property (@(posedge clk) en |=> data_sum_q == data_preadd(data));

  // Both twiddle pre-adds come from one twiddle
  a_twiddle_sums :
  assert property (@(posedge clk) 1'b1 ##1 en |=> twiddle_q.diff == twiddle_im - twiddle_q.re);

  a_unit_twiddle :
  assert property (@(posedge clk) en && unit |=> twiddle_q.re == (FFT_W'(1) <<< TW_FRAC) && twiddle_im == '0);

  a_controls_known :
  assert property (@(posedge clk) !$isunknown(en) && (en -> !$isunknown(unit)));
`endif

endmodule

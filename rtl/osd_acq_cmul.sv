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

    // Data of the advance, product three advances later
    input  cpx_t data,
    output cpx_t product
);

  cpx_t       base_q;
  logic [1:0] quadrant_q;
  cpx_t       twiddle_q;
  cprod_t     prod_q;

  // Quarter-circle entry, read a cycle ahead so that only the quadrant turn
  // sits in front of twiddle_q. It loads in every cycle because the next
  // advance can come in the next cycle.
  always_ff @(posedge clk) begin
    base_q     <= twiddle_base(exponent[5:0]);
    quadrant_q <= exponent[7:6];
  end

  always_ff @(posedge clk) begin
    if (en) begin
      twiddle_q <= unit ? twiddle_at(8'd0) : twiddle_turn(base_q, quadrant_q);
      prod_q    <= cmul_products(data, twiddle_q);
      product   <= cmul_round(prod_q);
    end
  end

endmodule

// =============================================================================
// osd_cpr_pkg.sv : quarter-turn helpers of the slip rule
// =============================================================================

package osd_cpr_pkg;
  import osd_pkg::*;

  // Quarter-turn index of a quadrant code {re < 0, im < 0}, and back
  localparam logic [1:0] CODE_TO_TURN[4] = '{2'd0, 2'd3, 2'd1, 2'd2};
  localparam logic [1:0] TURN_TO_CODE[4] = '{2'd0, 2'd2, 2'd3, 2'd1};

  function automatic logic signed [SYM_W-1:0] neg_sym(input logic signed [SYM_W-1:0] v);
    if (v == {1'b1, {(SYM_W - 1) {1'b0}}}) return {1'b0, {(SYM_W - 1) {1'b1}}};
    return -v;
  endfunction

  function automatic osd_sym_t quad_rot(input osd_sym_t z, input logic [1:0] q);
    osd_sym_t r;
    unique case (q)
      2'd0: r = z;
      2'd1: r = '{re: z.im, im: neg_sym(z.re)};
      2'd2: r = '{re: neg_sym(z.re), im: neg_sym(z.im)};
      default: r = '{re: neg_sym(z.im), im: z.re};
    endcase
    return r;
  endfunction

  function automatic logic [1:0] code_rot(input logic [1:0] code, input logic [1:0] q);
    return TURN_TO_CODE[CODE_TO_TURN[code]-q];
  endfunction

endpackage

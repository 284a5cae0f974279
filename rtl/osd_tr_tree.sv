// =============================================================================
// osd_tr_tree.sv : signed three-stage adder tree of the detector
// =============================================================================

module osd_tr_tree #(
    parameter int unsigned             TERMS  = 16,
    parameter int unsigned             TERM_W = 20,
    parameter int unsigned             SUM_W  = 27,
    // Bit i set subtracts term i
    parameter logic        [TERMS-1:0] NEG    = '0
) (
    input logic clk,

    input  logic signed [TERMS-1:0][TERM_W-1:0] terms,
    output logic signed [SUM_W-1:0]             sum
);

  localparam int unsigned N1 = (TERMS + 3) / 4;
  localparam int unsigned N2 = (N1 + 3) / 4;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t term(input int unsigned index);
    sum_t value;
    value = (index < TERMS) ? sum_t'($signed(terms[index])) : '0;
    if (index < TERMS && NEG[index]) begin
      value = -value;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Three stages of four inputs
  // ---------------------------------------------------------------------------
  sum_t stage1_q [N1];
  sum_t stage2_q [N2];
  sum_t stage3_q;

  always_ff @(posedge clk) begin
    begin
      for (int unsigned g = 0; g < N1; g++) begin
        stage1_q[g] <= term(4 * g) + term(4 * g + 1) + term(4 * g + 2) + term(4 * g + 3);
      end
      for (int unsigned g = 0; g < N2; g++) begin
        sum_t partial;
        partial = '0;
        for (int unsigned k = 4 * g; k < 4 * g + 4; k++) begin
          if (k < N1) begin
            partial = partial + stage1_q[k];
          end
        end
        stage2_q[g] <= partial;
      end
      begin
        sum_t total;
        total = '0;
        for (int unsigned g = 0; g < N2; g++) begin
          total = total + stage2_q[g];
        end
        stage3_q <= total;
      end
    end
  end

  assign sum = stage3_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (N2 <= 4)
    else $fatal(1, "osd_tr_tree: more than 64 terms");
  end
`endif

endmodule

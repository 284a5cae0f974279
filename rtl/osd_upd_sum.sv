// =============================================================================
// osd_upd_sum.sv : pipelined adder tree, four terms per stage
// =============================================================================

module osd_upd_sum
  import osd_upd_pkg::*;
#(
    parameter int unsigned TERMS = 4,
    parameter int unsigned TERM_W  = 16,
    parameter int unsigned SUM_W = 20
) (
    input  logic                                clk,
    // Assertions on, every stage filled since time zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                settled,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [TERMS-1:0][TERM_W-1:0] terms,
    output logic signed [SUM_W-1:0]             sum
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  function automatic int unsigned level_terms(input int unsigned terms_in,
                                              input int unsigned level);
    int unsigned n;
    n = terms_in;
    for (int unsigned l = 0; l < level; l++) begin
      n = (n + 3) / 4;
    end
    return n;
  endfunction

  localparam int unsigned LEVELS = tree_levels(TERMS);
  localparam int unsigned WIDE_N = TERMS + 3;

  typedef logic signed [WIDE_N-1:0][SUM_W-1:0] level_t;

  // ---------------------------------------------------------------------------
  // Levels, unused slots stay zero
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    // Padding slots of a level are zero and the last level uses slot 0 only
    /* verilator lint_off UNUSEDSIGNAL */
    level_t value;
    /* verilator lint_on UNUSEDSIGNAL */

    if (l == 0) begin : g_in
      always_comb begin
        value = '0;
        for (int unsigned i = 0; i < TERMS; i++) begin
          value[i] = SUM_W'($signed(terms[i]));
        end
      end
    end else begin : g_add
      localparam int unsigned N_OUT = level_terms(TERMS, l);

      always_ff @(posedge clk) begin
        value <= '0;
        for (int unsigned i = 0; i < N_OUT; i++) begin
          value[i] <= g_level[l-1].value[4*i] + g_level[l-1].value[4*i+1]
                    + g_level[l-1].value[4*i+2] + g_level[l-1].value[4*i+3];
        end
      end
    end
  end

  assign sum = g_level[LEVELS].value[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Cycles since reset, saturating, so that $past reaches filled stages only
  logic signed [SUM_W-1:0] total;

  always_comb begin
    total = '0;
    for (int unsigned i = 0; i < TERMS; i++) begin
      total = total + SUM_W'($signed(terms[i]));
    end
  end

  // The tree gives the plain sum of its terms LEVELS cycles later
  a_sum_total :
  assert property (@(posedge clk) disable iff (!settled)
    (sum == $past(total, LEVELS)));
`endif

endmodule

// =============================================================================
// osd_cpr_repair.sv : look-ahead delay line with quarter-turn slip repair
// =============================================================================

module osd_cpr_repair
  import osd_pkg::*;
  import osd_cpr_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      cpr_beat_t = logic
) (
    input logic clk,
    input logic rst_n,
    // Only clear of the control word is read
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Output beat of the reference rule
    input cpr_beat_t                 in_beat,
    input logic                      in_swap,
    input logic      [1:0][1:0]      in_turn,
    input logic                      in_fresh,
    input logic      [1:0][1:0]      in_step,
    input logic      [1:0][1:0]      in_rep_q,
    input logic      [1:0][1:0]      in_rng_on,
    input logic      [1:0][1:0][4:0] in_rng_dist,

    // Repaired beat
    output cpr_beat_t cpr_beat
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned K = 1;
  localparam int unsigned DEPTH = 32 / P + K;

  typedef struct packed {
    logic      swap;
    cpr_beat_t beat;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Quarter turns of lane j in the beat of the given age, 0 for the entering
  // beat, from the repair ranges of MIMO polarization m.
  function automatic logic [1:0] repair_q(input int age, input int j, input int m);
    logic [1:0] q;
    q = '0;
    for (int k = 0; k < 2; k++) begin
      if (in_rng_on[m][k] && (age * int'(P) - j <= int'(in_rng_dist[m][k]))) q = q + in_rep_q[m];
    end
    return q;
  endfunction

  function automatic entry_t repair(input entry_t e, input int age);
    entry_t r;
    r = e;
    if (e.beat.tag.framed) begin
      for (int j = 0; j < P; j++) begin
        for (int m = 0; m < 2; m++) begin
          logic [1:0] q;
          q = repair_q(age, j, m);
          if ((m == 0) != e.swap) r.beat.x[j] = quad_rot(e.beat.x[j], q);
          else r.beat.y[j] = quad_rot(e.beat.y[j], q);
          if (m == 0) r.beat.quad_x[j] = code_rot(e.beat.quad_x[j], q);
          else r.beat.quad_y[j] = code_rot(e.beat.quad_y[j], q);
        end
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  logic      [DEPTH-1:0] line_valid;
  entry_t    [DEPTH-1:0] line;
  entry_t                in_entry;
  logic                  shift;
  logic                  out_valid;
  cpr_beat_t             out_beat;

  assign in_entry = '{swap: in_swap, beat: in_beat};
  assign shift    = in_beat.valid && !ctl.clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
      out_valid  <= 1'b0;
    end else if (ctl.clear) begin
      line_valid <= '0;
      out_valid  <= 1'b0;
    end else begin
      out_valid <= shift && line_valid[DEPTH-1];
      if (shift) line_valid <= {line_valid[DEPTH-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      out_beat <= line[DEPTH-1].beat;
      line[0]  <= repair(in_entry, 0);
      for (int i = 1; i < DEPTH; i++) line[i] <= repair(line[i-1], i);
    end
  end

  always_comb begin
    cpr_beat       = out_beat;
    cpr_beat.valid = out_valid;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Shadow quarter-turn count and expected step of every held symbol, so the
  // unit can check the repaired stream for continuity.
  logic [DEPTH-1:0][P-1:0][1:0][1:0] chk_turn;
  logic [DEPTH-1:0][P-1:0][1:0][1:0] chk_mark;
  logic [DEPTH-1:0]                  chk_fresh;
  logic [      1:0][  1:0]           chk_pend;
  logic [    P-1:0][  1:0][1:0]      chk_out_turn;
  logic [    P-1:0][  1:0][1:0]      chk_out_mark;
  logic                              chk_out_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pend <= '0;
    end else if (ctl.clear) begin
      chk_pend <= '0;
    end else if (shift) begin
      for (int m = 0; m < 2; m++) chk_pend[m] <= (in_rng_on[m] == '0) ? in_step[m] : 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      chk_out_turn  <= chk_turn[DEPTH-1];
      chk_out_mark  <= chk_mark[DEPTH-1];
      chk_out_fresh <= chk_fresh[DEPTH-1];
      chk_fresh     <= {chk_fresh[DEPTH-2:0], in_fresh};
      for (int i = 0; i < DEPTH; i++) begin
        for (int j = 0; j < P; j++) begin
          for (int m = 0; m < 2; m++) begin
            logic [1:0] turn;
            logic [1:0] mark;
            logic       framed;
            if (i == 0) begin
              turn   = in_turn[m];
              mark   = (j == 0) ? chk_pend[m] : 2'd0;
              framed = in_beat.tag.framed;
            end else begin
              turn   = chk_turn[i-1][j][m];
              mark   = chk_mark[i-1][j][m];
              framed = line[i-1].beat.tag.framed;
            end
            if (framed) begin
              turn = turn + repair_q(i, j, m);
              for (int k = 0; k < 2; k++) begin
                if (in_rng_on[m][k] && (i * int'(P) - j == int'(in_rng_dist[m][k])))
                  mark = mark + in_rep_q[m];
              end
            end
            chk_turn[i][j][m] <= turn;
            chk_mark[i][j][m] <= mark;
          end
        end
      end
    end
  end

  initial begin
    assert (DEPTH * P == 32 + K * P)
    else $fatal(1, "osd_cpr_repair needs P to divide the reference period");
  end

  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_beat.valid |-> line_valid[DEPTH-1]);

  a_line_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.clear |=> !cpr_beat.valid);

  a_repair_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (shift && in_rng_on != '0) |-> (in_beat.tag.framed && in_beat.slip_repaired));
`endif

endmodule

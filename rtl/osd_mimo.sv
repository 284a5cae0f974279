// =============================================================================
// osd_mimo.sv : T/2-spaced 2x2 butterfly with two tap banks
// =============================================================================

module osd_mimo
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      tr_beat_t  = logic,
    parameter type      eq_beat_t  = logic,
    parameter type      win_t      = logic,
    parameter type      bank_req_t = logic,
    parameter type      bank_rsp_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Only the clear bit is used, the rest of the control word is for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beats
    input  tr_beat_t tr_beat,
    output eq_beat_t eq_beat,

    // Engine
    output win_t      win,
    input  bank_req_t bank_req,
    output bank_rsp_t bank_rsp
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned P = CFG.p;
  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned HIST = NTAPS - 1;
  localparam int unsigned EXT = HIST + 2 * P;
  localparam int unsigned HALF_P = P / 2;
  localparam int unsigned PROD_W = SMP_W + TAP_W;
  localparam int unsigned SUM1_N = NTAPS;
  localparam int unsigned SUM2_N = (SUM1_N + 3) / 4;
  localparam int unsigned SUM3_N = (SUM2_N + 3) / 4;
  localparam int unsigned SUM4_N = (SUM3_N + 3) / 4;
  localparam int unsigned SUM1_W = PROD_W + 2;
  localparam int unsigned SUM2_W = SUM1_W + 2;
  localparam int unsigned SUM3_W = SUM2_W + 2;
  localparam int unsigned ACC_W = SUM3_W + 2;
  localparam int unsigned RND_W = ACC_W - TAP_FRAC;
  localparam int unsigned STAGES = MIMO_LAT;

  localparam logic [BEAT_IDX_W-1:0] PICK_MASK = BEAT_IDX_W'(HALF_P - 1);

  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (TAP_FRAC - 1);
  localparam logic signed [RND_W-1:0] SYM_MAX = RND_W'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [RND_W-1:0] SYM_MIN = -RND_W'(1 << (SYM_W - 1));

  typedef osd_tap_t [3:0][NTAPS-1:0] bank_t;

  // ---------------------------------------------------------------------------
  // Bank control
  // ---------------------------------------------------------------------------
  bank_t    [       1:0] bank;
  logic                  active_q;
  logic                  swap_pending_q;
  logic                  loaded_q;
  logic                  inactive;
  logic                  beat_in;
  logic                  inactive_in_use;
  logic                  load_ok;
  logic                  load_accept;
  logic                  swap_accept;

  logic     [  STAGES:1] stage_valid;
  osd_tag_t [STAGES-1:1] stage_tag;

  assign inactive        = ~active_q;
  assign beat_in         = tr_beat.valid & ~ctl.clear;
  assign inactive_in_use = stage_valid[1] & (stage_tag[1].bank == inactive);
  assign load_ok         = ~swap_pending_q & ~inactive_in_use;
  assign load_accept     = bank_req.load & load_ok & ~ctl.clear;
  assign swap_accept     = bank_req.swap & (loaded_q | load_accept) & ~swap_pending_q & ~ctl.clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      swap_pending_q <= 1'b0;
      loaded_q       <= 1'b0;
    end else if (ctl.clear) begin
      active_q       <= 1'b0;
      swap_pending_q <= 1'b0;
      loaded_q       <= 1'b0;
    end else begin
      if (swap_accept) begin
        active_q       <= inactive;
        swap_pending_q <= 1'b1;
        loaded_q       <= 1'b0;
      end else begin
        if (beat_in) begin
          swap_pending_q <= 1'b0;
        end
        if (load_accept) begin
          loaded_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank <= '0;
    end else if (ctl.clear) begin
      bank <= '0;
    end else if (load_accept) begin
      bank[inactive] <= bank_req.taps;
    end
  end

  always_comb begin
    bank_rsp              = '0;
    bank_rsp.active       = active_q;
    bank_rsp.swap_pending = swap_pending_q;
    bank_rsp.load_ok      = load_ok;
  end

  // ---------------------------------------------------------------------------
  // Sample history and extended window
  // ---------------------------------------------------------------------------
  osd_smp_t [1:0][HIST-1:0] hist;
  osd_smp_t [1:0][ EXT-1:0] ext;

  always_comb begin
    for (int n = 0; n < HIST; n++) begin
      ext[0][n] = hist[0][n];
      ext[1][n] = hist[1][n];
    end
    for (int i = 0; i < 2 * P; i++) begin
      ext[0][HIST+i] = tr_beat.x[i];
      ext[1][HIST+i] = tr_beat.y[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist <= '0;
    end else if (ctl.clear) begin
      hist <= '0;
    end else if (beat_in) begin
      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < HIST; n++) begin
          hist[q][n] <= ext[q][2*P+n];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid and tag pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (ctl.clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], beat_in};
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[1]      <= tr_beat.tag;
    stage_tag[1].bank <= active_q;
    for (int s = 2; s < STAGES; s++) begin
      stage_tag[s] <= stage_tag[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: extended samples and engine windows
  // ---------------------------------------------------------------------------
  osd_smp_t [1:0][EXT-1:0]            s1_ext;
  logic                               win_valid_q;
  osd_tag_t                           win_tag_q;
  osd_smp_t [1:0][    1:0][NTAPS-1:0] win_smp_q;

  always_ff @(posedge clk) begin
    s1_ext <= ext;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= beat_in;
    end
  end

  always_ff @(posedge clk) begin
    win_tag_q      <= tr_beat.tag;
    win_tag_q.bank <= active_q;
    for (int jj = 0; jj < HALF_P; jj++) begin
      if ((tr_beat.tag.beat_idx & PICK_MASK) == BEAT_IDX_W'(jj)) begin
        for (int q = 0; q < 2; q++) begin
          for (int k = 0; k < NTAPS; k++) begin
            win_smp_q[0][q][k] <= ext[q][HIST+2*jj-k];
            win_smp_q[1][q][k] <= ext[q][HIST+2*(jj+HALF_P)-k];
          end
        end
      end
    end
  end

  always_comb begin
    win       = '0;
    win.valid = win_valid_q;
    win.tag   = win_tag_q;
    win.win   = win_smp_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: real products
  // ---------------------------------------------------------------------------
  // Indexed [out pol][symbol][in pol][tap], filter 2*out + in
  bank_t                                                s1_taps;
  logic signed [1:0][P-1:0][1:0][NTAPS-1:0][PROD_W-1:0] prod_rr;
  logic signed [1:0][P-1:0][1:0][NTAPS-1:0][PROD_W-1:0] prod_ii;
  logic signed [1:0][P-1:0][1:0][NTAPS-1:0][PROD_W-1:0] prod_ri;
  logic signed [1:0][P-1:0][1:0][NTAPS-1:0][PROD_W-1:0] prod_ir;

  assign s1_taps = bank[stage_tag[1].bank];

  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int j = 0; j < P; j++) begin
        for (int q = 0; q < 2; q++) begin
          for (int k = 0; k < NTAPS; k++) begin
            prod_rr[o][j][q][k] <= $signed(
                s1_ext[q][HIST+2*j-k].re
            ) * $signed(
                s1_taps[2*o+q][k].re
            );
            prod_ii[o][j][q][k] <= $signed(
                s1_ext[q][HIST+2*j-k].im
            ) * $signed(
                s1_taps[2*o+q][k].im
            );
            prod_ri[o][j][q][k] <= $signed(
                s1_ext[q][HIST+2*j-k].re
            ) * $signed(
                s1_taps[2*o+q][k].im
            );
            prod_ir[o][j][q][k] <= $signed(
                s1_ext[q][HIST+2*j-k].im
            ) * $signed(
                s1_taps[2*o+q][k].re
            );
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: complex products and pair sums
  // ---------------------------------------------------------------------------
  // Indexed [out pol][symbol][re, im][term]
  logic signed [1:0][P-1:0][1:0][SUM1_N-1:0][SUM1_W-1:0] sum1;

  function automatic logic signed [SUM1_W-1:0] wide1(input logic [PROD_W-1:0] value);
    return SUM1_W'($signed(value));
  endfunction

  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int j = 0; j < P; j++) begin
        for (int m = 0; m < SUM1_N; m++) begin
          sum1[o][j][0][m] <= (wide1(
              prod_rr[o][j][0][m]
          ) - wide1(
              prod_ii[o][j][0][m]
          )) + (wide1(
              prod_rr[o][j][1][m]
          ) - wide1(
              prod_ii[o][j][1][m]
          ));
          sum1[o][j][1][m] <= (wide1(
              prod_ri[o][j][0][m]
          ) + wide1(
              prod_ir[o][j][0][m]
          )) + (wide1(
              prod_ri[o][j][1][m]
          ) + wide1(
              prod_ir[o][j][1][m]
          ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 to 6: adder tree, four terms per stage
  // ---------------------------------------------------------------------------
  logic signed [1:0][P-1:0][1:0][SUM2_N-1:0][SUM2_W-1:0] sum2;
  logic signed [1:0][P-1:0][1:0][SUM3_N-1:0][SUM3_W-1:0] sum3;
  logic signed [1:0][P-1:0][1:0][ ACC_W-1:0]             acc;

  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int j = 0; j < P; j++) begin
        for (int c = 0; c < 2; c++) begin
          for (int m = 0; m < SUM2_N; m++) begin
            sum2[o][j][c][m] <= tree4_sum2(sum1[o][j][c], m);
          end
          for (int m = 0; m < SUM3_N; m++) begin
            sum3[o][j][c][m] <= tree4_sum3(sum2[o][j][c], m);
          end
          acc[o][j][c] <= tree4_acc(sum3[o][j][c]);
        end
      end
    end
  end

  function automatic logic signed [SUM2_W-1:0] tree4_sum2(
      input logic signed [SUM1_N-1:0][SUM1_W-1:0] terms, input int group);
    logic signed [SUM2_W-1:0] total;
    total = '0;
    for (int n = 4 * group; n < 4 * group + 4; n++) begin
      if (n < SUM1_N) begin
        total = total + SUM2_W'($signed(terms[n]));
      end
    end
    return total;
  endfunction

  function automatic logic signed [SUM3_W-1:0] tree4_sum3(
      input logic signed [SUM2_N-1:0][SUM2_W-1:0] terms, input int group);
    logic signed [SUM3_W-1:0] total;
    total = '0;
    for (int n = 4 * group; n < 4 * group + 4; n++) begin
      if (n < SUM2_N) begin
        total = total + SUM3_W'($signed(terms[n]));
      end
    end
    return total;
  endfunction

  function automatic logic signed [ACC_W-1:0] tree4_acc(
      input logic signed [SUM3_N-1:0][SUM3_W-1:0] terms);
    logic signed [ACC_W-1:0] total;
    total = '0;
    for (int n = 0; n < SUM3_N; n++) begin
      total = total + ACC_W'($signed(terms[n]));
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 7: rounding
  // ---------------------------------------------------------------------------
  logic signed [1:0][P-1:0][1:0][RND_W-1:0] rnd;

  always_ff @(posedge clk) begin
    for (int o = 0; o < 2; o++) begin
      for (int j = 0; j < P; j++) begin
        for (int c = 0; c < 2; c++) begin
          rnd[o][j][c] <= RND_W'(($signed(acc[o][j][c]) + ROUND_HALF) >>> TAP_FRAC);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: saturation and output
  // ---------------------------------------------------------------------------
  osd_tag_t         eq_tag_q;
  osd_sym_t [P-1:0] eq_x_q;
  osd_sym_t [P-1:0] eq_y_q;

  function automatic logic signed [SYM_W-1:0] saturate(input logic signed [RND_W-1:0] value);
    if (value > SYM_MAX) begin
      return SYM_MAX[SYM_W-1:0];
    end else if (value < SYM_MIN) begin
      return SYM_MIN[SYM_W-1:0];
    end
    return value[SYM_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    eq_tag_q <= stage_tag[STAGES-1];
    for (int j = 0; j < P; j++) begin
      eq_x_q[j].re <= saturate(rnd[0][j][0]);
      eq_x_q[j].im <= saturate(rnd[0][j][1]);
      eq_y_q[j].re <= saturate(rnd[1][j][0]);
      eq_y_q[j].im <= saturate(rnd[1][j][1]);
    end
  end

  always_comb begin
    eq_beat       = '0;
    eq_beat.valid = stage_valid[STAGES];
    eq_beat.tag   = eq_tag_q;
    eq_beat.x     = eq_x_q;
    eq_beat.y     = eq_y_q;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    assert (NTAPS >= 7 && NTAPS <= 21 && NTAPS % 2 == 1)
    else $fatal(1, "osd_mimo: ntaps %0d out of range", NTAPS);
    assert (P == 2 || P == 4 || P == 8)
    else $fatal(1, "osd_mimo: p %0d out of range", P);
    assert (SUM4_N == 1)
    else $fatal(1, "osd_mimo: adder tree too shallow");
  end

  // No filter block mixes tap banks
  a_bank_unmixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_accept |-> !(stage_valid[1] && stage_tag[1].bank == inactive));

  a_load_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_accept |-> !swap_pending_q && !inactive_in_use);

  a_swap_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) swap_accept |-> loaded_q || load_accept);

  a_one_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n) swap_accept |-> !swap_pending_q);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_in ##1 (!ctl.clear) [* STAGES - 1] |=> eq_beat.valid);

  a_no_spurious_output :
  assert property (@(posedge clk) disable iff (!rst_n) eq_beat.valid |-> $past(beat_in, STAGES));
`endif

endmodule

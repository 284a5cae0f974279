// =============================================================================
// osd_demap_gain.sv : decision-directed output gain of one lane
// =============================================================================

module osd_demap_gain
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // clear, OFF or CMA
    input logic hold,

    // Stage 5 beat
    input logic                                 valid,
    input logic                                 sof,
    input logic signed [  GAIN_BEAT_TERM_W-1:0] beat_term,
    input logic        [GAIN_BEAT_WEIGHT_W-1:0] beat_weight,

    // Stage 6 beat
    input logic last,
    input logic mod16,

    // Gain register and its next value
    output logic [GAIN_W-1:0] gain,
    output logic [GAIN_W-1:0] gain_next
);

  localparam int unsigned ACC_A_W = 32;
  localparam int unsigned ACC_B_W = 21;
  localparam int unsigned PRODUCT_W = GAIN_W + ACC_B_W;
  localparam int unsigned S_W = 40;
  localparam int unsigned SHIFT_QPSK = 18;
  localparam int unsigned SHIFT_16QAM = 17;
  localparam int unsigned STEP_W = S_W - SHIFT_16QAM + 1;
  localparam logic [GAIN_W-1:0] GAIN_START = GAIN_W'(1 << 14);
  localparam int signed GAIN_MAX = (1 << GAIN_W) - 1;

  // ---------------------------------------------------------------------------
  // Stage 6: accumulators
  // ---------------------------------------------------------------------------
  logic signed [ACC_A_W-1:0] acc_a_q;
  logic        [ACC_B_W-1:0] acc_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_a_q <= '0;
      acc_b_q <= '0;
    end else if (hold) begin
      acc_a_q <= '0;
      acc_b_q <= '0;
    end else if (valid && sof) begin
      acc_a_q <= ACC_A_W'(beat_term);
      acc_b_q <= ACC_B_W'(beat_weight);
    end else if (valid) begin
      acc_a_q <= acc_a_q + ACC_A_W'(beat_term);
      acc_b_q <= acc_b_q + ACC_B_W'(beat_weight);
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 7 and 8: error product, then the update
  // ---------------------------------------------------------------------------
  logic                        upd1_q;
  logic                        upd2_q;
  logic                        mod16_1_q;
  logic                        mod16_2_q;
  logic signed [  ACC_A_W-1:0] a_q;
  logic        [PRODUCT_W-1:0] product_q;
  logic signed [      S_W-1:0] s_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd1_q    <= 1'b0;
      upd2_q    <= 1'b0;
      mod16_1_q <= 1'b0;
      mod16_2_q <= 1'b0;
      a_q       <= '0;
      product_q <= '0;
      s_q       <= '0;
    end else begin
      upd1_q    <= last && !hold;
      upd2_q    <= upd1_q && !hold;
      mod16_1_q <= mod16;
      mod16_2_q <= mod16_1_q;
      if (last) begin
        a_q       <= acc_a_q;
        product_q <= PRODUCT_W'(gain) * PRODUCT_W'(acc_b_q);
      end
      if (upd1_q) begin
        s_q <= (S_W'(a_q) <<< 7) - S_W'({1'b0, product_q});
      end
    end
  end

  // Only the bits of a step that fits the gain range are kept
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic signed [S_W-1:0]    rounded;
    logic signed [STEP_W-1:0] step;
    logic signed [STEP_W:0]   sum;
    if (mod16_2_q) begin
      rounded = (s_q + S_W'(1 << (SHIFT_16QAM - 1))) >>> SHIFT_16QAM;
    end else begin
      rounded = (s_q + S_W'(1 << (SHIFT_QPSK - 1))) >>> SHIFT_QPSK;
    end
    step = STEP_W'(rounded);
    sum = (STEP_W + 1)'(step) + (STEP_W + 1)'({1'b0, gain});

    gain_next = gain;
    if (hold) begin
      gain_next = GAIN_START;
    end else if (upd2_q) begin
      if (sum < 0) begin
        gain_next = '0;
      end else if (sum > (STEP_W + 1)'(GAIN_MAX)) begin
        gain_next = '1;
      end else begin
        gain_next = GAIN_W'(sum);
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain <= GAIN_START;
    end else begin
      gain <= gain_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (CFG.p >= 1 && ACC_B_W + GAIN_W < S_W)
    else $fatal(1, "gain product exceeds the error width");
  end

  // the gain moves only at a hold or an update
  a_gain_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      hold
  ) && !$past(
      upd2_q
  ) |-> $stable(
      gain
  ));
`endif

endmodule

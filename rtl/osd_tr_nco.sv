// =============================================================================
// osd_tr_nco.sv : carrier NCO and input derotator
// =============================================================================

module osd_tr_nco
  import osd_pkg::*;
  import osd_sincos_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      in_beat_t  = logic,
    parameter type      rot_beat_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic                    active,
    input logic                    clear,
    input logic                    cma_entry,
    input logic                    nco_wr,
    input logic        [NCO_W-1:0] acq_word,
    input logic signed [NCO_W-1:0] ft_word,

    // Beats
    input  in_beat_t  in_beat,
    output rot_beat_t rot_beat,

    // Status
    output logic [      NCO_W-1:0] nco_word,
    output logic [NCO_EPOCH_W-1:0] nco_epoch
);

  localparam int unsigned NS = 2 * CFG.p;
  localparam int unsigned LOG_NS = $clog2(NS);
  localparam int unsigned TURN_W = 10;
  localparam int unsigned ADDR_W = 8;
  localparam int unsigned TRIG_W = SINTAB_W;
  localparam int unsigned PAIR_W = IN_W + 1;
  localparam int unsigned TPAIR_W = TRIG_W + 1;
  localparam int unsigned PROD_W = IN_W + TRIG_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned ROT_SHIFT = 11;

  typedef logic [NCO_W-1:0] word_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [TPAIR_W-1:0] tpair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Acquisition word, epoch and total word
  // ---------------------------------------------------------------------------
  word_t                   acq_q;
  word_t                   word_q;
  logic  [NCO_EPOCH_W-1:0] epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_q   <= '0;
      word_q  <= '0;
      epoch_q <= '0;
    end else if (clear) begin
      acq_q   <= '0;
      word_q  <= '0;
      epoch_q <= '0;
    end else begin
      if (nco_wr) begin
        acq_q   <= acq_word;
        epoch_q <= epoch_q + 1'b1;
      end else if (cma_entry) begin
        acq_q <= '0;
      end
      word_q <= acq_q + word_t'(ft_word);
    end
  end

  assign nco_word  = word_q;
  assign nco_epoch = epoch_q;

  // ---------------------------------------------------------------------------
  // Sample offsets k * F in two adder stages
  // ---------------------------------------------------------------------------
  // Each stage holds one 32-bit adder: (k mod 4) * F and (k - k mod 4) * F
  // first, their sum second. The word and the epoch are delayed to match.
  word_t                   low_q    [NS];
  word_t                   high_q   [NS];
  word_t                   offs_q   [NS];
  word_t                   freq1_q;
  word_t                   freq_q;
  logic  [NCO_EPOCH_W-1:0] epoch1_q;
  logic  [NCO_EPOCH_W-1:0] epoch2_q;
  logic  [NCO_EPOCH_W-1:0] epoch3_q;

  function automatic word_t times_small(input word_t value, input int unsigned factor);
    word_t result;
    case (factor)
      0:       result = '0;
      1:       result = value;
      2:       result = value << 1;
      default: result = value + (value << 1);
    endcase
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < NS; k++) begin
        low_q[k]  <= '0;
        high_q[k] <= '0;
        offs_q[k] <= '0;
      end
      freq1_q  <= '0;
      freq_q   <= '0;
      epoch1_q <= '0;
      epoch2_q <= '0;
      epoch3_q <= '0;
    end else if (clear) begin
      for (int k = 0; k < NS; k++) begin
        low_q[k]  <= '0;
        high_q[k] <= '0;
        offs_q[k] <= '0;
      end
      freq1_q  <= '0;
      freq_q   <= '0;
      epoch1_q <= '0;
      epoch2_q <= '0;
      epoch3_q <= '0;
    end else begin
      for (int k = 0; k < NS; k++) begin
        low_q[k]  <= times_small(word_q, k % 4);
        high_q[k] <= times_small(word_q, k / 4) << 2;
        offs_q[k] <= low_q[k] + high_q[k];
      end
      freq1_q  <= word_q;
      freq_q   <= freq1_q;
      epoch1_q <= epoch_q;
      epoch2_q <= epoch1_q;
      epoch3_q <= epoch2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase accumulator and per-sample phase
  // ---------------------------------------------------------------------------
  logic                          accept;
  word_t                         phase_q;
  logic                          valid1_q;
  logic        [NCO_EPOCH_W-1:0] epoch_s1_q;
  osd_in_smp_t                   x1_q       [NS];
  osd_in_smp_t                   y1_q       [NS];
  logic        [     TURN_W-1:0] turn1_q    [NS];

  assign accept = in_beat.valid && active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q  <= '0;
      valid1_q <= 1'b0;
    end else if (clear) begin
      phase_q  <= '0;
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= accept;
      if (accept) begin
        phase_q <= phase_q + (freq_q << LOG_NS);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      epoch_s1_q <= epoch3_q;
      for (int k = 0; k < NS; k++) begin
        // Only the top bits of the phase address the table
        /* verilator lint_off UNUSEDSIGNAL */
        word_t theta;
        /* verilator lint_on UNUSEDSIGNAL */
        theta = phase_q + offs_q[k];
        turn1_q[k] <= theta[NCO_W-1-:TURN_W];
        x1_q[k]    <= in_beat.x[k];
        y1_q[k]    <= in_beat.y[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sine and cosine from the quarter-wave table, with the sums of the
  // three-product form
  // ---------------------------------------------------------------------------
  // With the sample a + jb and the phase c + js, the derotated sample is
  // c (a + b) - b (c - s) + j (c (a + b) - a (c + s)), exact like the four
  // real products it replaces. The sums of the phase are shared by X and Y.
  logic                          valid2_q;
  logic        [NCO_EPOCH_W-1:0] epoch_s2_q;
  osd_in_smp_t                   x2_q       [NS];
  osd_in_smp_t                   y2_q       [NS];
  pair_t                         x2_sum_q   [NS];
  pair_t                         y2_sum_q   [NS];
  trig_t                         cos2_q     [NS];
  tpair_t                        cms2_q     [NS];
  tpair_t                        cps2_q     [NS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1_q) begin
      epoch_s2_q <= epoch_s1_q;
      for (int k = 0; k < NS; k++) begin
        logic   [       1:0] quadrant;
        logic   [ADDR_W-1:0] addr;
        trig_t               direct;
        trig_t               mirror;
        tpair_t              both;
        tpair_t              diff;
        quadrant = turn1_q[k][TURN_W-1-:2];
        addr     = turn1_q[k][ADDR_W-1:0];
        direct   = trig_t'(SINTAB[addr]);
        mirror   = trig_t'(SINTAB[~addr]);
        both     = tpair_t'(mirror) + tpair_t'(direct);
        diff     = tpair_t'(mirror) - tpair_t'(direct);
        // cos - sin and cos + sin per quadrant
        case (quadrant)
          2'd0: begin
            cos2_q[k] <= mirror;
            cms2_q[k] <= diff;
            cps2_q[k] <= both;
          end
          2'd1: begin
            cos2_q[k] <= -direct;
            cms2_q[k] <= -both;
            cps2_q[k] <= diff;
          end
          2'd2: begin
            cos2_q[k] <= -mirror;
            cms2_q[k] <= -diff;
            cps2_q[k] <= -both;
          end
          default: begin
            cos2_q[k] <= direct;
            cms2_q[k] <= both;
            cps2_q[k] <= -diff;
          end
        endcase
        x2_q[k]     <= x1_q[k];
        y2_q[k]     <= y1_q[k];
        x2_sum_q[k] <= pair_t'(x1_q[k].re) + pair_t'(x1_q[k].im);
        y2_sum_q[k] <= pair_t'(y1_q[k].re) + pair_t'(y1_q[k].im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  // [sample] of c (a + b), b (c - s), a (c + s) for X then Y
  logic                    valid3_q;
  logic  [NCO_EPOCH_W-1:0] epoch_s3_q;
  prod_t                   prod3_q    [2][NS][3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2_q) begin
      epoch_s3_q <= epoch_s2_q;
      for (int k = 0; k < NS; k++) begin
        prod3_q[0][k][0] <= prod_t'(cos2_q[k]) * prod_t'(x2_sum_q[k]);
        prod3_q[0][k][1] <= prod_t'(x2_q[k].im) * prod_t'(cms2_q[k]);
        prod3_q[0][k][2] <= prod_t'(x2_q[k].re) * prod_t'(cps2_q[k]);
        prod3_q[1][k][0] <= prod_t'(cos2_q[k]) * prod_t'(y2_sum_q[k]);
        prod3_q[1][k][1] <= prod_t'(y2_q[k].im) * prod_t'(cms2_q[k]);
        prod3_q[1][k][2] <= prod_t'(y2_q[k].re) * prod_t'(cps2_q[k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  function automatic logic signed [SMP_W-1:0] round_sat(input sum_t value);
    sum_t rounded;
    rounded = (value + sum_t'(1 << (ROT_SHIFT - 1))) >>> ROT_SHIFT;
    if (rounded > sum_t'((1 << (SMP_W - 1)) - 1)) begin
      return SMP_W'((1 << (SMP_W - 1)) - 1);
    end else if (rounded < -sum_t'(1 << (SMP_W - 1))) begin
      return SMP_W'(-(1 << (SMP_W - 1)));
    end
    return rounded[SMP_W-1:0];
  endfunction

  logic                       valid4_q;
  logic     [NCO_EPOCH_W-1:0] epoch_s4_q;
  osd_smp_t                   x4_q       [NS];
  osd_smp_t                   y4_q       [NS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid3_q) begin
      epoch_s4_q <= epoch_s3_q;
      for (int k = 0; k < NS; k++) begin
        x4_q[k].re <= round_sat(sum_t'(prod3_q[0][k][0]) - sum_t'(prod3_q[0][k][1]));
        x4_q[k].im <= round_sat(sum_t'(prod3_q[0][k][0]) - sum_t'(prod3_q[0][k][2]));
        y4_q[k].re <= round_sat(sum_t'(prod3_q[1][k][0]) - sum_t'(prod3_q[1][k][1]));
        y4_q[k].im <= round_sat(sum_t'(prod3_q[1][k][0]) - sum_t'(prod3_q[1][k][2]));
      end
    end
  end

  always_comb begin
    rot_beat       = '0;
    rot_beat.valid = valid4_q;
    rot_beat.epoch = epoch_s4_q;
    for (int k = 0; k < NS; k++) begin
      rot_beat.x[k] = x4_q[k];
      rot_beat.y[k] = y4_q[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_valid_follows_accept;
    @(posedge clk) disable iff (!rst_n) accept |=> valid1_q;
  endproperty
  a_valid_follows_accept :
  assert property (p_valid_follows_accept);

  property p_epoch_steps_on_write;
    @(posedge clk) disable iff (!rst_n) (nco_wr && !clear) |=> (epoch_q == $past(
        epoch_q
    ) + 1'b1);
  endproperty
  a_epoch_steps_on_write :
  assert property (p_epoch_steps_on_write);

  property p_cleared_pipeline;
    @(posedge clk) disable iff (!rst_n) clear |=> !valid1_q && !valid2_q && !valid3_q && !valid4_q;
  endproperty
  a_cleared_pipeline :
  assert property (p_cleared_pipeline);
`endif

endmodule

// =============================================================================
// osd_tr_interp.sv : cubic Farrow interpolator and output beat
// =============================================================================

module osd_tr_interp
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      win_beat_t = logic,
    parameter type      tr_beat_t  = logic
) (
    input logic clk,
    input logic rst_n,

    // Control and late tag fields
    input logic active,
    input logic cfg_epoch,
    input logic track,
    input logic framed,

    // Beats
    input  win_beat_t win_beat,
    output tr_beat_t  tr_beat,
    output logic      sf_boundary,
    output logic      restart
);

  localparam int unsigned NS = 2 * CFG.p;
  localparam int unsigned NW = NS + 4;
  localparam int unsigned COMP = 4;
  localparam int unsigned MU_W = 21;
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned POS_W = 24;
  localparam int unsigned C1_W = SMP_W + 1;
  localparam int unsigned C_W = SMP_W + 4;
  localparam int unsigned H_W = SMP_W + 5;
  localparam int unsigned ACC_W = 24;

  typedef logic signed [SMP_W-1:0] smp_t;
  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic signed [C1_W-1:0] c1_t;
  typedef logic signed [C_W-1:0] coef_t;
  typedef logic signed [H_W-1:0] horner_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic                   restart;
    logic [BEAT_IDX_W-1:0]  beat_idx;
    logic                   framed;
    logic [NCO_EPOCH_W-1:0] epoch;
  } meta_t;

  // ---------------------------------------------------------------------------
  // Sample positions
  // ---------------------------------------------------------------------------
  // i * DELTA as (i mod 4) * DELTA + 4 (i div 4) * DELTA, with 3 * DELTA
  // precomputed, so each position takes one three-input add
  function automatic pos_t multiple(input pos_t single, input pos_t triple, input int factor);
    case (factor)
      0:       return '0;
      1:       return single;
      2:       return single <<< 1;
      default: return triple;
    endcase
  endfunction

  logic                     valid_a_q;
  meta_t                    meta_a_q;
  logic signed [       1:0] step_a_q  [NS];
  logic        [FRAC_W-1:0] frac_a_q  [NS];
  smp_t                     window_a_q[NW] [COMP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= win_beat.valid && active;
    end
  end

  always_ff @(posedge clk) begin
    if (win_beat.valid) begin
      meta_a_q <= '{
          restart: win_beat.restart,
          beat_idx: win_beat.beat_idx,
          framed: win_beat.framed,
          epoch: win_beat.epoch
      };
      for (int i = 0; i < NS; i++) begin
        pos_t single;
        pos_t triple;
        pos_t position;
        single = pos_t'(win_beat.delta);
        triple = pos_t'(win_beat.delta3);
        position = pos_t'(win_beat.mu) + multiple(single, triple, i % 4) +
            (multiple(single, triple, i / 4) <<< 2);
        step_a_q[i] <= position[POS_W-1] ? -2'sd1 : (position[MU_W] ? 2'sd1 : 2'sd0);
        frac_a_q[i] <= position[MU_W-1-:FRAC_W];
      end
      for (int j = 0; j < NW; j++) begin
        window_a_q[j][0] <= win_beat.x[j].re;
        window_a_q[j][1] <= win_beat.x[j].im;
        window_a_q[j][2] <= win_beat.y[j].re;
        window_a_q[j][3] <= win_beat.y[j].im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap selection
  // ---------------------------------------------------------------------------
  logic               valid_b_q;
  meta_t              meta_b_q;
  logic  [FRAC_W-1:0] frac_b_q  [NS];
  smp_t               taps_b_q  [NS] [COMP][4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a_q) begin
      meta_b_q <= meta_a_q;
      for (int i = 0; i < NS; i++) begin
        frac_b_q[i] <= frac_a_q[i];
        for (int c = 0; c < COMP; c++) begin
          for (int t = 0; t < 4; t++) begin
            if (step_a_q[i] == -2'sd1) begin
              taps_b_q[i][c][t] <= window_a_q[(i>0)?(i-1+t) : t][c];
            end else if (step_a_q[i] == 2'sd1) begin
              taps_b_q[i][c][t] <= window_a_q[i+1+t][c];
            end else begin
              taps_b_q[i][c][t] <= window_a_q[i+t][c];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Farrow coefficients, doubled
  // ---------------------------------------------------------------------------
  logic               valid_c_q;
  meta_t              meta_c_q;
  logic  [FRAC_W-1:0] frac_c_q  [NS];
  smp_t               x0_c_q    [NS] [COMP];
  c1_t                c1_c_q    [NS] [COMP];
  coef_t              c2_c_q    [NS] [COMP];
  coef_t              c3_c_q    [NS] [COMP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c_q <= 1'b0;
    end else begin
      valid_c_q <= valid_b_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b_q) begin
      meta_c_q <= meta_b_q;
      for (int i = 0; i < NS; i++) begin
        frac_c_q[i] <= frac_b_q[i];
        for (int c = 0; c < COMP; c++) begin
          coef_t xm1;
          coef_t x0;
          coef_t x1;
          coef_t x2;
          xm1 = coef_t'(taps_b_q[i][c][0]);
          x0  = coef_t'(taps_b_q[i][c][1]);
          x1  = coef_t'(taps_b_q[i][c][2]);
          x2  = coef_t'(taps_b_q[i][c][3]);
          x0_c_q[i][c] <= taps_b_q[i][c][1];
          c1_c_q[i][c] <= c1_t'(x1 - xm1);
          c2_c_q[i][c] <= (xm1 <<< 1) - (x0 <<< 2) - x0 + (x1 <<< 2) - x2;
          c3_c_q[i][c] <= (x0 <<< 1) + x0 - xm1 - (x1 <<< 1) - x1 + x2;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Horner steps
  // ---------------------------------------------------------------------------
  function automatic acc_t mac(input acc_t base, input horner_t value,
                               input logic [FRAC_W-1:0] frac, input int unsigned shift);
    acc_t product;
    product = acc_t'(value) * acc_t'({1'b0, frac});
    return (base + product + acc_t'(1 << (shift - 1))) >>> shift;
  endfunction

  logic                 valid_d_q;
  meta_t                meta_d_q;
  logic    [FRAC_W-1:0] frac_d_q  [NS];
  smp_t                 x0_d_q    [NS] [COMP];
  c1_t                  c1_d_q    [NS] [COMP];
  horner_t              h2_d_q    [NS] [COMP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d_q <= 1'b0;
    end else begin
      valid_d_q <= valid_c_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c_q) begin
      meta_d_q <= meta_c_q;
      for (int i = 0; i < NS; i++) begin
        frac_d_q[i] <= frac_c_q[i];
        for (int c = 0; c < COMP; c++) begin
          // The Horner sums fit their 15-bit registers by construction
          /* verilator lint_off UNUSEDSIGNAL */
          acc_t h2;
          /* verilator lint_on UNUSEDSIGNAL */
          h2 = mac(acc_t'(c2_c_q[i][c]) <<< 8, horner_t'(c3_c_q[i][c]), frac_c_q[i], 8);
          x0_d_q[i][c] <= x0_c_q[i][c];
          c1_d_q[i][c] <= c1_c_q[i][c];
          h2_d_q[i][c] <= horner_t'(h2);
        end
      end
    end
  end

  logic                 valid_e_q;
  meta_t                meta_e_q;
  logic    [FRAC_W-1:0] frac_e_q  [NS];
  smp_t                 x0_e_q    [NS] [COMP];
  horner_t              h1_e_q    [NS] [COMP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e_q <= 1'b0;
    end else begin
      valid_e_q <= valid_d_q && active;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d_q) begin
      meta_e_q <= meta_d_q;
      for (int i = 0; i < NS; i++) begin
        frac_e_q[i] <= frac_d_q[i];
        for (int c = 0; c < COMP; c++) begin
          /* verilator lint_off UNUSEDSIGNAL */
          acc_t h1;
          /* verilator lint_on UNUSEDSIGNAL */
          h1 = mac(acc_t'(c1_d_q[i][c]) <<< 8, h2_d_q[i][c], frac_d_q[i], 8);
          x0_e_q[i][c] <= x0_d_q[i][c];
          h1_e_q[i][c] <= horner_t'(h1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output sample and beat register
  // ---------------------------------------------------------------------------
  function automatic smp_t saturate(input acc_t value);
    if (value > acc_t'((1 << (SMP_W - 1)) - 1)) begin
      return smp_t'((1 << (SMP_W - 1)) - 1);
    end else if (value < -acc_t'(1 << (SMP_W - 1))) begin
      return smp_t'(-(1 << (SMP_W - 1)));
    end
    return value[SMP_W-1:0];
  endfunction

  logic out_valid_q;
  // The carried framed bit is merged into out_framed_q
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t out_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_cfg_epoch_q;
  logic out_track_q;
  logic out_framed_q;
  logic out_sof_q;
  logic out_boundary_q;
  smp_t out_q[NS][COMP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q     <= 1'b0;
      out_meta_q      <= '0;
      out_cfg_epoch_q <= 1'b0;
      out_track_q     <= 1'b0;
      out_framed_q    <= 1'b0;
      out_sof_q       <= 1'b0;
      out_boundary_q  <= 1'b0;
      for (int i = 0; i < NS; i++) begin
        for (int c = 0; c < COMP; c++) begin
          out_q[i][c] <= '0;
        end
      end
    end else begin
      out_valid_q    <= valid_e_q && active;
      out_boundary_q <= valid_e_q && active && (meta_e_q.beat_idx == '0);
      if (valid_e_q) begin
        out_sof_q       <= meta_e_q.beat_idx == '0;
        out_meta_q      <= meta_e_q;
        out_cfg_epoch_q <= cfg_epoch;
        out_track_q     <= track;
        out_framed_q    <= meta_e_q.framed && framed;
        for (int i = 0; i < NS; i++) begin
          for (int c = 0; c < COMP; c++) begin
            out_q[i][c] <= saturate(mac(acc_t'(x0_e_q[i][c]) <<< 9, h1_e_q[i][c], frac_e_q[i], 9));
          end
        end
      end
    end
  end

  always_comb begin
    tr_beat               = '0;
    tr_beat.valid         = out_valid_q;
    tr_beat.tag.beat_idx  = out_meta_q.beat_idx;
    tr_beat.tag.sof       = out_sof_q;
    tr_beat.tag.cfg_epoch = out_cfg_epoch_q;
    tr_beat.tag.nco_epoch = out_meta_q.epoch;
    tr_beat.tag.framed    = out_framed_q;
    tr_beat.tag.track     = out_track_q;
    tr_beat.tag.bank      = 1'b0;
    for (int i = 0; i < NS; i++) begin
      tr_beat.x[i].re = out_q[i][0];
      tr_beat.x[i].im = out_q[i][1];
      tr_beat.y[i].re = out_q[i][2];
      tr_beat.y[i].im = out_q[i][3];
    end
  end

  assign sf_boundary = out_boundary_q;
  assign restart     = out_meta_q.restart;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_first_step_zero;
    @(posedge clk) disable iff (!rst_n) valid_a_q |-> step_a_q[0] == 2'sd0;
  endproperty
  a_first_step_zero :
  assert property (p_first_step_zero);

  property p_pipeline_depth;
    @(posedge clk) disable iff (!rst_n) (win_beat.valid && active) ##1 active [* 5] |=> out_valid_q;
  endproperty
  a_pipeline_depth :
  assert property (p_pipeline_depth);

  property p_no_beat_when_idle;
    @(posedge clk) disable iff (!rst_n) !active |=> !out_valid_q;
  endproperty
  a_no_beat_when_idle :
  assert property (p_no_beat_when_idle);
`endif

endmodule

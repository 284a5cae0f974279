// =============================================================================
// osd_upd_post.sv : post-slot rounding, tap sums, centroid and spread
// =============================================================================

module osd_upd_post
  import osd_pkg::*;
  import osd_upd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    // Assertions of the adder trees, every stage filled since time zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic settled,
    /* verilator lint_on UNUSEDSIGNAL */

    // Post-slot start, cycle P0
    input logic                                    start_valid,
    input logic      [   CTX_W-1:0]                start_ctx,
    input osd_mtap_t [         3:0][CFG.ntaps-1:0] start_taps,
    input logic      [ENERGY_W-1:0]                start_energy,
    input logic      [         7:0]                start_updates,
    input logic      [ CFG.nsc-1:0]                clear,

    // Bank load, cycle P0 + 1
    output logic                                load_valid,
    output logic     [CTX_W-1:0]                load_ctx,
    output osd_tap_t [      3:0][CFG.ntaps-1:0] load_taps,

    // Report, cycle P0 + 16 + NS, registered by the parent
    output logic                       rpt_valid,
    output logic        [   CTX_W-1:0] rpt_ctx,
    output osd_dc_t     [         3:0] rpt_dc,
    output logic        [ENERGY_W-1:0] rpt_energy,
    output logic        [         7:0] rpt_updates,
    output logic signed [  CENT_W-1:0] rpt_centroid,
    output logic        [         1:0] rpt_spread
);

  // ---------------------------------------------------------------------------
  // Sizes and stages
  // ---------------------------------------------------------------------------
  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned NS = tree_levels(NTAPS);
  localparam int CENTRE = 2 * (NTAPS / 4);
  localparam int unsigned QBITS = 10;
  localparam int unsigned SQ_W = 2 * TAP_W;
  localparam int unsigned ACC_W = SQ_W + 3;
  localparam int unsigned MOM_W = ACC_W + 5;
  localparam int unsigned MSUM_W = MOM_W + 2 * NS;
  localparam int unsigned ASUM_W = ACC_W + 2 * NS;
  localparam int unsigned REM_W = MSUM_W + 6;
  localparam int unsigned DCS_W = TAP_W + 2 * NS;
  localparam int unsigned ROW_W = SQ_W + 2;
  localparam int unsigned RSUM_W = ROW_W + 2 * NS;
  localparam int unsigned CMP_W = RSUM_W + 2;

  // Stage s holds the registers written at the end of cycle P0 + s - 1
  localparam int unsigned S_TAP = 1;
  localparam int unsigned S_MOM = 5;
  localparam int unsigned S_SUMS = S_MOM + NS;
  localparam int unsigned S_DIV0 = S_SUMS + 1;
  localparam int unsigned S_DC = S_TAP + NS;
  localparam int unsigned S_ROW = 3;
  localparam int unsigned S_SPREAD = S_ROW + NS + 2;
  localparam int unsigned STAGES = S_DIV0 + QBITS;

  typedef logic signed [TAP_W-1:0] tap12_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [MOM_W-1:0] mom_t;
  typedef logic signed [MSUM_W-1:0] msum_t;
  typedef logic signed [ASUM_W-1:0] asum_t;
  typedef logic signed [DCS_W-1:0] dcs_t;
  typedef logic signed [ROW_W-1:0] row_t;
  typedef logic signed [RSUM_W-1:0] rsum_t;
  typedef logic [CMP_W-1:0] cmp_t;

  // ---------------------------------------------------------------------------
  // Valid, context and carried report fields
  // ---------------------------------------------------------------------------
  logic    [  MAX_NSC-1:0]               clear_all;
  logic    [     STAGES:1]               vld_q;
  logic    [     STAGES:1][   CTX_W-1:0] ctx_q;
  logic    [     STAGES:1][ENERGY_W-1:0] energy_q;
  logic    [     STAGES:1][         7:0] updates_q;
  osd_dc_t [          3:0]               dc_sum;
  osd_dc_t [STAGES:S_DC+1][         3:0] dc_q;

  assign clear_all = MAX_NSC'(clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= '0;
      ctx_q <= '0;
    end else begin
      vld_q[1] <= start_valid & ~clear_all[start_ctx];
      ctx_q[1] <= start_ctx;
      for (int unsigned s = 2; s <= STAGES; s++) begin
        vld_q[s] <= vld_q[s-1] & ~clear_all[ctx_q[s-1]];
        ctx_q[s] <= ctx_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    energy_q[1]  <= start_energy;
    updates_q[1] <= start_updates;
    for (int unsigned s = 2; s <= STAGES; s++) begin
      energy_q[s]  <= energy_q[s-1];
      updates_q[s] <= updates_q[s-1];
    end
    dc_q[S_DC+1] <= dc_sum;
    for (int unsigned s = S_DC + 2; s <= STAGES; s++) begin
      dc_q[s] <= dc_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding to Q4.8
  // ---------------------------------------------------------------------------
  function automatic tap12_t round_tap(input logic signed [MTAP_W-1:0] value);
    logic signed [MTAP_W:0] wide;
    wide = (MTAP_W + 1)'(value) + (MTAP_W + 1)'(2048);
    wide = wide >>> (MTAP_FRAC - TAP_FRAC);
    if (wide > (MTAP_W + 1)'(2047)) begin
      return 12'sh7ff;
    end else if (wide < -(MTAP_W + 1)'(2048)) begin
      return 12'sh800;
    end
    return tap12_t'(wide);
  endfunction

  osd_tap_t [3:0][NTAPS-1:0] tap_q;

  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < 4; f++) begin
      for (int unsigned k = 0; k < NTAPS; k++) begin
        tap_q[f][k].re <= round_tap(start_taps[f][k].re);
        tap_q[f][k].im <= round_tap(start_taps[f][k].im);
      end
    end
  end

  assign load_valid = vld_q[S_TAP];
  assign load_ctx   = ctx_q[S_TAP];
  assign load_taps  = tap_q;

  // ---------------------------------------------------------------------------
  // Tap sums per filter
  // ---------------------------------------------------------------------------
  for (genvar f = 0; f < 4; f++) begin : g_dc
    tap12_t [NTAPS-1:0] dc_re_terms;
    tap12_t [NTAPS-1:0] dc_im_terms;
    dcs_t               dc_re_sum;
    dcs_t               dc_im_sum;

    for (genvar k = 0; k < NTAPS; k++) begin : g_tap
      assign dc_re_terms[k] = tap_q[f][k].re;
      assign dc_im_terms[k] = tap_q[f][k].im;
    end

    osd_upd_sum #(
        .TERMS (NTAPS),
        .TERM_W(TAP_W),
        .SUM_W (DCS_W)
    ) u_dc_re (
        .clk(clk),
        .settled(settled),
        .terms(dc_re_terms),
        .sum(dc_re_sum)
    );

    osd_upd_sum #(
        .TERMS (NTAPS),
        .TERM_W(TAP_W),
        .SUM_W (DCS_W)
    ) u_dc_im (
        .clk(clk),
        .settled(settled),
        .terms(dc_im_terms),
        .sum(dc_im_sum)
    );

    assign dc_sum[f].re = DC_W'(dc_re_sum);
    assign dc_sum[f].im = DC_W'(dc_im_sum);
  end

  // ---------------------------------------------------------------------------
  // Tap energy per tap index
  // ---------------------------------------------------------------------------
  sq_t  [NTAPS-1:0][7:0] sq_q;
  acc_t [NTAPS-1:0]      acc;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NTAPS; k++) begin
      for (int unsigned f = 0; f < 4; f++) begin
        sq_q[k][2*f]   <= tap_q[f][k].re * tap_q[f][k].re;
        sq_q[k][2*f+1] <= tap_q[f][k].im * tap_q[f][k].im;
      end
    end
  end

  for (genvar k = 0; k < NTAPS; k++) begin : g_acc
    osd_upd_sum #(
        .TERMS (8),
        .TERM_W(SQ_W),
        .SUM_W (ACC_W)
    ) u_acc (
        .clk(clk),
        .settled(settled),
        .terms(sq_q[k]),
        .sum(acc[k])
    );
  end

  // Moments about the centre tap
  mom_t [NTAPS-1:0] mom_q;
  acc_t [NTAPS-1:0] acc_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NTAPS; k++) begin
      mom_q[k] <= mom_t'(scale_offset(40'(acc[k]), k - CENTRE));
      acc_q[k] <= acc[k];
    end
  end

  msum_t moment;
  asum_t total;

  osd_upd_sum #(
      .TERMS (NTAPS),
      .TERM_W(MOM_W),
      .SUM_W (MSUM_W)
  ) u_moment (
      .clk(clk),
      .settled(settled),
      .terms(mom_q),
      .sum(moment)
  );

  osd_upd_sum #(
      .TERMS (NTAPS),
      .TERM_W(ACC_W),
      .SUM_W (ASUM_W)
  ) u_total (
      .clk(clk),
      .settled(settled),
      .terms(acc_q),
      .sum(total)
  );

  // ---------------------------------------------------------------------------
  // Spread flag per row
  // ---------------------------------------------------------------------------
  function automatic row_t max2(input row_t a, input row_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic row_t max4(input row_t [3:0] value);
    return max2(max2(value[0], value[1]), max2(value[2], value[3]));
  endfunction

  // Level l of the compare tree keeps 4^(NS - l) values, the unused ones zero
  localparam int unsigned MAX_N = 4 ** NS;

  typedef row_t [MAX_N-1:0] max_level_t;

  row_t  [            1:0]      row_max;
  rsum_t [            1:0]      row_sum;
  logic  [STAGES:S_SPREAD][1:0] spread_q;

  for (genvar r = 0; r < 2; r++) begin : g_row
    row_t [NTAPS-1:0] row_energy;

    // Filters 2r and 2r + 1, real and imaginary squares
    for (genvar k = 0; k < NTAPS; k++) begin : g_tap
      osd_upd_sum #(
          .TERMS (4),
          .TERM_W(SQ_W),
          .SUM_W (ROW_W)
      ) u_row (
          .clk(clk),
          .settled(settled),
          .terms(sq_q[k][4*r+3:4*r]),
          .sum(row_energy[k])
      );
    end

    osd_upd_sum #(
        .TERMS (NTAPS),
        .TERM_W(ROW_W),
        .SUM_W (RSUM_W)
    ) u_row_sum (
        .clk(clk),
        .settled(settled),
        .terms(row_energy),
        .sum(row_sum[r])
    );

    // Compare tree, four values per stage
    // Only the first value of the last level is used
    /* verilator lint_off UNUSEDSIGNAL */
    max_level_t        max_in;
    max_level_t [NS:1] max_q;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      max_in = '0;
      for (int unsigned k = 0; k < NTAPS; k++) begin
        max_in[k] = row_energy[k];
      end
    end

    always_ff @(posedge clk) begin
      max_q <= '0;
      for (int unsigned i = 0; i < MAX_N / 4; i++) begin
        max_q[1][i] <= max4(max_in[4*i+:4]);
      end
      for (int unsigned l = 2; l <= NS; l++) begin
        for (int unsigned i = 0; i < (MAX_N >> (2 * l)); i++) begin
          max_q[l][i] <= max4(max_q[l-1][4*i+:4]);
        end
      end
    end

    assign row_max[r] = max_q[NS][0];
  end

  // Largest tap below three quarters of the row, 4 max < 3 sum
  cmp_t [1:0] scaled_max_q;
  cmp_t [1:0] scaled_sum_q;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < 2; r++) begin
      scaled_max_q[r] <= cmp_t'($unsigned(row_max[r])) << 2;
      scaled_sum_q[r] <= cmp_t'($unsigned(row_sum[r])) + (cmp_t'($unsigned(row_sum[r])) << 1);
      spread_q[S_SPREAD][r] <= scaled_max_q[r] < scaled_sum_q[r];
    end
    for (int unsigned s = S_SPREAD + 1; s <= STAGES; s++) begin
      spread_q[s] <= spread_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Restoring divider, one quotient bit per stage
  // ---------------------------------------------------------------------------
  logic [QBITS:0][ REM_W-1:0] rem_q;
  logic [QBITS:0][ASUM_W-1:0] den_q;
  logic [QBITS:0][ QBITS-1:0] quo_q;
  logic [QBITS:0]             neg_q;
  logic [QBITS:0]             zero_q;

  always_ff @(posedge clk) begin
    logic [MSUM_W-1:0] magnitude;
    magnitude = moment[MSUM_W-1] ? MSUM_W'(-moment) : MSUM_W'(moment);
    rem_q[0]  <= REM_W'(magnitude) << 6;
    den_q[0]  <= ASUM_W'(total);
    quo_q[0]  <= '0;
    neg_q[0]  <= moment[MSUM_W-1];
    zero_q[0] <= (total == '0);
    for (int unsigned j = 1; j <= QBITS; j++) begin
      logic [REM_W-1:0] shifted;
      shifted = REM_W'(den_q[j-1]) << (QBITS - j);
      if (rem_q[j-1] >= shifted) begin
        rem_q[j] <= rem_q[j-1] - shifted;
        quo_q[j] <= quo_q[j-1] | (QBITS'(1) << (QBITS - j));
      end else begin
        rem_q[j] <= rem_q[j-1];
        quo_q[j] <= quo_q[j-1];
      end
      den_q[j]  <= den_q[j-1];
      neg_q[j]  <= neg_q[j-1];
      zero_q[j] <= zero_q[j-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  always_comb begin
    logic signed [CENT_W-1:0] magnitude;
    magnitude = CENT_W'(quo_q[QBITS]);
    if (zero_q[QBITS]) begin
      rpt_centroid = '0;
    end else if (neg_q[QBITS]) begin
      rpt_centroid = -magnitude;
    end else begin
      rpt_centroid = magnitude;
    end
  end

  assign rpt_valid   = vld_q[STAGES];
  assign rpt_ctx     = ctx_q[STAGES];
  assign rpt_dc      = dc_q[STAGES];
  assign rpt_energy  = energy_q[STAGES];
  assign rpt_updates = updates_q[STAGES];
  assign rpt_spread  = spread_q[STAGES];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int CENT_MAX = 64 * ((CENTRE > int'(NTAPS) - 1 - CENTRE) ? CENTRE
                                                                       : int'(NTAPS) - 1 - CENTRE);

  // A clear drops the next load of its context
  for (genvar c = 0; c < CFG.nsc; c++) begin : g_sva_ctx
    a_post_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      clear[c] |=> !(load_valid && (load_ctx == CTX_W'(c))));
  end

  // The divider leaves a remainder below the divisor
  a_post_remainder :
  assert property (@(posedge clk) disable iff (!rst_n)
    rpt_valid && !zero_q[QBITS] |-> (rem_q[QBITS] < REM_W'(den_q[QBITS])));

  // The centroid lies within the taps
  a_post_centroid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rpt_valid |-> (rpt_centroid <= CENT_W'(CENT_MAX)) && (rpt_centroid >= -CENT_W'(CENT_MAX)));

  for (genvar r = 0; r < 2; r++) begin : g_sva_row
    // The largest tap lies between the mean and the whole row
    a_post_spread_bounds :
    assert property (@(posedge clk) disable iff (!settled)
      (RSUM_W'(row_max[r]) <= row_sum[r]) &&
      ((RSUM_W + 5)'(row_max[r]) * (RSUM_W + 5)'(NTAPS) >= (RSUM_W + 5)'(row_sum[r])));

    // A row on one tap is never flagged
    a_post_spread_single :
    assert property (@(posedge clk) disable iff (!settled) spread_q[S_SPREAD][r] |-> $past(
        RSUM_W'(row_max[r]) != row_sum[r], 2
    ));
  end
`endif

endmodule

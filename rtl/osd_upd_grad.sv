// =============================================================================
// osd_upd_grad.sv : output, error and gradient pipeline of one update
// =============================================================================

module osd_upd_grad
  import osd_pkg::*;
  import osd_upd_pkg::*;
#(
    parameter osd_cfg_t CFG = OSD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    // Assertions of the datapath, every stage filled since time zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic settled,
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue
    input logic                                 issue_valid,
    input logic      [CTX_W-1:0]                issue_ctx,
    input osd_mode_e                            issue_mode,
    input logic                                 issue_mod16,
    input logic      [      4:0]                issue_step,
    input osd_mtap_t [      3:0][CFG.ntaps-1:0] issue_taps,
    input osd_sym_t  [      1:0][          1:0] issue_ref,

    // Window of the update issued in the cycle before, from the capture RAM
    input osd_smp_t [1:0][1:0][CFG.ntaps-1:0] read_win,

    // Per-context drop of updates in flight
    input logic [CFG.nsc-1:0] flush,

    // Landing
    output logic                                    land_valid,
    output logic      [   CTX_W-1:0]                land_ctx,
    output osd_mtap_t [         3:0][CFG.ntaps-1:0] land_inc,
    output logic      [ENERGY_W-1:0]                land_energy
);

  // ---------------------------------------------------------------------------
  // Sizes and stages
  // ---------------------------------------------------------------------------
  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned NS = tree_levels(NTAPS);
  localparam int unsigned SQ_W = 2 * G_W;

  // Stage s holds the registers written at the end of issue cycle + s - 1
  localparam int unsigned S_IN = 1;
  localparam int unsigned S_SUM = 3 + NS;  // products at 2, terms at 3
  localparam int unsigned S_Y = S_SUM + 1;
  localparam int unsigned S_SQ = S_Y + 1;
  localparam int unsigned S_POW = S_SQ + 1;
  localparam int unsigned S_DIST = S_POW + 1;
  localparam int unsigned S_ERRP = S_DIST + 1;
  localparam int unsigned S_ERR = S_ERRP + 1;
  localparam int unsigned S_GMUL = S_ERR + 1;
  localparam int unsigned S_GSUM = S_GMUL + 1;
  localparam int unsigned S_INC = S_GSUM + 1;
  localparam int unsigned STAGES = S_INC;

  typedef logic signed [SQ_W-1:0] sq_t;
  typedef osd_smp_t [1:0][1:0][NTAPS-1:0] win_arr_t;
  typedef osd_sym_t [1:0][1:0] ref_arr_t;

  // ---------------------------------------------------------------------------
  // Valid, context and side data
  // ---------------------------------------------------------------------------
  logic      [MAX_NSC-1:0]            flush_all;
  logic      [   STAGES:1]            vld_q;
  logic      [   STAGES:1][CTX_W-1:0] ctx_q;
  osd_mode_e [   STAGES:1]            mode_q;
  logic      [   STAGES:1]            mod16_q;
  logic      [   STAGES:1][      4:0] step_q;

  assign flush_all = MAX_NSC'(flush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= '0;
      ctx_q <= '0;
    end else begin
      vld_q[1] <= issue_valid & ~flush_all[issue_ctx];
      ctx_q[1] <= issue_ctx;
      for (int unsigned s = 2; s <= STAGES; s++) begin
        vld_q[s] <= vld_q[s-1] & ~flush_all[ctx_q[s-1]];
        ctx_q[s] <= ctx_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    mode_q[1]  <= issue_mode;
    mod16_q[1] <= issue_mod16;
    step_q[1]  <= issue_step;
    for (int unsigned s = 2; s <= STAGES; s++) begin
      mode_q[s]  <= mode_q[s-1];
      mod16_q[s] <= mod16_q[s-1];
      step_q[s]  <= step_q[s-1];
    end
  end

  // Windows travel to the gradient products, references to the error. The
  // RAM output register stands in for the window flops of stage S_IN.
  win_arr_t [S_ERR:S_IN+1]            win_q;
  ref_arr_t [       S_Y:1]            ref_q;
  cg_t      [         3:0][NTAPS-1:0] tap_q;
  gsum_t    [         3:0][NTAPS-1:0] tap_sum_q;

  always_ff @(posedge clk) begin
    win_q[S_IN+1] <= read_win;
    ref_q[1]      <= issue_ref;
    for (int unsigned s = S_IN + 2; s <= S_ERR; s++) begin
      win_q[s] <= win_q[s-1];
    end
    for (int unsigned s = 2; s <= S_Y; s++) begin
      ref_q[s] <= ref_q[s-1];
    end
    for (int unsigned f = 0; f < 4; f++) begin
      for (int unsigned k = 0; k < NTAPS; k++) begin
        g_t tap_re;
        g_t tap_im;
        tap_re = g_t'(issue_taps[f][k].re >>> (MTAP_W - G_W));
        tap_im = g_t'(issue_taps[f][k].im >>> (MTAP_W - G_W));
        tap_q[f][k].re  <= tap_re;
        tap_q[f][k].im  <= tap_im;
        tap_sum_q[f][k] <= gsum_t'(tap_re) + gsum_t'(tap_im);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and errors, [pick][output]
  // ---------------------------------------------------------------------------
  cg_t [1:0][1:0] y;
  cg_t [1:0][1:0] err;
  cg_t [1:0][1:0] nrg;

  for (genvar q = 0; q < 2; q++) begin : g_pick
    for (genvar o = 0; o < 2; o++) begin : g_out
      osd_upd_out #(
          .CFG(CFG)
      ) u_out (
          .clk    (clk),
          .settled(settled),
          .tap    (tap_q[2*o+1:2*o]),
          .tap_sum(tap_sum_q[2*o+1:2*o]),
          .win    (read_win[q]),
          .y      (y[q][o])
      );

      osd_upd_err u_err (
          .clk   (clk),
          .settled(settled),
          .y     (y[q][o]),
          .dd_ref(ref_q[S_Y][q][o]),
          .rde   (mode_q[S_POW] == MODE_RDE),
          .mod16 (mod16_q[S_POW]),
          .dd    (mode_q[S_ERRP] == MODE_DD),
          .err   (err[q][o]),
          .nrg   (nrg[q][o])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Gradient and increment per filter
  // ---------------------------------------------------------------------------
  osd_mtap_t [3:0][NTAPS-1:0] inc;

  for (genvar f = 0; f < 4; f++) begin : g_filter
    cg_t      [1:0]           lane_err;
    osd_smp_t [1:0][NTAPS-1:0] lane_win;

    for (genvar q = 0; q < 2; q++) begin : g_pick
      assign lane_err[q] = err[q][f/2];
      assign lane_win[q] = win_q[S_ERR][q][f%2];
    end

    osd_upd_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk  (clk),
        .settled(settled),
        .err  (lane_err),
        .win  (lane_win),
        .step (step_q[S_GSUM]),
        .inc  (inc[f])
    );
  end

  // ---------------------------------------------------------------------------
  // Error energy
  // ---------------------------------------------------------------------------
  sq_t  [1:0][1:0][1:0] esq_q;
  logic [1:0][SQ_W+1:0] eacc_q;

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < 2; q++) begin
      for (int unsigned o = 0; o < 2; o++) begin
        esq_q[q][o][0] <= nrg[q][o].re * nrg[q][o].re;
        esq_q[q][o][1] <= nrg[q][o].im * nrg[q][o].im;
      end
    end
    for (int unsigned q = 0; q < 2; q++) begin
      eacc_q[q] <= ((SQ_W + 2)'(unsigned'(esq_q[q][0][0])) + (SQ_W + 2)'(unsigned'(esq_q[q][0][1])))
                 + ((SQ_W + 2)'(unsigned'(esq_q[q][1][0])) + (SQ_W + 2)'(unsigned'(esq_q[q][1][1])));
    end
  end

  logic [ENERGY_W-1:0] energy_q;

  always_ff @(posedge clk) begin
    logic [SQ_W+2:0] total;
    total = ((SQ_W + 3)'(eacc_q[0]) + (SQ_W + 3)'(eacc_q[1])) >> 12;
    if (total > (SQ_W + 3)'({ENERGY_W{1'b1}})) begin
      energy_q <= '1;
    end else begin
      energy_q <= ENERGY_W'(total);
    end
  end

  assign land_valid  = vld_q[STAGES];
  assign land_ctx    = ctx_q[STAGES];
  assign land_inc    = inc;
  assign land_energy = energy_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Issues of the last STAGES cycles, without the drops
  logic [STAGES:1]            issued_q;
  logic [STAGES:1][CTX_W-1:0] issued_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q     <= '0;
      issued_ctx_q <= '0;
    end else begin
      issued_q[1]     <= issue_valid;
      issued_ctx_q[1] <= issue_ctx;
      for (int unsigned s = 2; s <= STAGES; s++) begin
        issued_q[s]     <= issued_q[s-1];
        issued_ctx_q[s] <= issued_ctx_q[s-1];
      end
    end
  end

  // Every landing was issued STAGES cycles before, for the same context
  a_grad_land_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_valid |-> issued_q[STAGES] && (land_ctx == issued_ctx_q[STAGES]));

  // A flush drops every update of its context in flight
  for (genvar c = 0; c < CFG.nsc; c++) begin : g_sva_ctx
    a_grad_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
      flush[c] |=> !(land_valid && (land_ctx == CTX_W'(c))) [* STAGES]);
  end

  // The energy term is zero for an update with a zero error
  a_grad_energy_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    land_valid && ($past(nrg, 3) == '0) |-> (land_energy == '0));
`endif

endmodule

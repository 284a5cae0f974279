// =============================================================================
// osd_acq_foe.sv : shared fourth-power frequency-offset estimator
// =============================================================================

module osd_acq_foe
  import osd_pkg::*;
  import osd_acq_pkg::*;
#(
    parameter osd_cfg_t CFG       = OSD_CFG_DEFAULT,
    parameter type      eq_beat_t = logic,
    parameter type      foe_rsp_t = osd_foe_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Only foe_limit and foe_thresh are used
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_glb_cfg_t               glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input osd_ctx_ctl_t [CFG.nsc-1:0] ctl,

    input  logic     [CFG.nsc-1:0] foe_req,
    // Only valid and the X symbols feed the estimator
    /* verilator lint_off UNUSEDSIGNAL */
    input  eq_beat_t [CFG.nsc-1:0] eq_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output foe_rsp_t               foe_rsp
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NSC = CFG.nsc;
  localparam int unsigned P = CFG.p;
  localparam int unsigned P_LOG = $clog2(P);
  localparam int unsigned POINTS = FFT_POINTS / P;
  localparam int unsigned COL_LOG = $clog2(POINTS);
  localparam int unsigned BEATS = PERIODOGRAMS * POINTS;
  localparam int unsigned IN_LAT = 5;
  localparam int unsigned OUT_OFF = IN_LAT + fft_latency(P);
  localparam int unsigned EN_TOTAL = BEATS + OUT_OFF - 1;
  localparam int unsigned IDX_W = 13;
  localparam int unsigned AGE_W = 17;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned DIV_W = ACC_W + 2;
  localparam int unsigned Q_BITS = INTERP_FRAC + 1;
  localparam int unsigned FRAME_W = $clog2(PERIODOGRAMS);

  // Post-processing steps after the last bin leaves the FFT
  localparam int unsigned STEP_READ_LO = 5;
  localparam int unsigned STEP_READ_HI = 6;
  localparam int unsigned STEP_LO_DATA = 6;
  localparam int unsigned STEP_HI_DATA = 7;
  localparam int unsigned STEP_TERMS = 8;
  localparam int unsigned STEP_DIVIDE = 9;

  typedef logic [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic       valid;
    acc_t       value;
    logic [7:0] bin;
  } peak_t;

  // Larger value wins, the smaller bin on equal values
  function automatic peak_t better(input peak_t a, input peak_t b);
    if (!b.valid) begin
      return a;
    end
    if (!a.valid) begin
      return b;
    end
    if (b.value > a.value || (b.value == a.value && b.bin < a.bin)) begin
      return b;
    end
    return a;
  endfunction

  // ---------------------------------------------------------------------------
  // Request kill and arrival
  // ---------------------------------------------------------------------------
  logic [  NSC-1:0]          kill;
  logic [  NSC-1:0]          arrive;
  logic [  NSC-1:0]          grant;
  logic [  NSC-1:0]          pend_q;
  logic [  NSC-1:0]          served_q;
  logic [  NSC-1:0][NSC-1:0] older_q;
  logic [CTX_W-1:0]          rr_q;
  logic                      svc_on_q;
  logic [CTX_W-1:0]          svc_ctx_q;
  logic                      svc_lost;
  logic                      svc_end;
  logic                      svc_free;
  logic                      result_ready;
  logic                      limit_hit;
  logic [AGE_W-1:0]          age_q;
  logic [AGE_W-1:0]          limit;

  always_comb begin
    for (int c = 0; c < NSC; c++) begin
      kill[c] = ctl[c].clear || ctl[c].cma_entry || !foe_req[c]
                || !(ctl[c].state == LOCK_CMA || ctl[c].state == LOCK_FOE);
      arrive[c] = !kill[c] && !pend_q[c] && !served_q[c] && !(svc_on_q && svc_ctx_q == CTX_W'(c));
    end
  end

  assign limit = (glb_cfg.foe_limit == '0) ? AGE_W'(1) : AGE_W'(glb_cfg.foe_limit);
  // Served context, selected by compare so that any NSC indexes cleanly
  logic             svc_kill;
  logic             svc_valid;
  osd_sym_t [P-1:0] svc_x;

  always_comb begin
    svc_kill  = 1'b0;
    svc_valid = 1'b0;
    svc_x     = eq_beat[0].x;
    for (int c = 0; c < NSC; c++) begin
      if (svc_ctx_q == CTX_W'(c)) begin
        svc_kill  = kill[c];
        svc_valid = eq_beat[c].valid;
        svc_x     = eq_beat[c].x;
      end
    end
  end

  assign svc_lost  = svc_on_q && svc_kill;
  assign limit_hit = svc_on_q && !svc_lost && !result_ready && (age_q >= limit);
  assign svc_end   = svc_on_q && !svc_lost && (result_ready || limit_hit);
  assign svc_free  = !svc_on_q || svc_lost || svc_end;

  // ---------------------------------------------------------------------------
  // Grant, oldest pending context that survives this cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NSC; c++) begin
      grant[c] = svc_free && pend_q[c] && !kill[c];
      for (int j = 0; j < NSC; j++) begin
        if (j != c && pend_q[j] && !kill[j] && older_q[j][c]) begin
          grant[c] = 1'b0;
        end
      end
    end
  end

  // Round-robin distance from the pointer orders same-cycle arrivals
  function automatic int unsigned rr_dist(input int unsigned c, input logic [CTX_W-1:0] ptr);
    return (c >= int'(ptr)) ? c - int'(ptr) : c + NSC - int'(ptr);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q   <= '0;
      older_q  <= '0;
      rr_q     <= '0;
      served_q <= '0;
    end else begin
      for (int c = 0; c < NSC; c++) begin
        pend_q[c] <= (pend_q[c] && !kill[c] && !grant[c]) || arrive[c];
        if (kill[c]) begin
          served_q[c] <= 1'b0;
        end else if (svc_end && svc_ctx_q == CTX_W'(c)) begin
          served_q[c] <= 1'b1;
        end
        for (int j = 0; j < NSC; j++) begin
          if (j != c && arrive[c]) begin
            if (arrive[j]) begin
              older_q[c][j] <= rr_dist(c, rr_q) < rr_dist(j, rr_q);
            end else begin
              older_q[c][j] <= 1'b0;
              older_q[j][c] <= 1'b1;
            end
          end
        end
        if (grant[c]) begin
          rr_q <= (c == NSC - 1) ? '0 : CTX_W'(c + 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Service sequence
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PH_COLLECT = 2'd0,
    PH_FLUSH   = 2'd1,
    PH_POST    = 2'd2
  } phase_e;

  phase_e                phase_q;
  logic     [ IDX_W-1:0] adv_q;
  logic     [ IDX_W-1:0] beats_q;
  logic     [STEP_W-1:0] step_q;
  logic                  en;
  logic                  start;
  logic                  abort;
  logic                  beat_valid;
  logic                  take;
  logic                  take_q;
  logic     [ IDX_W-1:0] taken_q;
  osd_sym_t [     P-1:0] beat_x_q;
  logic                  div_done;

  assign start = |grant;
  assign abort = svc_lost || svc_end;
  assign beat_valid = svc_valid;
  assign take       = svc_on_q && !svc_lost && phase_q == PH_COLLECT && beat_valid
                      && (taken_q != IDX_W'(BEATS));

  // The pipeline advance is built from registers only, because it enables
  // every FFT register. A lost service may advance once more, harmlessly.
  assign en = svc_on_q && ((phase_q == PH_COLLECT && take_q) || phase_q == PH_FLUSH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q  <= 1'b0;
      taken_q <= '0;
    end else begin
      take_q <= take && !start;
      if (start) begin
        taken_q <= '0;
      end else if (take) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      beat_x_q <= svc_x;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_on_q  <= 1'b0;
      svc_ctx_q <= '0;
      phase_q   <= PH_COLLECT;
      adv_q     <= '0;
      beats_q   <= '0;
      step_q    <= '0;
      age_q     <= '0;
    end else begin
      if (start) begin
        svc_on_q <= 1'b1;
        for (int c = 0; c < NSC; c++) begin
          if (grant[c]) begin
            svc_ctx_q <= CTX_W'(c);
          end
        end
        phase_q <= PH_COLLECT;
        adv_q   <= '0;
        beats_q <= '0;
        step_q  <= '0;
        age_q   <= AGE_W'(1);
      end else if (abort) begin
        svc_on_q <= 1'b0;
      end else if (svc_on_q) begin
        if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
        if (en) begin
          adv_q <= adv_q + 1'b1;
        end
        case (phase_q)
          PH_COLLECT: begin
            if (en) begin
              beats_q <= beats_q + 1'b1;
              if (beats_q == IDX_W'(BEATS - 1)) begin
                phase_q <= PH_FLUSH;
              end
            end
          end
          PH_FLUSH: begin
            if (adv_q == IDX_W'(EN_TOTAL - 1)) begin
              phase_q <= PH_POST;
              step_q  <= '0;
            end
          end
          default: begin
            if (step_q != '1) begin
              step_q <= step_q + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fourth power, advancing with the FFT
  // ---------------------------------------------------------------------------
  osd_sym_t [P-1:0] sym_q;
  cpx_t     [P-1:0] fft_in_q;
  cpx_t     [P-1:0] fft_out;

  always_ff @(posedge clk) begin
    if (en) begin
      sym_q <= beat_x_q;
    end
  end

  for (genvar i = 0; i < P; i++) begin : g_quad
    osd_acq_quad u_quad (
        .clk (clk),
        .en  (en),
        .sym (sym_q[i]),
        .quad(fft_in_q[i])
    );
  end

  // ---------------------------------------------------------------------------
  // FFT
  // ---------------------------------------------------------------------------
  // The FFT reads its twiddles a cycle ahead at adv_q + en. This misses the
  // restart from 0 after a grant and the hold after a lost service, but en is
  // low in the cycle after either, so no advance uses the stale read.
  logic [IDX_W-1:0] adv_ahead;

  assign adv_ahead = adv_q + IDX_W'(en);

  osd_acq_fft #(
      .CFG  (CFG),
      .IDX_W(IDX_W)
  ) u_fft (
      .clk     (clk),
      .en      (en),
      .idx     (adv_q - IDX_W'(IN_LAT)),
      .idx_next(adv_ahead - IDX_W'(IN_LAT)),
      .din     (fft_in_q),
      .dout    (fft_out)
  );

  // ---------------------------------------------------------------------------
  // Periodogram accumulation
  // ---------------------------------------------------------------------------
  logic               out_valid_q;
  logic [  IDX_W-1:0] out_idx_q;
  logic               out_use;
  logic [COL_LOG-1:0] out_bin;
  logic [FRAME_W-1:0] out_frame;

  logic               pw_valid_q;
  logic [COL_LOG-1:0] pw_bin_q;
  logic [FRAME_W-1:0] pw_frame_q;
  logic [2*FFT_W-1:0] pw_re_q     [P];
  logic [2*FFT_W-1:0] pw_im_q     [P];
  acc_t [      P-1:0] pw_acc;

  logic               ram_rd_en;
  logic [COL_LOG-1:0] ram_rd_addr;
  acc_t [      P-1:0] ram_rd_data;

  logic               pk_valid_q;
  logic [COL_LOG-1:0] pk_bin_q;
  acc_t [      P-1:0] pk_acc_q;
  logic               flush_pipe;

  assign flush_pipe = start || abort;
  assign out_use    = out_valid_q && (out_idx_q < IDX_W'(BEATS));
  assign out_bin    = COL_LOG'(bitrev(8'(out_idx_q & IDX_W'(POINTS - 1)), COL_LOG));
  assign out_frame  = FRAME_W'(out_idx_q >> COL_LOG);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_idx_q   <= '0;
      pw_valid_q  <= 1'b0;
      pk_valid_q  <= 1'b0;
    end else begin
      out_valid_q <= en && !flush_pipe;
      out_idx_q   <= adv_q + 1'b1 - IDX_W'(OUT_OFF);
      pw_valid_q  <= out_use && !flush_pipe;
      pk_valid_q  <= pw_valid_q && (pw_frame_q == FRAME_W'(PERIODOGRAMS - 1)) && !flush_pipe;
    end
  end

  always_ff @(posedge clk) begin
    pw_bin_q   <= out_bin;
    pw_frame_q <= out_frame;
    for (int i = 0; i < P; i++) begin
      pw_re_q[i] <= (2 * FFT_W)'(fft_out[i].re * fft_out[i].re);
      pw_im_q[i] <= (2 * FFT_W)'(fft_out[i].im * fft_out[i].im);
    end
    pk_bin_q <= pw_bin_q;
    pk_acc_q <= pw_acc;
  end

  always_comb begin
    for (int i = 0; i < P; i++) begin
      logic [2*FFT_W:0] power;
      power     = (2 * FFT_W + 1)'(pw_re_q[i]) + (2 * FFT_W + 1)'(pw_im_q[i]);
      pw_acc[i] = ACC_W'(power >> POWER_SHIFT) + ((pw_frame_q == '0) ? acc_t'(0) : ram_rd_data[i]);
    end
  end

  // Read a neighbour of the peak after the last periodogram
  logic [7:0] nb_bin;

  always_comb begin
    ram_rd_en   = out_use;
    ram_rd_addr = out_bin;
    if (phase_q == PH_POST && (step_q == STEP_W'(STEP_READ_LO)
                               || step_q == STEP_W'(STEP_READ_HI))) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = COL_LOG'(nb_bin & 8'(POINTS - 1));
    end
  end

  osd_ram_1r1w #(
      .CFG  (CFG),
      .WIDTH(P * ACC_W),
      .DEPTH(POINTS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (pw_valid_q),
      .wr_addr(pw_bin_q),
      .wr_data(pw_acc),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Peak and sum over the last periodogram
  // ---------------------------------------------------------------------------
  localparam int unsigned LEVELS_A = (P_LOG < 2) ? P_LOG : 2;
  localparam int unsigned WIDTH_A = P >> LEVELS_A;

  peak_t [      P-1:0] lane_peak;
  logic  [  SUM_W-1:0] lane_sum    [      P];
  peak_t [WIDTH_A-1:0] red_peak_q;
  logic  [  SUM_W-1:0] red_sum_q   [WIDTH_A];
  logic                red_valid_q;
  peak_t               all_peak_q;
  logic  [  SUM_W-1:0] all_sum_q;
  logic                all_valid_q;
  peak_t               peak_q;
  logic  [  SUM_W-1:0] sum_q;

  always_comb begin
    for (int i = 0; i < P; i++) begin
      lane_peak[i].valid = 1'b1;
      lane_peak[i].value = pk_acc_q[i];
      lane_peak[i].bin   = 8'(pk_bin_q) | (bitrev(8'(i), P_LOG) << COL_LOG);
      lane_sum[i]        = SUM_W'(pk_acc_q[i]);
    end
    for (int level = 0; level < LEVELS_A; level++) begin
      for (int i = 0; i < (P >> (level + 1)); i++) begin
        lane_peak[i] = better(lane_peak[2*i], lane_peak[2*i+1]);
        lane_sum[i]  = lane_sum[2*i] + lane_sum[2*i+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH_A; i++) begin
      red_peak_q[i] <= lane_peak[i];
      red_sum_q[i]  <= lane_sum[i];
    end
  end

  always_ff @(posedge clk) begin
    peak_t             peak;
    logic  [SUM_W-1:0] total;
    peak  = red_peak_q[0];
    total = red_sum_q[0];
    for (int i = 1; i < WIDTH_A; i++) begin
      peak  = better(peak, red_peak_q[i]);
      total = total + red_sum_q[i];
    end
    all_peak_q <= peak;
    all_sum_q  <= total;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_valid_q <= 1'b0;
      all_valid_q <= 1'b0;
      peak_q      <= '0;
      sum_q       <= '0;
    end else begin
      red_valid_q <= pk_valid_q && !flush_pipe;
      all_valid_q <= red_valid_q && !flush_pipe;
      if (start) begin
        peak_q <= '0;
        sum_q  <= '0;
      end else if (all_valid_q && !abort) begin
        peak_q <= better(peak_q, all_peak_q);
        sum_q  <= sum_q + all_sum_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold, neighbours and interpolation
  // ---------------------------------------------------------------------------
  logic        [  ACC_W-1:0] mean;
  logic        [        7:0] data_bin;
  logic        [2*FFT_W-1:0] thr_lo_q;
  logic        [2*FFT_W-1:0] thr_hi_q;
  logic        [       47:0] thr_q;
  logic                      ok_q;
  acc_t                      am_q;
  acc_t                      ap_q;
  logic signed [  ACC_W+1:0] num_q;
  logic        [  ACC_W+1:0] den_q;
  logic                      neg_q;
  logic        [ Q_BITS-1:0] quot;
  logic        [  P_LOG-1:0] nb_lane;
  logic                      edge_bin;
  logic signed [        7:0] peak_signed;
  logic        [  NCO_W-1:0] word;

  assign mean     = sum_q[SUM_W-1:8];
  assign nb_bin   = (step_q == STEP_W'(STEP_READ_LO)) ? peak_q.bin - 8'd1 : peak_q.bin + 8'd1;
  assign data_bin = (step_q == STEP_W'(STEP_HI_DATA)) ? peak_q.bin + 8'd1 : peak_q.bin - 8'd1;
  assign nb_lane  = P_LOG'(bitrev(data_bin >> COL_LOG, P_LOG));

  always_ff @(posedge clk) begin
    thr_lo_q <= glb_cfg.foe_thresh * mean[15:0];
    thr_hi_q <= glb_cfg.foe_thresh * 16'(mean[ACC_W-1:16]);
    thr_q    <= {16'd0, thr_lo_q} + {thr_hi_q, 16'd0};
    if (phase_q == PH_POST && step_q == STEP_W'(STEP_LO_DATA)) begin
      am_q <= ram_rd_data[nb_lane];
    end
    if (phase_q == PH_POST && step_q == STEP_W'(STEP_HI_DATA)) begin
      ap_q <= ram_rd_data[nb_lane];
      ok_q <= {9'd0, peak_q.value, 8'd0} >= thr_q;
    end
    if (phase_q == PH_POST && step_q == STEP_W'(STEP_TERMS)) begin
      num_q <= $signed({2'b00, ap_q}) - $signed({2'b00, am_q});
      den_q <= {1'b0, peak_q.value, 1'b0} - {2'b00, am_q} - {2'b00, ap_q};
    end
    if (phase_q == PH_POST && step_q == STEP_W'(STEP_DIVIDE)) begin
      neg_q <= num_q < 0;
    end
  end

  osd_acq_div #(
      .CFG   (CFG),
      .WIDTH (DIV_W),
      .Q_BITS(Q_BITS)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(svc_on_q && !abort && phase_q == PH_POST && step_q == STEP_W'(STEP_DIVIDE)),
      .abort(abort),
      .num  (num_q < 0 ? DIV_W'(-num_q) : DIV_W'(num_q)),
      .den  (den_q),
      .done (div_done),
      .quot (quot)
  );

  assign result_ready = svc_on_q && phase_q == PH_POST && div_done;
  assign peak_signed  = $signed(peak_q.bin);
  assign edge_bin     = peak_q.bin >= 8'd127 && peak_q.bin <= 8'd129;

  always_comb begin
    logic [NCO_W-1:0] step;
    step = NCO_W'(quot) << STEP_SHIFT;
    word = (NCO_W'(peak_signed) << BIN_SHIFT) + (neg_q ? -step : step);
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_rsp <= '0;
    end else begin
      foe_rsp.valid <= svc_end;
      if (svc_end) begin
        foe_rsp.ctx     <= svc_ctx_q;
        foe_rsp.ok      <= result_ready && ok_q;
        foe_rsp.at_edge <= result_ready && edge_bin;
        foe_rsp.freq    <= result_ready ? word : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_one_grant;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        grant
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant);

  property p_grant_when_free;
    @(posedge clk) disable iff (!rst_n) (|grant) |-> svc_free;
  endproperty
  a_grant_when_free :
  assert property (p_grant_when_free);

  // FOE_LIMIT acts at once, so a lowered limit can fall under the age of a
  // running service, which must then end or be lost in that cycle
  property p_within_limit;
    @(posedge clk) disable iff (!rst_n) svc_on_q && (age_q >= limit) |-> svc_end || svc_lost;
  endproperty
  a_within_limit :
  assert property (p_within_limit);

  property p_no_rsp_after_kill;
    @(posedge clk) disable iff (!rst_n) svc_lost |=> !foe_rsp.valid;
  endproperty
  a_no_rsp_after_kill :
  assert property (p_no_rsp_after_kill);

  property p_rsp_for_server;
    @(posedge clk) disable iff (!rst_n) foe_rsp.valid |-> $past(
        svc_end
    ) && ($past(
        svc_ctx_q
    ) == foe_rsp.ctx);
  endproperty
  a_rsp_for_server :
  assert property (p_rsp_for_server);

  property p_twiddle_ahead;
    @(posedge clk) disable iff (!rst_n) en |-> adv_q == $past(
        adv_ahead
    );
  endproperty
  a_twiddle_ahead :
  assert property (p_twiddle_ahead);

  for (genvar c = 0; c < NSC; c++) begin : g_ctx_sva
    property p_clear_wins;
      @(posedge clk) disable iff (!rst_n)
      ctl[c].clear |=> !pend_q[c] && !(svc_on_q && svc_ctx_q == CTX_W'(c));
    endproperty
    a_clear_wins :
    assert property (p_clear_wins);
  end
`endif

endmodule

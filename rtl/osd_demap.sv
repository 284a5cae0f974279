// =============================================================================
// osd_demap.sv : max-log LLRs, SNR estimate and stream framing
// =============================================================================

module osd_demap
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      cpr_beat_t = logic,
    parameter type      llr_axis_t = logic,
    parameter type      sts_axis_t = logic
) (
    input logic clk,
    // rst_n also gates the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only the demapper fields of the control set are read
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_ctx_cfg_t ctx_cfg,
    input osd_ctx_ctl_t ctl,
    input osd_ctx_cnt_t cnt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         buf_error,
    input logic         wd_expired,

    // Beats, the hard quadrants before the swap are for the header search
    /* verilator lint_off UNUSEDSIGNAL */
    input cpr_beat_t cpr_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Streams
    output llr_axis_t llr,
    output sts_axis_t sts,

    // Events
    output logic                    sf_closed,
    output logic                    llr_open,
    output logic                    hdr_miss,
    output logic                    snr_low,
    output logic                    snr_win_done,
    output logic                    snr_win_pass,
    output logic signed [SNR_W-1:0] snr,
    output logic        [CNT_W-1:0] slip_count
);

  localparam int unsigned P = CFG.p;
  localparam int unsigned LAST_BEAT = SF_SYMBOLS / P - 1;
  localparam int unsigned HDR_BEATS = HDR_SYMBOLS / P;
  localparam int unsigned PILOT_BEATS = PILOT_SPACING / P;
  localparam int unsigned WIN_SYMBOLS = 1024;
  localparam int unsigned WIN_W = 11;
  localparam int unsigned STAGES = 8;
  localparam int unsigned SYM_E_W = 2 * SYM_W - 1;
  localparam int unsigned PAIR_E_W = SYM_E_W + 2;
  localparam int unsigned BEAT_E_W = SYM_E_W + 5;
  localparam int unsigned REPAIRS_W = 5;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned HDR_CNT_W = 8;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    mod16;
    logic [7:0]              llr_scale;   // scale of the copied modulation
    logic [GAIN_BOUND_W-1:0] bound;       // 16QAM boundary from the gain
    logic [15:0]             snr_thresh;
    logic [7:0]              hdr_thresh;
  } dm_cfg_t;

  typedef struct packed {
    logic         valid;
    logic         sof;
    logic         start;
    logic         last;
    logic         track;
    logic         framed;
    logic         slip;
    logic         repaired;
    logic         win;
    logic         win_first;
    logic         win_last;
    dm_cfg_t      cfg;
    logic [P-1:0] payload;
  } meta_t;

  typedef logic [P-1:0][1:0][3:0][LLR_W-1:0] llr_data_t;

  // ---------------------------------------------------------------------------
  // Stage 0: control set, payload lanes, header matches, window
  // ---------------------------------------------------------------------------
  dm_cfg_t                         cfg_q;
  logic                            cfg_valid_q;
  logic                            epoch_q;
  dm_cfg_t                         cfg_use;
  logic                            in_valid;
  logic                            take;
  logic    [         P-1:0]        payload;
  logic    [           1:0][P-1:0] hdr_match;
  logic                            win_open_q;
  logic                            win_fresh_q;
  logic    [     WIN_W-1:0]        win_count_q;
  logic    [       WIN_W:0]        win_count_next;
  logic                            in_win;
  logic    [BEAT_IDX_W-1:0]        prev_idx_q;
  logic                            start;
  meta_t                           meta_in;

  logic    [    GAIN_W-1:0]        gain;
  logic    [    GAIN_W-1:0]        gain_next;

  assign in_valid = cpr_beat.valid && !ctl.clear;
  assign take     = in_valid && (!cfg_valid_q || cpr_beat.tag.sof || (cpr_beat.tag.cfg_epoch != epoch_q));

  always_comb begin
    cfg_use = cfg_q;
    if (take) begin
      cfg_use.mod16      = ctx_cfg.mod16;
      cfg_use.llr_scale  = ctx_cfg.mod16 ? ctx_cfg.llr_scale_16qam : ctx_cfg.llr_scale_qpsk;
      cfg_use.bound      = GAIN_BOUND_W'(({1'b0, gain} + (GAIN_W + 1)'(32)) >> 6);
      cfg_use.snr_thresh = ctx_cfg.snr_thresh;
      cfg_use.hdr_thresh = ctx_cfg.hdr_thresh;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q       <= '0;
      cfg_valid_q <= 1'b0;
      epoch_q     <= 1'b0;
    end else if (ctl.clear) begin
      cfg_valid_q <= 1'b0;
    end else if (take) begin
      cfg_q       <= cfg_use;
      cfg_valid_q <= 1'b1;
      epoch_q     <= cpr_beat.tag.cfg_epoch;
    end
  end

  // Payload lanes and header matches
  always_comb begin
    logic [BEAT_IDX_W-1:0] beat;
    logic [           5:0] hdr_idx;
    beat = cpr_beat.tag.beat_idx;
    for (int j = 0; j < P; j++) begin
      payload[j] = 1'b1;
      if (32'(beat) < HDR_BEATS) begin
        payload[j] = 1'b0;
      end else if ((j == 0) && ((32'(beat) % PILOT_BEATS) == 0)) begin
        payload[j] = 1'b0;
      end
      hdr_idx = 6'(32'(beat) * P + j);
      hdr_match[0][j] = (32'(beat) < HDR_BEATS) &&
                        ({cpr_beat.x[j].re[SYM_W-1], cpr_beat.x[j].im[SYM_W-1]} ==
                         osd_frame_pkg::HDR_X[hdr_idx]);
      hdr_match[1][j] = (32'(beat) < HDR_BEATS) &&
                        ({cpr_beat.y[j].re[SYM_W-1], cpr_beat.y[j].im[SYM_W-1]} ==
                         osd_frame_pkg::HDR_Y[hdr_idx]);
    end
  end

  // Short window
  assign in_win         = in_valid && win_open_q && cpr_beat.tag.framed;
  assign win_count_next = (WIN_W + 1)'(win_count_q) + (WIN_W + 1)'($countones(payload));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open_q  <= 1'b0;
      win_fresh_q <= 1'b0;
      win_count_q <= '0;
    end else if (ctl.clear) begin
      win_open_q  <= 1'b0;
      win_fresh_q <= 1'b0;
      win_count_q <= '0;
    end else if (in_win) begin
      win_fresh_q <= 1'b0;
      win_count_q <= win_count_next[WIN_W-1:0];
      if (32'(win_count_next) >= WIN_SYMBOLS) begin
        win_open_q  <= 1'b0;
        win_count_q <= '0;
      end
    end else if (ctl.snr_win_start && !win_open_q) begin
      win_open_q  <= 1'b1;
      win_fresh_q <= 1'b1;
      win_count_q <= '0;
    end
  end

  // Beginning of a count, also after the frame-lock preset
  assign start = cpr_beat.tag.sof || (cpr_beat.tag.beat_idx != prev_idx_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_idx_q <= '0;
    end else if (cpr_beat.valid) begin
      prev_idx_q <= cpr_beat.tag.beat_idx;
    end
  end

  always_comb begin
    meta_in           = '0;
    meta_in.valid     = in_valid;
    meta_in.sof       = cpr_beat.tag.sof;
    meta_in.start     = start;
    meta_in.last      = 32'(cpr_beat.tag.beat_idx) == LAST_BEAT;
    meta_in.track     = cpr_beat.tag.track;
    meta_in.framed    = cpr_beat.tag.framed;
    meta_in.slip      = cpr_beat.slip;
    meta_in.repaired  = cpr_beat.slip_repaired;
    meta_in.win       = in_win;
    meta_in.win_first = in_win && win_fresh_q;
    meta_in.win_last  = in_win && (32'(win_count_next) >= WIN_SYMBOLS);
    meta_in.cfg       = cfg_use;
    meta_in.payload   = payload;
  end

  // Slip counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_count <= '0;
    end else if (ctl.clear || (ctl.state == LOCK_OFF)) begin
      slip_count <= '0;
    end else if (in_valid && cpr_beat.slip && (slip_count != '1)) begin
      slip_count <= slip_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat control pipeline
  // ---------------------------------------------------------------------------
  meta_t [STAGES:1] meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else begin
      meta_q[1] <= meta_in;
      for (int k = 2; k <= STAGES; k++) begin
        meta_q[k] <= meta_q[k-1];
      end
      // A clear drops every beat in flight
      if (ctl.clear) begin
        for (int k = 1; k <= STAGES; k++) begin
          meta_q[k].valid <= 1'b0;
          meta_q[k].win   <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 1 to 3: per-symbol LLRs and energies
  // ---------------------------------------------------------------------------
  logic      [P-1:0][1:0][            4:0] weight;
  logic      [P-1:0][1:0][GAIN_TERM_W-1:0] gain_term;
  logic      [P-1:0][1:0][            4:0] gain_weight;
  llr_data_t                               llr_s3;
  logic      [P-1:0][1:0]                  sat_s3;
  logic      [P-1:0][1:0][    SYM_E_W-1:0] err_s3;

  for (genvar j = 0; j < P; j++) begin : g_sym
    for (genvar pol = 0; pol < 2; pol++) begin : g_pol
      osd_demap_sym #(
          .CFG(CFG)
      ) u_sym (
          .clk        (clk),
          .sym        ((pol == 0) ? cpr_beat.x[j] : cpr_beat.y[j]),
          .mod16      (cfg_use.mod16),
          .scale      (cfg_use.llr_scale),
          .bound      (cfg_use.bound),
          .weight     (weight[j][pol]),
          .gain_term  (gain_term[j][pol]),
          .gain_weight(gain_weight[j][pol]),
          .llr        (llr_s3[j][pol]),
          .sat        (sat_s3[j][pol]),
          .err_energy (err_s3[j][pol])
      );
    end
  end

  // Header matches and symbol energy, stages 1 and 2
  logic [          1:0][P-1:0] hdr_match_s1;
  logic [HDR_CNT_W-1:0]        hdr_count_s2;
  logic [ WEIGHT_W-1:0]        weight_s2;

  always_ff @(posedge clk) begin
    hdr_match_s1 <= hdr_match;
    hdr_count_s2 <= HDR_CNT_W'($countones(hdr_match_s1));
  end

  always_ff @(posedge clk) begin
    logic [WEIGHT_W-1:0] sum;
    sum = '0;
    for (int j = 0; j < P; j++) begin
      if (meta_q[1].payload[j]) begin
        sum = sum + WEIGHT_W'(weight[j][0]) + WEIGHT_W'(weight[j][1]);
      end
    end
    weight_s2 <= sum;
  end

  // Gain beat sums, stages 2 to 5
  localparam int unsigned PAIR_TERM_W = GAIN_TERM_W + 2;

  logic        [               P/2-1:0][PAIR_TERM_W-1:0] gain_pair_s2;
  logic        [GAIN_BEAT_WEIGHT_W-1:0]                  gain_weight_s2;
  logic signed [  GAIN_BEAT_TERM_W-1:0]                  gain_term_s3;
  logic        [GAIN_BEAT_WEIGHT_W-1:0]                  gain_weight_s3;
  logic signed [  GAIN_BEAT_TERM_W-1:0]                  gain_term_s4;
  logic        [GAIN_BEAT_WEIGHT_W-1:0]                  gain_weight_s4;
  logic signed [  GAIN_BEAT_TERM_W-1:0]                  gain_term_s5;
  logic        [GAIN_BEAT_WEIGHT_W-1:0]                  gain_weight_s5;

  always_ff @(posedge clk) begin
    logic [P-1:0][PAIR_TERM_W-1:0] sym_term;
    logic [GAIN_BEAT_WEIGHT_W-1:0] sum;
    sum = '0;
    for (int j = 0; j < P; j++) begin
      sym_term[j] = '0;
      if (meta_q[1].payload[j]) begin
        sym_term[j] = PAIR_TERM_W'(gain_term[j][0]) + PAIR_TERM_W'(gain_term[j][1]);
        sum = sum + GAIN_BEAT_WEIGHT_W'(gain_weight[j][0]) + GAIN_BEAT_WEIGHT_W'(gain_weight[j][1]);
      end
    end
    for (int k = 0; k < P / 2; k++) begin
      gain_pair_s2[k] <= sym_term[2*k] + sym_term[2*k+1];
    end
    gain_weight_s2 <= sum;
  end

  always_ff @(posedge clk) begin
    logic [GAIN_BEAT_TERM_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < P / 2; k++) begin
      sum = sum + GAIN_BEAT_TERM_W'(gain_pair_s2[k]);
    end
    gain_term_s3   <= sum;
    gain_weight_s3 <= gain_weight_s2;
    gain_term_s4   <= gain_term_s3;
    gain_weight_s4 <= gain_weight_s3;
    gain_term_s5   <= gain_term_s4;
    gain_weight_s5 <= gain_weight_s4;
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: beat error energy, saturation flag
  // ---------------------------------------------------------------------------
  logic [      P/2-1:0][PAIR_E_W-1:0] pair_s4;
  logic [ BEAT_E_W-1:0]               beat_err_s5;
  logic [HDR_CNT_W-1:0]               hdr_count_s3;
  logic [HDR_CNT_W-1:0]               hdr_count_s4;
  logic [HDR_CNT_W-1:0]               hdr_count_s5;
  logic [ WEIGHT_W-1:0]               weight_s3;
  logic [ WEIGHT_W-1:0]               weight_s4;
  logic [ WEIGHT_W-1:0]               weight_s5;
  logic                               sat_s4;
  logic                               sat_s5;

  always_ff @(posedge clk) begin
    logic [P-1:0][SYM_E_W:0] sym_sum;
    logic                    sat_any;
    sat_any = 1'b0;
    for (int j = 0; j < P; j++) begin
      sym_sum[j] = '0;
      if (meta_q[3].payload[j]) begin
        sym_sum[j] = (SYM_E_W + 1)'(err_s3[j][0]) + (SYM_E_W + 1)'(err_s3[j][1]);
        sat_any    = sat_any || sat_s3[j][0] || sat_s3[j][1];
      end
    end
    for (int k = 0; k < P / 2; k++) begin
      pair_s4[k] <= PAIR_E_W'(sym_sum[2*k]) + PAIR_E_W'(sym_sum[2*k+1]);
    end
    sat_s4       <= sat_any;
    hdr_count_s3 <= hdr_count_s2;
    hdr_count_s4 <= hdr_count_s3;
    weight_s3    <= weight_s2;
    weight_s4    <= weight_s3;
  end

  always_ff @(posedge clk) begin
    logic [BEAT_E_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < P / 2; k++) begin
      sum = sum + BEAT_E_W'(pair_s4[k]);
    end
    beat_err_s5  <= sum;
    sat_s5       <= sat_s4;
    hdr_count_s5 <= hdr_count_s4;
    weight_s5    <= weight_s4;
  end

  // ---------------------------------------------------------------------------
  // Stages 6 and 7: accumulators and decibels
  // ---------------------------------------------------------------------------
  logic  [    SNR_W-1:0] sf_ee_db;
  logic  [    SNR_W-1:0] sf_es_db;
  logic  [    SNR_W-1:0] win_ee_db;
  logic  [    SNR_W-1:0] win_es_db;
  logic  [HDR_CNT_W-1:0] hdr_s7;
  logic  [          7:0] slips_s7;
  logic  [REPAIRS_W-1:0] repairs_s7;
  logic                  sat_s7;
  logic                  framed_s7;
  logic                  mod16_s7;
  logic  [         15:0] snr_thr_s7;
  logic  [          7:0] hdr_thr_s7;
  logic  [         15:0] win_thr_s7;
  // Stage 5 and 7 views read only the fields used there
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t                 m5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m5 = meta_q[5];

  osd_demap_acc #(
      .CFG(CFG)
  ) u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl.clear),
      .valid     (m5.valid),
      .sof       (m5.sof),
      .framed    (m5.framed),
      .slip      (m5.slip),
      .repaired  (m5.repaired),
      .win       (m5.win),
      .win_first (m5.win_first),
      .mod16     (m5.cfg.mod16),
      .snr_thresh(m5.cfg.snr_thresh),
      .hdr_thresh(m5.cfg.hdr_thresh),
      .beat_err  (beat_err_s5),
      .weight    (weight_s5),
      .hdr_count (hdr_count_s5),
      .sat       (sat_s5),
      .sf_ee_db  (sf_ee_db),
      .sf_es_db  (sf_es_db),
      .win_ee_db (win_ee_db),
      .win_es_db (win_es_db),
      .hdr       (hdr_s7),
      .slips     (slips_s7),
      .repairs   (repairs_s7),
      .sat_any   (sat_s7),
      .sf_framed (framed_s7),
      .sf_mod16  (mod16_s7),
      .snr_thr   (snr_thr_s7),
      .hdr_thr   (hdr_thr_s7),
      .win_thr   (win_thr_s7)
  );

  // Output gain
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t m6;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m6 = meta_q[6];

  osd_demap_gain #(
      .CFG(CFG)
  ) u_gain (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold       (ctl.clear || (ctl.state == LOCK_OFF) || (ctl.state == LOCK_CMA)),
      .valid      (m5.valid),
      .sof        (m5.sof),
      .beat_term  (gain_term_s5),
      .beat_weight(gain_weight_s5),
      .last       (m6.valid && m6.last),
      .mod16      (m6.cfg.mod16),
      .gain       (gain),
      .gain_next  (gain_next)
  );

  // LLR delay to stage 7
  llr_data_t [7:4] llr_q;

  always_ff @(posedge clk) begin
    llr_q[4] <= llr_s3;
    for (int k = 5; k <= 7; k++) begin
      llr_q[k] <= llr_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: framing and superframe end
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t                   m7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    beat7;
  logic                    wd_q;
  logic                    close_evt;
  logic                    open_q;
  logic                    tail_q;
  logic                    open_mod16_q;
  logic signed [SNR_W-1:0] sf_snr;
  logic signed [SNR_W-1:0] win_snr;

  logic                    out_valid;
  logic                    out_last;
  logic                    out_cut;
  logic                    out_sent;
  logic                    open_d;
  logic                    tail_now;
  logic                    tail_d;
  logic                    end_d;

  assign m7        = meta_q[7];
  assign beat7     = m7.valid && !ctl.clear;
  assign close_evt = ctl.clear || (wd_expired && !wd_q) || ctl.cma_entry;
  assign tail_now  = tail_q && !(beat7 && m7.start);
  assign sf_snr    = $signed(sf_es_db - sf_ee_db);
  assign win_snr   = $signed(win_es_db - win_ee_db);

  always_comb begin
    out_valid = 1'b0;
    out_last  = 1'b0;
    out_cut   = 1'b0;
    out_sent  = 1'b0;
    open_d    = open_q;
    end_d     = 1'b0;
    tail_d    = tail_now;
    if (open_q && close_evt) begin
      out_valid = 1'b1;
      out_last  = 1'b1;
      out_cut   = 1'b1;
      open_d    = 1'b0;
      end_d     = 1'b1;
      tail_d    = !(beat7 && m7.start);
    end else if (beat7) begin
      if (open_q && m7.sof) begin
        out_valid = 1'b1;
        out_last  = 1'b1;
        out_cut   = 1'b1;
        open_d    = 1'b0;
        end_d     = 1'b1;
      end else if (open_q) begin
        out_valid = 1'b1;
        out_sent  = 1'b1;
        out_last  = m7.last;
        open_d    = !m7.last;
        end_d     = m7.last;
      end else if (m7.sof && m7.track && m7.framed && !ctl.clear_pending &&
                   (ctl.state == LOCK_TRACK) && !ctl.lol) begin
        out_valid = 1'b1;
        out_sent  = 1'b1;
        open_d    = 1'b1;
      end else begin
        // The rest of a cut superframe ends nothing
        end_d = m7.last && !tail_now;
      end
    end
  end

  logic                 last8_q;
  logic                 cut8_q;
  logic [HDR_CNT_W-1:0] hdr8_q;
  logic [          7:0] slips8_q;
  logic [REPAIRS_W-1:0] repairs8_q;
  logic                 sat8_q;
  logic                 framed8_q;
  logic                 mod168_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_q         <= 1'b0;
      open_q       <= 1'b0;
      tail_q       <= 1'b0;
      open_mod16_q <= 1'b0;
      llr          <= '0;
      last8_q      <= 1'b0;
      cut8_q       <= 1'b0;
      sf_closed    <= 1'b0;
      hdr_miss     <= 1'b0;
      snr_low      <= 1'b0;
      snr          <= '0;
      snr_win_done <= 1'b0;
      snr_win_pass <= 1'b0;
      hdr8_q       <= '0;
      slips8_q     <= '0;
      repairs8_q   <= '0;
      sat8_q       <= 1'b0;
      framed8_q    <= 1'b0;
      mod168_q     <= 1'b0;
    end else begin
      wd_q   <= wd_expired;
      open_q <= open_d;
      tail_q <= tail_d;
      if (!open_q && open_d) begin
        open_mod16_q <= m7.cfg.mod16;
      end

      llr             <= '0;
      llr.tvalid      <= out_valid;
      llr.tlast       <= out_last;
      llr.tuser.cut   <= out_cut;
      llr.tuser.mod16 <= out_valid && (out_sent ? m7.cfg.mod16 : open_mod16_q);
      if (out_sent) begin
        llr.tdata         <= llr_q[7];
        llr.tuser.sof     <= m7.sof;
        llr.tuser.payload <= m7.payload;
      end
      last8_q <= out_sent && m7.last;
      cut8_q <= out_cut;

      sf_closed <= end_d;
      hdr_miss <= end_d && framed_s7 && (hdr_s7 < hdr_thr_s7);
      snr_low <= end_d && framed_s7 && (sf_snr < $signed(snr_thr_s7));
      if (end_d) begin
        snr <= sf_snr;
      end
      hdr8_q    <= hdr_s7;
      slips8_q  <= slips_s7;
      repairs8_q <= repairs_s7;
      sat8_q    <= sat_s7;
      framed8_q <= framed_s7;
      mod168_q  <= mod16_s7;

      snr_win_done <= beat7 && m7.win_last;
      snr_win_pass <= beat7 && m7.win_last && !(win_snr < $signed(win_thr_s7));
    end
  end

  assign llr_open = open_q;

  // ---------------------------------------------------------------------------
  // Status record
  // ---------------------------------------------------------------------------
  logic [15:0] sf_count_q;
  logic        flag_buf_q;
  logic        flag_wd_q;
  logic        report;

  assign report = sf_closed && (ctl.state != LOCK_OFF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts        <= '0;
      sf_count_q <= '0;
      flag_buf_q <= 1'b0;
      flag_wd_q  <= 1'b0;
    end else begin
      sts <= '0;
      if (sf_closed) begin
        flag_buf_q <= 1'b0;
        flag_wd_q  <= 1'b0;
      end else begin
        flag_buf_q <= flag_buf_q || buf_error;
        flag_wd_q  <= flag_wd_q || wd_expired;
      end

      if (ctl.clear || (ctl.state == LOCK_OFF)) begin
        sf_count_q <= '0;
      end else if (report) begin
        sf_count_q <= sf_count_q + 1'b1;
      end

      if (report) begin
        sts.tvalid               <= 1'b1;
        sts.tlast                <= 1'b1;
        sts.tdata.sf_count       <= sf_count_q + 1'b1;
        sts.tdata.state          <= ctl.state;
        sts.tdata.framed         <= framed8_q;
        sts.tdata.cut            <= cut8_q;
        sts.tdata.hdr_miss       <= hdr_miss;
        sts.tdata.mod16          <= mod168_q;
        sts.tdata.hdr_matches    <= hdr8_q;
        sts.tdata.snr            <= snr;
        sts.tdata.slip_count     <= slip_count;
        sts.tdata.slips          <= slips8_q;
        sts.tdata.err_flags[0]   <= flag_buf_q || buf_error;
        sts.tdata.err_flags[1]   <= flag_wd_q || wd_expired;
        sts.tdata.err_flags[2]   <= sat8_q;
        sts.tdata.err_flags[7:3] <= repairs8_q;
        sts.tdata.lock_count     <= cnt.lock_count;
        sts.tdata.lol_count      <= cnt.lol_count;
        sts.tdata.gain           <= gain_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert ((P == 2) || (P == 4) || (P == 8))
    else $fatal(1, "P must be 2, 4 or 8");
  end

  // TLAST only on a superframe's last beat or a closing beat
  a_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr.tvalid && llr.tlast |-> last8_q || llr.tuser.cut);

  // one status beat per superframe ended while not OFF
  a_status_follows_end :
  assert property (@(posedge clk) disable iff (!rst_n) sts.tvalid |-> $past(sf_closed));

  a_end_gives_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    sf_closed && (ctl.state != LOCK_OFF) |=> sts.tvalid);

  // no LLR beat outside a sent superframe
  a_llr_inside :
  assert property (@(posedge clk) disable iff (!rst_n) llr.tvalid && !llr.tuser.sof |-> $past(
      open_q
  ));

  a_llr_open :
  assert property (@(posedge clk) disable iff (!rst_n) llr.tvalid && !llr.tlast |-> llr_open);

  // no superframe opens while its context waits for a clear
  a_no_open_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !open_q && ctl.clear_pending |=> !open_q);

  // superframes open only in TRACK and end at every entry to CMA
  a_open_in_track :
  assert property (@(posedge clk) disable iff (!rst_n)
    !open_q && (ctl.state != LOCK_TRACK) |=> !open_q);

  a_cma_entry_closes :
  assert property (@(posedge clk) disable iff (!rst_n) ctl.cma_entry |=> !open_q);

  a_miss_framed :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_miss |-> sf_closed && framed8_q);

  a_snr_low_framed :
  assert property (@(posedge clk) disable iff (!rst_n) snr_low |-> sf_closed && framed8_q);

  a_open_not_leaving :
  assert property (@(posedge clk) disable iff (!rst_n) !open_q && ctl.lol |=> !open_q);

  // a superframe ends once, so a count begins between two ends
  logic start8;
  logic begun_q;

  assign start8 = beat7 && m7.start;

  // A clear that cuts nothing may drop the start beat of the superframe that ends next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      begun_q <= 1'b1;
    end else if (ctl.clear && !open_q) begin
      begun_q <= 1'b1;
    end else if (end_d) begin
      begun_q <= start8 && out_cut;
    end else if (start8) begin
      begun_q <= 1'b1;
    end
  end

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) end_d |-> begun_q || (start8 && !out_cut));

  a_cut_beat_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr.tvalid && llr.tuser.cut |-> llr.tlast && (llr.tuser.payload == '0) && (llr.tdata == '0));
`endif

endmodule

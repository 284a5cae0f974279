// =============================================================================
// osd_upd.sv : shared tap-update engine
// =============================================================================

module osd_upd
  import osd_pkg::*;
  import osd_upd_pkg::*;
#(
    parameter osd_cfg_t CFG        = OSD_CFG_DEFAULT,
    parameter type      win_t      = logic,
    parameter type      dd_ref_t   = logic,
    parameter type      bank_req_t = logic,
    parameter type      bank_rsp_t = logic
) (
    input logic clk,
    // rst_n also gates the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input osd_ctx_cfg_t [CFG.nsc-1:0] ctx_cfg,
    input osd_ctx_ctl_t [CFG.nsc-1:0] ctl,
    // The slot index is for other users of the schedule
    /* verilator lint_off UNUSEDSIGNAL */
    input osd_sched_t                 sched,
    /* verilator lint_on UNUSEDSIGNAL */
    input osd_cmd_t     [CFG.nsc-1:0] cmd,
    input logic         [CFG.nsc-1:0] ted_parity,

    // Lanes
    input  win_t        [CFG.nsc-1:0] win,
    input  dd_ref_t     [CFG.nsc-1:0] dd_ref,
    output bank_req_t   [CFG.nsc-1:0] bank_req,
    input  bank_rsp_t   [CFG.nsc-1:0] bank_rsp,
    output osd_tr_ctl_t [CFG.nsc-1:0] tr_ctl,

    // Reports
    output osd_upd_rpt_t [CFG.nsc-1:0] rpt
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NSC = CFG.nsc;
  localparam int unsigned NTAPS = CFG.ntaps;
  localparam int unsigned SC = CFG.slot_cycles;
  localparam int unsigned LEAD = CFG.lead;
  localparam int unsigned NBANK = LEAD + 1;
  localparam int unsigned BANK_W = $clog2(NBANK);
  localparam int unsigned IDX_W = (SC > 1) ? $clog2(SC) : 1;
  localparam int unsigned CNT_W_SL = $clog2(SC + 1);
  localparam int unsigned NS = tree_levels(NTAPS);
  localparam int unsigned LAND_LAT = 12 + NS;
  localparam int unsigned POST_DLY = SC + LAND_LAT;
  localparam int CENTRE = 2 * (NTAPS / 4);
  // Middle of the span from the centre tap, Q5.6 like the centroid
  localparam int MIDDLE_OFFSET = 64 * ((int'(NTAPS) - 1) / 2 - CENTRE);
  localparam int unsigned PAIR_LAT = MIMO_LAT + CPR_LAT + (15 + CFG.p - 1) / CFG.p;


  typedef osd_mtap_t [3:0][NTAPS-1:0] taps_t;
  typedef osd_smp_t [1:0][1:0][NTAPS-1:0] win_arr_t;
  typedef osd_sym_t [1:0][1:0] ref_arr_t;

  typedef struct packed {
    logic       init;
    logic       orth;
    logic       freq;
    logic [1:0] shift_row;
  } pend_t;

  // ---------------------------------------------------------------------------
  // Elaboration check of the pairing latency
  // ---------------------------------------------------------------------------
  if (LEAD * SC < PAIR_LAT + 1) begin : g_a_pair_lat
    $fatal(
        1,
        "osd_upd: lead * slot_cycles (%0d) below pairing latency + 1 (%0d)",
        LEAD * SC,
        PAIR_LAT + 1
    );
  end

  // ---------------------------------------------------------------------------
  // Per-context inputs padded to the context index range
  // ---------------------------------------------------------------------------
  win_t         [MAX_NSC-1:0] win_all;
  dd_ref_t      [MAX_NSC-1:0] ref_all;
  osd_ctx_ctl_t [MAX_NSC-1:0] ctl_all;
  osd_ctx_cfg_t [MAX_NSC-1:0] cfg_all;
  logic         [MAX_NSC-1:0] clear_all;

  for (genvar c = 0; c < MAX_NSC; c++) begin : g_pad
    if (c < NSC) begin : g_used
      assign win_all[c]   = win[c];
      assign ref_all[c]   = dd_ref[c];
      assign ctl_all[c]   = ctl[c];
      assign cfg_all[c]   = ctx_cfg[c];
      assign clear_all[c] = ctl[c].clear;
    end else begin : g_unused
      assign win_all[c]   = '0;
      assign ref_all[c]   = '0;
      assign ctl_all[c]   = '0;
      assign cfg_all[c]   = '0;
      assign clear_all[c] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------
  taps_t [MAX_NSC-1:0]                  mtap;
  logic  [MAX_NSC-1:0][NCO_EPOCH_W-1:0] epoch_q;
  logic  [MAX_NSC-1:0][      NCO_W-1:0] word_q;
  logic  [MAX_NSC-1:0][   ENERGY_W-1:0] energy_q;
  logic  [MAX_NSC-1:0][            7:0] landed_q;
  pend_t [MAX_NSC-1:0]                  pend_q;
  logic  [MAX_NSC-1:0][      NCO_W-1:0] pend_word_q;

  // ---------------------------------------------------------------------------
  // Assertion enable of the datapath
  // ---------------------------------------------------------------------------
  // The datapath stages have no reset, so their assertions wait until every
  // stage holds values computed after time zero
  logic                                 settled;

`ifndef SYNTHESIS
  logic [3:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != '1) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = rst_n && (settle_q == '1);
`else
  assign settled = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Capture and pairing
  // ---------------------------------------------------------------------------
  logic     [     BANK_W-1:0] serve_bank;
  logic     [     BANK_W-1:0] slot_bank;
  logic     [      IDX_W-1:0] issue_idx;
  logic                       issue_paired;
  logic     [NCO_EPOCH_W-1:0] issue_epoch;
  logic                       issue_current;
  logic     [    MAX_NSC-1:0] win_current;
  logic     [    MAX_NSC-1:0] tap_change;
  logic                       read_active;
  logic     [      CTX_W-1:0] read_ctx;
  logic     [   CNT_W_SL-1:0] read_count;
  logic                       issue_valid;
  win_arr_t                   read_win;
  ref_arr_t                   issue_ref;

  osd_upd_cap #(
      .CFG     (CFG),
      .win_t   (win_t),
      .dd_ref_t(dd_ref_t)
  ) u_cap (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_start  (sched.slot_start),
      .next_valid  (sched.next_valid),
      .next_ctx    (sched.next_ctx),
      .win         (win_all),
      .win_current (win_current),
      .tap_change  (tap_change),
      .dd_ref      (ref_all),
      .clear       (clear_all),
      .serve_bank  (serve_bank),
      .read_en     (issue_valid),
      .read_bank   (slot_bank),
      .read_idx    (issue_idx),
      .read_active (read_active),
      .read_ctx    (read_ctx),
      .read_count  (read_count),
      .read_paired (issue_paired),
      .read_epoch  (issue_epoch),
      .read_current(issue_current),
      .read_win    (read_win),
      .read_ref    (issue_ref)
  );

  // ---------------------------------------------------------------------------
  // Slot service
  // ---------------------------------------------------------------------------
  logic                     slot_on_q;
  logic      [   CTX_W-1:0] slot_ctx_q;
  logic      [  BANK_W-1:0] slot_bank_q;
  logic      [CNT_W_SL-1:0] slot_cyc_q;

  logic                     slot_on;
  logic      [   CTX_W-1:0] slot_ctx;
  logic      [CNT_W_SL-1:0] slot_cyc;
  logic      [ MAX_NSC-1:0] exec;
  logic      [ MAX_NSC-1:0] exec_freq;
  logic      [ MAX_NSC-1:0] rot_busy;
  logic      [ MAX_NSC-1:0] flush;
  logic                     exec_any;
  osd_mode_e                issue_mode;
  logic      [         4:0] issue_step;

  assign slot_on   = sched.slot_start ? sched.now_valid : slot_on_q;
  assign slot_ctx  = sched.slot_start ? sched.now_ctx : slot_ctx_q;
  assign slot_bank = sched.slot_start ? serve_bank : slot_bank_q;
  assign slot_cyc  = sched.slot_start ? '0 : slot_cyc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_on_q   <= 1'b0;
      slot_ctx_q  <= '0;
      slot_bank_q <= '0;
      slot_cyc_q  <= '0;
    end else begin
      slot_on_q   <= slot_on;
      slot_ctx_q  <= slot_ctx;
      slot_bank_q <= slot_bank;
      if (slot_cyc < CNT_W_SL'(SC)) begin
        slot_cyc_q <= slot_cyc + 1'b1;
      end else begin
        slot_cyc_q <= slot_cyc;
      end
    end
  end

  assign issue_idx  = slot_cyc[IDX_W-1:0];
  assign issue_mode = ctl_all[slot_ctx].mode;
  assign exec_any   = |exec;

  always_comb begin
    unique case (issue_mode)
      MODE_CMA:
      issue_step = cfg_all[slot_ctx].mod16 ? cfg_all[slot_ctx].step_cma_16qam
                                           : cfg_all[slot_ctx].step_cma;
      MODE_RDE: issue_step = cfg_all[slot_ctx].step_rde;
      default:
      issue_step = cfg_all[slot_ctx].mod16 ? cfg_all[slot_ctx].step_dd_16qam
                                           : cfg_all[slot_ctx].step_dd;
    endcase
  end

  assign issue_valid = slot_on & read_active
                     & (read_ctx == slot_ctx)
                     & (slot_cyc < CNT_W_SL'(SC))
                     & (slot_cyc < read_count)
                     & issue_paired
                     & (issue_epoch == epoch_q[slot_ctx])
                     & (issue_mode != MODE_IDLE)
                     & ((issue_mode != MODE_DD) | issue_current)
                     & ~clear_all[slot_ctx]
                     & ~(sched.slot_start & exec_any);

  // ---------------------------------------------------------------------------
  // Update pipeline
  // ---------------------------------------------------------------------------
  logic                 land_valid;
  logic  [   CTX_W-1:0] land_ctx;
  taps_t                land_inc;
  logic  [ENERGY_W-1:0] land_energy;
  logic  [ MAX_NSC-1:0] land_we;

  osd_upd_grad #(
      .CFG(CFG)
  ) u_grad (
      .clk        (clk),
      .rst_n      (rst_n),
      .settled    (settled),
      .issue_valid(issue_valid),
      .issue_ctx  (slot_ctx),
      .issue_mode (issue_mode),
      .issue_mod16(cfg_all[slot_ctx].mod16),
      .issue_step (issue_step),
      .issue_taps (mtap[slot_ctx]),
      .read_win   (read_win),
      .issue_ref  (issue_ref),
      .flush      (flush[NSC-1:0]),
      .land_valid (land_valid),
      .land_ctx   (land_ctx),
      .land_inc   (land_inc),
      .land_energy(land_energy)
  );

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic                     rot_vld_q [1:4];
  logic  [  CTX_W-1:0]      rot_ctx_q [1:4];
  logic  [  NCO_W-1:0]      rot_word_q[1:4];
  logic  [       15:0]      rot_dw_q;
  logic  [  NTAPS-1:0][7:0] rot_idx_q;
  taps_t                    rot_taps;
  logic  [MAX_NSC-1:0]      rot_done;

  for (genvar c = 0; c < MAX_NSC; c++) begin : g_exec
    assign rot_busy[c]  = (rot_vld_q[1] & (rot_ctx_q[1] == CTX_W'(c)))
                        | (rot_vld_q[2] & (rot_ctx_q[2] == CTX_W'(c)))
                        | (rot_vld_q[3] & (rot_ctx_q[3] == CTX_W'(c)))
                        | (rot_vld_q[4] & (rot_ctx_q[4] == CTX_W'(c)));
    assign exec[c]      = sched.slot_start & sched.now_valid & (sched.now_ctx == CTX_W'(c))
                        & (|pend_q[c]) & ~clear_all[c] & ~rot_busy[c];
    assign exec_freq[c] = exec[c] & pend_q[c].freq;
    // A command rewrites the taps, so updates computed from the old taps are dropped
    assign flush[c] = clear_all[c] | exec[c];
    assign rot_done[c] = rot_vld_q[4] & (rot_ctx_q[4] == CTX_W'(c)) & ~clear_all[c];
    assign land_we[c] = land_valid & (land_ctx == CTX_W'(c)) & ~flush[c];
  end

  // Pending requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= '0;
      pend_word_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NSC; c++) begin
        if (clear_all[c]) begin
          pend_q[c]      <= '0;
          pend_word_q[c] <= '0;
        end else begin
          pend_q[c].init      <= (pend_q[c].init & ~exec[c]) | cmd[c].init;
          pend_q[c].orth      <= (pend_q[c].orth & ~exec[c]) | cmd[c].orth;
          pend_q[c].freq      <= (pend_q[c].freq & ~exec[c]) | cmd[c].apply_freq;
          pend_q[c].shift_row <= (pend_q[c].shift_row & ~{2{exec[c]}}) | cmd[c].shift_row;
          if (cmd[c].apply_freq) begin
            pend_word_q[c] <= cmd[c].freq;
          end
          // A new attempt keeps only its init, so no command of the old one lands in CMA
          if (ctl_all[c].cma_entry) begin
            pend_q[c].orth      <= 1'b0;
            pend_q[c].freq      <= 1'b0;
            pend_q[c].shift_row <= 2'b00;
          end
        end
      end
    end
  end

  // Rotation by the linear phase of the frequency step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 1; s <= 4; s++) begin
        rot_vld_q[s]  <= 1'b0;
        rot_ctx_q[s]  <= '0;
        rot_word_q[s] <= '0;
      end
    end else begin
      rot_vld_q[1]  <= |exec_freq;
      rot_ctx_q[1]  <= sched.now_ctx;
      rot_word_q[1] <= pend_word_q[sched.now_ctx];
      for (int unsigned s = 2; s <= 4; s++) begin
        rot_vld_q[s]  <= rot_vld_q[s-1] & ~clear_all[rot_ctx_q[s-1]];
        rot_ctx_q[s]  <= rot_ctx_q[s-1];
        rot_word_q[s] <= rot_word_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    rot_dw_q <= 16'((pend_word_q[sched.now_ctx] - word_q[sched.now_ctx]) >> 16);
    for (int k = 0; k < NTAPS; k++) begin
      rot_idx_q[k] <= 8'((16'(scale_offset(40'(rot_dw_q), k - CENTRE)) + 16'd128) >> 8);
    end
  end

  for (genvar k = 0; k < NTAPS; k++) begin : g_rot
    osd_mtap_t [3:0] column;
    osd_mtap_t [3:0] rotated;

    for (genvar f = 0; f < 4; f++) begin : g_filter
      assign column[f]      = mtap[rot_ctx_q[3]][f][k];
      assign rot_taps[f][k] = rotated[f];
    end

    osd_upd_rot u_rot (
        .clk    (clk),
        .settled(settled),
        .idx    (rot_idx_q[k]),
        .taps   (column),
        .rotated(rotated)
    );
  end

  // ---------------------------------------------------------------------------
  // Master taps, one register set per context
  // ---------------------------------------------------------------------------
  // One update lands per cycle, so its sum is formed once for all contexts
  taps_t land_taps;

  always_comb begin
    for (int unsigned f = 0; f < 4; f++) begin
      for (int unsigned k = 0; k < NTAPS; k++) begin
        land_taps[f][k].re = sat24_from(40'(mtap[land_ctx][f][k].re) + 40'(land_inc[f][k].re));
        land_taps[f][k].im = sat24_from(40'(mtap[land_ctx][f][k].im) + 40'(land_inc[f][k].im));
      end
    end
  end

  logic [NSC-1:0] cent_late;

  for (genvar c = 0; c < MAX_NSC; c++) begin : g_ctx
    if (c < NSC) begin : g_taps
      taps_t tap_q;
      taps_t wired;

      osd_upd_cmd #(
          .CFG(CFG)
      ) u_cmd (
          .clk      (clk),
          .rst_n    (rst_n),
          .init     (pend_q[c].init),
          .odd      (ted_parity[c]),
          .orth     (pend_q[c].orth),
          .shift_row(pend_q[c].shift_row),
          .late     (cent_late[c]),
          .taps     (tap_q),
          .result   (wired)
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tap_q <= '0;
        end else if (clear_all[c]) begin
          tap_q <= '0;
        end else if (exec[c]) begin
          tap_q <= wired;
        end else if (rot_done[c]) begin
          tap_q <= rot_taps;
        end else if (land_we[c]) begin
          tap_q <= land_taps;
        end
      end

      assign mtap[c] = tap_q;
    end else begin : g_none
      assign mtap[c] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Epoch, acquisition word, energy and landed count
  // ---------------------------------------------------------------------------
  logic             post_start;
  logic [CTX_W-1:0] post_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q  <= '0;
      word_q   <= '0;
      energy_q <= '0;
      landed_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NSC; c++) begin
        if (clear_all[c]) begin
          epoch_q[c]  <= '0;
          word_q[c]   <= '0;
          energy_q[c] <= '0;
          landed_q[c] <= '0;
        end else begin
          if (exec_freq[c]) begin
            epoch_q[c] <= epoch_q[c] + 1'b1;
            word_q[c]  <= pend_word_q[c];
          end else if (ctl_all[c].cma_entry) begin
            word_q[c] <= '0;
          end
          if (land_we[c]) begin
            energy_q[c] <=
                ENERGY_W'($signed({1'b0, energy_q[c]}) +
                          (($signed({1'b0, land_energy}) - $signed({1'b0, energy_q[c]})) >>> 6));
          end
          if (post_start && (post_ctx == CTX_W'(c))) begin
            landed_q[c] <= land_we[c] ? 8'd1 : 8'd0;
          end else if (land_we[c] && (landed_q[c] != 8'hff)) begin
            landed_q[c] <= landed_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Post-slot timing
  // ---------------------------------------------------------------------------
  logic [POST_DLY-1:0]            post_vld_q;
  logic [POST_DLY-1:0][CTX_W-1:0] post_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_vld_q <= '0;
      post_ctx_q <= '0;
    end else begin
      post_vld_q[0] <= sched.slot_start & sched.now_valid & ~clear_all[sched.now_ctx];
      post_ctx_q[0] <= sched.now_ctx;
      for (int unsigned s = 1; s < POST_DLY; s++) begin
        post_vld_q[s] <= post_vld_q[s-1] & ~clear_all[post_ctx_q[s-1]];
        post_ctx_q[s] <= post_ctx_q[s-1];
      end
    end
  end

  assign post_ctx   = post_ctx_q[POST_DLY-1];
  assign post_start = post_vld_q[POST_DLY-1] & ~clear_all[post_ctx];

  logic                                  load_valid;
  logic        [   CTX_W-1:0]            load_ctx;
  osd_tap_t    [         3:0][NTAPS-1:0] load_taps;
  logic                                  rpt_valid;
  logic        [   CTX_W-1:0]            rpt_ctx;
  osd_dc_t     [         3:0]            rpt_dc;
  logic        [ENERGY_W-1:0]            rpt_energy;
  logic        [         7:0]            rpt_updates;
  logic signed [  CENT_W-1:0]            rpt_centroid;
  logic        [         1:0]            rpt_spread;

  osd_upd_post #(
      .CFG(CFG)
  ) u_post (
      .clk          (clk),
      .rst_n        (rst_n),
      .settled      (settled),
      .start_valid  (post_start),
      .start_ctx    (post_ctx),
      .start_taps   (mtap[post_ctx]),
      .start_energy (energy_q[post_ctx]),
      .start_updates(landed_q[post_ctx]),
      .clear        (clear_all[NSC-1:0]),
      .load_valid   (load_valid),
      .load_ctx     (load_ctx),
      .load_taps    (load_taps),
      .rpt_valid    (rpt_valid),
      .rpt_ctx      (rpt_ctx),
      .rpt_dc       (rpt_dc),
      .rpt_energy   (rpt_energy),
      .rpt_updates  (rpt_updates),
      .rpt_centroid (rpt_centroid),
      .rpt_spread   (rpt_spread)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic         [NSC-1:0] load;
  logic         [NSC-1:0] swap_q;
  osd_upd_rpt_t [NSC-1:0] rpt_q;
  osd_tr_ctl_t  [NSC-1:0] tr_q;

  for (genvar c = 0; c < NSC; c++) begin : g_out
    assign cent_late[c] = $signed(tr_q[c].centroid) > $signed(CENT_W'(MIDDLE_OFFSET));
    assign load[c] = load_valid & (load_ctx == CTX_W'(c)) & ~clear_all[c] & bank_rsp[c].load_ok;

    always_comb begin
      bank_req[c]      = '0;
      bank_req[c].load = load[c];
      bank_req[c].swap = swap_q[c];
      bank_req[c].taps = load_taps;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        swap_q[c] <= 1'b0;
        rpt_q[c]  <= '0;
        tr_q[c]   <= '0;
      end else begin
        swap_q[c]          <= load[c];
        rpt_q[c].slot_done <= 1'b0;
        rpt_q[c].cmd_done  <= (exec[c] & ~pend_q[c].freq) | rot_done[c];
        rpt_q[c].freq_done <= rot_done[c];
        tr_q[c].nco_wr     <= rot_done[c];
        tr_q[c].cent_valid <= 1'b0;
        if (clear_all[c]) begin
          rpt_q[c] <= '0;
          tr_q[c]  <= '0;
        end else begin
          if (rot_done[c]) begin
            tr_q[c].nco_word <= rot_word_q[4];
          end
          if (rpt_valid && (rpt_ctx == CTX_W'(c))) begin
            rpt_q[c].slot_done  <= 1'b1;
            rpt_q[c].dc         <= rpt_dc;
            rpt_q[c].err_energy <= rpt_energy;
            rpt_q[c].updates    <= rpt_updates;
            rpt_q[c].spread     <= rpt_spread;
            tr_q[c].cent_valid  <= 1'b1;
            tr_q[c].centroid    <= rpt_centroid;
          end
        end
      end
    end
  end

  assign rpt    = rpt_q;
  assign tr_ctl = tr_q;

  // ---------------------------------------------------------------------------
  // Windows of the current taps
  // ---------------------------------------------------------------------------
  // A DD reference is a decision on the lane output, which uses the bank of
  // its beat. After a command or a rotation the lane keeps the old bank until
  // the next load, and a shifted row's old output is one symbol away from the
  // engine's, so DD takes only windows whose bank tag names a later load.
  for (genvar c = 0; c < MAX_NSC; c++) begin : g_current
    if (c < NSC) begin : g_used
      logic change_q;
      logic stale_q;
      logic armed_q;
      logic bank_q;
      logic bank_match;

      assign tap_change[c] = exec[c] | rot_done[c];
      assign bank_match = armed_q & (win[c].tag.bank == bank_q);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          change_q <= 1'b0;
          stale_q  <= 1'b0;
          armed_q  <= 1'b0;
          bank_q   <= 1'b0;
        end else if (clear_all[c]) begin
          change_q <= 1'b0;
          stale_q  <= 1'b0;
          armed_q  <= 1'b0;
          bank_q   <= 1'b0;
        end else begin
          change_q <= tap_change[c];
          if (tap_change[c]) begin
            stale_q <= 1'b1;
            armed_q <= 1'b0;
          end else if (stale_q) begin
            // A load rounded after the last change goes to the inactive bank
            if (load[c] && !change_q) begin
              armed_q <= 1'b1;
              bank_q  <= ~bank_rsp[c].active;
            end
            if (win[c].valid && bank_match) begin
              stale_q <= 1'b0;
            end
          end
        end
      end

      assign win_current[c] = ~tap_change[c] & (~stale_q | bank_match);
    end else begin : g_none
      assign tap_change[c]  = 1'b0;
      assign win_current[c] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [MAX_NSC-1:0][7:0] since_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear_q <= '0;
    end else begin
      for (int unsigned c = 0; c < MAX_NSC; c++) begin
        if (clear_all[c]) begin
          since_clear_q[c] <= '0;
        end else if (since_clear_q[c] != 8'hff) begin
          since_clear_q[c] <= since_clear_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NSC; c++) begin : g_sva
    a_owner_taps :
    assert property (@(posedge clk) disable iff (!rst_n) (mtap[c] != $past(
        mtap[c]
    )) |-> $past(
        clear_all[c] | exec[c] | rot_done[c] | land_we[c]
    ));

    a_no_land_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      land_we[c] |-> (since_clear_q[c] >= 8'(LAND_LAT)));

    a_load_ok :
    assert property (@(posedge clk) disable iff (!rst_n) bank_req[c].load |-> bank_rsp[c].load_ok);

    a_swap_after_load :
    assert property (@(posedge clk) disable iff (!rst_n) bank_req[c].swap |-> $past(
        bank_req[c].load
    ));

    a_cma_entry_drops :
    assert property (@(posedge clk) disable iff (!rst_n) ctl_all[c].cma_entry |=> !pend_q[c].orth &&
      !pend_q[c].freq && (pend_q[c].shift_row == 2'b00));
  end

  // DD takes only windows of a bank loaded after the last tap change
  a_issue_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && (issue_mode == MODE_DD) |-> issue_current);

  // The issue stage tags every update with the slot owner
  a_issue_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> (slot_on && (read_ctx == slot_ctx)));

`endif

endmodule

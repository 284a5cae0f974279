// =============================================================================
// tb_fv_iso.sv : random stimulus for the isolation and pairing harnesses
// =============================================================================

module tb_fv_iso;
  import osd_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned NSC = 4;
  localparam int unsigned CAP_SC = 2;
  localparam int unsigned CAP_LEAD = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned n_track = 0;
  int unsigned n_served = 0;
  int unsigned n_iso_clear = 0;
  int unsigned n_iso_pair = 0;
  int unsigned n_order_pair = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Random fill of a wide vector
  // ---------------------------------------------------------------------------
  function automatic logic [1023:0] rnd();
    logic [1023:0] value;
    for (int i = 0; i < 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  // Settings under which random events lead to TRACK quickly
  function automatic osd_ctx_cfg_t quick_cfg(input logic enable);
    osd_ctx_cfg_t cfg;
    cfg             = osd_ctx_cfg_t'(rnd());
    cfg.enable      = enable;
    cfg.cma_thresh  = 16'hffff;
    cfg.cma_updates = 12'd1;
    cfg.rde_updates = 12'd1;
    cfg.dd_updates  = 12'd1;
    cfg.miss_limit  = 4'd15;
    return cfg;
  endfunction

  function automatic logic chance(input int unsigned per_mil);
    return $urandom_range(999) < per_mil;
  endfunction

  // ---------------------------------------------------------------------------
  // osd_ctx miter
  // ---------------------------------------------------------------------------
  osd_glb_cfg_t                 glb_cfg;
  osd_foe_rsp_t                 foe_rsp;
  osd_ctx_cfg_t  [NSC-1:0]      ctx_cfg;
  logic          [NSC-1:0]      reset_req;
  osd_lane_evt_t [NSC-1:0]      evt;
  osd_upd_rpt_t  [NSC-1:0]      rpt;
  osd_sync_t     [NSC-1:0]      sync;
  logic          [NSC-1:0]      hdr_sf_miss;
  logic          [NSC-1:0][1:0] hdr_shift;
  logic          [NSC-1:0]      sing_done;
  logic          [NSC-1:0]      sing_flag;
  osd_ctx_cfg_t                 iso_ctx_cfg;
  logic                         iso_reset_req;
  osd_lane_evt_t                iso_evt;
  osd_upd_rpt_t                 iso_rpt;
  osd_sync_t                    iso_sync;
  logic                         iso_hdr_sf_miss;
  logic          [    1:0]      iso_hdr_shift;
  logic                         iso_sing_done;
  logic                         iso_sing_flag;

  fv_osd_ctx_iso #(
      .NSC        (NSC),
      .SLOT_CYCLES(2),
      .LEAD       (3),
      .ISO        (2)
  ) u_ctx_iso (
      .clk            (clk),
      .rst_n          (rst_n),
      .glb_cfg        (glb_cfg),
      .foe_rsp        (foe_rsp),
      .ctx_cfg        (ctx_cfg),
      .reset_req      (reset_req),
      .evt            (evt),
      .rpt            (rpt),
      .sync           (sync),
      .hdr_sf_miss    (hdr_sf_miss),
      .hdr_shift      (hdr_shift),
      .sing_done      (sing_done),
      .sing_flag      (sing_flag),
      .iso_ctx_cfg    (iso_ctx_cfg),
      .iso_reset_req  (iso_reset_req),
      .iso_evt        (iso_evt),
      .iso_rpt        (iso_rpt),
      .iso_sync       (iso_sync),
      .iso_hdr_sf_miss(iso_hdr_sf_miss),
      .iso_hdr_shift  (iso_hdr_shift),
      .iso_sing_done  (iso_sing_done),
      .iso_sing_flag  (iso_sing_flag)
  );

  // ---------------------------------------------------------------------------
  // osd_upd_cap miter and pairing harness
  // ---------------------------------------------------------------------------
  logic                                               next_valid;
  logic [               CTX_W-1:0]                    next_ctx;
  logic [             MAX_NSC-1:0]                    win_valid;
  logic [             MAX_NSC-1:0][   BEAT_IDX_W-1:0] win_beat;
  logic [             MAX_NSC-1:0][   BEAT_IDX_W-1:0] rnd_beat;
  logic [             MAX_NSC-1:0][  NCO_EPOCH_W-1:0] win_epoch;
  logic [             MAX_NSC-1:0]                    win_current;
  logic [             MAX_NSC-1:0]                    tap_change;
  logic [             MAX_NSC-1:0][2*2*7*2*SMP_W-1:0] win_data;
  logic [             MAX_NSC-1:0]                    ref_valid;
  logic [             MAX_NSC-1:0][   BEAT_IDX_W-1:0] ref_beat;
  logic [             MAX_NSC-1:0][  NCO_EPOCH_W-1:0] ref_epoch;
  logic [             MAX_NSC-1:0][  2*2*2*SYM_W-1:0] ref_data;
  logic [             MAX_NSC-1:0]                    clear;
  logic                                               iso_win_valid;
  logic [          BEAT_IDX_W-1:0]                    iso_win_beat;
  logic [         NCO_EPOCH_W-1:0]                    iso_win_epoch;
  logic                                               iso_ref_valid;
  logic [          BEAT_IDX_W-1:0]                    iso_ref_beat;
  logic [         NCO_EPOCH_W-1:0]                    iso_ref_epoch;
  logic                                               iso_clear;
  logic                                               iso_win_current;
  logic                                               iso_tap_change;
  logic [$clog2(CAP_LEAD + 1)-1:0]                    read_bank;
  logic [                     0:0]                    read_idx;

  for (genvar m = 0; m < 2; m++) begin : g_cap
    fv_osd_upd_cap #(
        .SLOT_CYCLES(CAP_SC),
        .LEAD       (CAP_LEAD),
        .ISO        (1),
        .MODE       (m),
        .DATA_BITS  (2 * 2 * 7 * 2 * SMP_W)
    ) u_cap (
        .clk          (clk),
        .rst_n        (rst_n),
        .next_valid   (next_valid),
        .next_ctx     (next_ctx),
        .win_valid    (win_valid),
        .win_beat     (m == 0 ? rnd_beat : win_beat),
        .win_epoch    (win_epoch),
        .win_current  (win_current),
        .tap_change   (tap_change),
        .win_data     (win_data),
        .ref_valid    (ref_valid),
        .ref_beat     (ref_beat),
        .ref_epoch    (ref_epoch),
        .ref_data     (ref_data),
        .clear        (clear),
        .iso_win_valid(iso_win_valid),
        .iso_win_beat (iso_win_beat),
        .iso_win_epoch(iso_win_epoch),
        .iso_ref_valid(iso_ref_valid),
        .iso_ref_beat (iso_ref_beat),
        .iso_ref_epoch(iso_ref_epoch),
        .iso_clear    (iso_clear),
        .iso_win_current(iso_win_current),
        .iso_tap_change (iso_tap_change),
        .read_bank    (read_bank),
        .read_idx     (read_idx)
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Beats stay in order on every lane, and references reuse recent beats of
  // their lane so that the isolation miter sees real pairings.
  logic         [MAX_NSC-1:0][BEAT_IDX_W-1:0] next_beat;
  osd_glb_cfg_t                               new_cfg;

  task automatic drive();

    foe_rsp = osd_foe_rsp_t'(rnd());
    for (int c = 0; c < NSC; c++) begin
      if (chance(5)) begin
        ctx_cfg[c] = quick_cfg(chance(990));
      end
      reset_req[c]      = chance(3);
      evt[c]            = osd_lane_evt_t'(rnd());
      rpt[c]            = osd_upd_rpt_t'(rnd());
      rpt[c].slot_done  = chance(100);
      rpt[c].err_energy = '0;
      sync[c]           = osd_sync_t'(rnd());
      hdr_sf_miss[c]    = chance(20);
      hdr_shift[c]      = 2'($urandom());
      sing_done[c]      = chance(50);
      sing_flag[c]      = chance(2);
    end
    if (chance(5)) begin
      iso_ctx_cfg        = osd_ctx_cfg_t'(rnd());
      iso_ctx_cfg.enable = chance(700);
    end
    iso_reset_req   = chance(20);
    iso_evt         = osd_lane_evt_t'(rnd());
    iso_rpt         = osd_upd_rpt_t'(rnd());
    iso_sync        = osd_sync_t'(rnd());
    iso_hdr_sf_miss = chance(50);
    iso_hdr_shift   = 2'($urandom());
    iso_sing_done   = chance(50);
    iso_sing_flag   = chance(500);

    next_valid      = chance(800);
    next_ctx        = CTX_W'($urandom());
    for (int c = 0; c < MAX_NSC; c++) begin
      win_valid[c] = chance(700);
      win_beat[c]  = next_beat[c];
      if (win_valid[c]) begin
        next_beat[c] = next_beat[c] + 1'b1;
      end
      rnd_beat[c]  = next_beat[c] - BEAT_IDX_W'($urandom_range(4));
      win_epoch[c] = NCO_EPOCH_W'(chance(20));
      win_current[c] = chance(900);
      tap_change[c]  = chance(20);
      win_data[c]  = $bits(win_data[c])'(rnd());
      ref_valid[c] = chance(700);
      ref_beat[c]  = next_beat[c] - BEAT_IDX_W'($urandom_range(1, 6));
      ref_epoch[c] = '0;
      ref_data[c]  = $bits(ref_data[c])'(rnd());
      clear[c]     = chance(5);
    end
    iso_win_valid = chance(500);
    iso_win_beat  = BEAT_IDX_W'($urandom_range(8));
    iso_win_epoch = NCO_EPOCH_W'(chance(100));
    iso_ref_valid = chance(500);
    iso_ref_beat  = BEAT_IDX_W'($urandom_range(8));
    iso_ref_epoch = '0;
    iso_clear     = chance(50);
    iso_win_current = chance(500);
    iso_tap_change  = chance(100);
    read_bank     = 2'($urandom_range(CAP_LEAD));
    read_idx      = 1'($urandom());
  endtask

  initial begin
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_fv_iso.vcd");
      $dumpvars(0, tb_fv_iso);
    end
    glb_cfg               = osd_glb_cfg_t'(rnd());
    glb_cfg.backoff_base  = 8'($urandom_range(1, 4));
    glb_cfg.backoff_limit = 4'($urandom_range(3));
    glb_cfg.acq_window    = 16'd200;
    next_beat             = '0;
    ctx_cfg               = '0;
    iso_ctx_cfg           = '0;
    for (int c = 0; c < NSC; c++) begin
      ctx_cfg[c] = quick_cfg(1'b1);
    end
    iso_ctx_cfg.enable = 1'b1;
    drive();
    repeat (3) begin
      @(negedge clk);
      drive();
    end
    rst_n = 1'b1;
    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (n % 50_000 == 49_999) begin
        rst_n = 1'b0;
        @(negedge clk);
        drive();
        rst_n = 1'b1;
      end
      if (n % 1000 == 0) begin
        new_cfg            = osd_glb_cfg_t'(rnd());
        glb_cfg.slot_table = new_cfg.slot_table;
        glb_cfg.cap        = new_cfg.cap;
      end
      drive();
    end
    $display("cycles in TRACK %0d, served slots %0d, clears of the isolated context %0d", n_track,
             n_served, n_iso_clear);
    $display("pairing cycles %0d in the miter and %0d in order", n_iso_pair, n_order_pair);
    if (n_track == 0 || n_served == 0 || n_iso_clear == 0 || n_iso_pair == 0 ||
        n_order_pair == 0) begin
      $fatal(1, "stimulus reached too little");
    end
    $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reached states
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      n_track      <= n_track + 32'(u_ctx_iso.a_ctl[0].state == LOCK_TRACK);
      n_served     <= n_served + 32'(u_ctx_iso.a_sched.now_valid);
      n_iso_clear  <= n_iso_clear + 32'(u_ctx_iso.b_ctl[2].clear);
      n_iso_pair   <= n_iso_pair + 32'(g_cap[0].u_cap.u_a.pair_we != '0);
      n_order_pair <= n_order_pair + 32'(g_cap[1].u_cap.u_a.pair_we != '0);
    end
  end

  // Cycle watchdog
  initial begin
    #(20 * (CYCLES + 1000));
    $fatal(1, "watchdog expired");
  end

endmodule

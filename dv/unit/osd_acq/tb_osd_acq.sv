// =============================================================================
// tb_osd_acq.sv : unit testbench of the shared acquisition unit
// =============================================================================

`ifndef TB_P
`define TB_P 8
`endif
`ifndef TB_NSC
`define TB_NSC 2
`endif

module tb_osd_acq;
  import osd_pkg::*;

  localparam osd_cfg_t CFG = '{nsc: `TB_NSC, p: `TB_P, ntaps: 7, slot_cycles: 16, lead: 4};
  localparam int unsigned NSC = CFG.nsc;
  localparam int unsigned P = CFG.p;
  // Second context of the two-context cases, context 0 itself when NSC is 1
  localparam int unsigned OTHER = NSC - 1;
  localparam int unsigned SF_BEATS = SF_SYMBOLS / P;
  localparam int unsigned MISS_BEATS = SF_BEATS + HDR_SYMBOLS / P + 1;
  localparam int unsigned HDR_LAT = 7;
  localparam int unsigned SING_LAT = 9;
  localparam int unsigned FOE_TAIL = 256 / P + 52;
  localparam int unsigned FOE_BEATS = 2048 / P;
  localparam longint WATCHDOG = 400000;

  `include "osd_types.svh"

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                                     clk;
  logic                                     rst_n;
  osd_glb_cfg_t                             glb_cfg;
  osd_ctx_cfg_t  [NSC-1:0]                  ctx_cfg;
  osd_ctx_ctl_t  [NSC-1:0]                  ctl;
  logic          [NSC-1:0]                  foe_req;
  osd_eq_beat_t  [NSC-1:0]                  eq_beat;
  osd_foe_rsp_t                             foe_rsp;
  osd_cpr_beat_t [NSC-1:0]                  cpr_beat;
  logic          [NSC-1:0][NCO_EPOCH_W-1:0] nco_epoch;
  osd_sync_t     [NSC-1:0]                  sync;
  logic          [NSC-1:0]                  hdr_sf_miss;
  logic          [NSC-1:0][            1:0] hdr_shift;
  osd_upd_rpt_t  [NSC-1:0]                  rpt;
  logic          [NSC-1:0]                  sing_check;
  logic          [NSC-1:0]                  sing_done;
  logic          [NSC-1:0]                  sing_flag;

  osd_acq #(
      .CFG       (CFG),
      .eq_beat_t (osd_eq_beat_t),
      .cpr_beat_t(osd_cpr_beat_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .glb_cfg    (glb_cfg),
      .ctx_cfg    (ctx_cfg),
      .ctl        (ctl),
      .foe_req    (foe_req),
      .eq_beat    (eq_beat),
      .foe_rsp    (foe_rsp),
      .cpr_beat   (cpr_beat),
      .nco_epoch  (nco_epoch),
      .sync       (sync),
      .hdr_sf_miss(hdr_sf_miss),
      .hdr_shift  (hdr_shift),
      .rpt        (rpt),
      .sing_check (sing_check),
      .sing_done  (sing_done),
      .sing_flag  (sing_flag)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle;
  int     errors;

  // ---------------------------------------------------------------------------
  // Reference model, written from the unit document
  // ---------------------------------------------------------------------------
  `include "osd_acq_model.svh"

acq_model model;

  // ---------------------------------------------------------------------------
  // Stimulus state, written at the falling edge
  // ---------------------------------------------------------------------------
  typedef struct {
    int                    mode;       // 0 random, 1 header stream
    int                    pos;        // symbol counter of the stream
    int                    hdr_at;     // stream position of the X header start
    int                    y_delay;    // Y header start minus X header start
    int                    swap;
    int                    rot_x;
    int                    rot_y;
    int                    err_pct;
    int                    err_count;  // first header symbols sent in the opposite quadrant
    int                    epoch;      // nco_epoch tag of the beats
    int                    current;    // beats sent with the lane's current epoch
    logic [BEAT_IDX_W-1:0] beat_idx;
    logic [BEAT_IDX_W-1:0] beat0;
    real                   beat_prob;
  } hdr_stim_t;

  hdr_stim_t hs[NSC];

  typedef struct {
    real freq;       // carrier offset in cycles per symbol
    real phase;
    int  mod16;
    real noise;
    real beat_prob;
  } foe_stim_t;

  foe_stim_t fs[NSC];

  function automatic logic [1:0] rotate_code(input logic [1:0] code, input int rot);
    int a;
    a = model.angle(code);
    a = (a + rot) % 4;
    case (a)
      0: return 2'd0;
      1: return 2'd2;
      2: return 2'd3;
      default: return 2'd1;
    endcase
  endfunction

  function automatic logic [1:0] stream_code(input int c, input int pol, input int pos);
    int rel;
    int start;
    logic [1:0] code;
    // pol 0 is the leaf X signal, 1 the leaf Y signal
    start = hs[c].hdr_at + ((pol == 1) ? hs[c].y_delay : 0);
    rel   = pos - start;
    if (rel >= 0 && rel < 64 && $urandom_range(99) >= hs[c].err_pct) begin
      code = (pol == 0) ? osd_frame_pkg::HDR_X[rel] : osd_frame_pkg::HDR_Y[rel];
      return rotate_code(
          code, ((pol == 0) ? hs[c].rot_x : hs[c].rot_y) + ((rel < hs[c].err_count) ? 2 : 0)
      );
    end
    return 2'($urandom_range(3));
  endfunction

  task automatic drive_cpr(input int c);
    cpr_beat[c] = '0;
    if ($urandom_range(9999) < int'(hs[c].beat_prob * 10000.0)) begin
      cpr_beat[c].valid = 1'b1;
      cpr_beat[c].tag.beat_idx = hs[c].beat_idx;
      cpr_beat[c].tag.nco_epoch = NCO_EPOCH_W'(hs[c].epoch);
      if (NCO_EPOCH_W'(hs[c].epoch) == nco_epoch[c]) hs[c].current++;
      for (int i = 0; i < P; i++) begin
        logic [1:0] leaf_x;
        logic [1:0] leaf_y;
        leaf_x = stream_code(c, 0, hs[c].pos + i);
        leaf_y = stream_code(c, 1, hs[c].pos + i);
        cpr_beat[c].quad_x[i] = hs[c].swap ? leaf_y : leaf_x;
        cpr_beat[c].quad_y[i] = hs[c].swap ? leaf_x : leaf_y;
      end
      hs[c].pos += P;
      hs[c].beat_idx = (hs[c].beat_idx + 1) & BEAT_IDX_W'(SF_BEATS - 1);
    end
  endtask

  function automatic logic signed [SYM_W-1:0] sat_sym(input real value);
    int v;
    v = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (v > 2047) v = 2047;
    if (v < -2048) v = -2048;
    return SYM_W'(v);
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1000000)) + 1.0) / 1000002.0;
    u2 = real'($urandom_range(1000000)) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  task automatic drive_eq(input int c);
    eq_beat[c] = '0;
    if ($urandom_range(9999) < int'(fs[c].beat_prob * 10000.0)) begin
      eq_beat[c].valid = 1'b1;
      for (int i = 0; i < P; i++) begin
        real re;
        real im;
        real cs;
        real sn;
        if (fs[c].mod16 == 2) begin
          re = 0.0;
          im = 0.0;
        end else if (fs[c].mod16 != 0) begin
          re = 128.0 * real'(2 * int'($urandom_range(3)) - 3);
          im = 128.0 * real'(2 * int'($urandom_range(3)) - 3);
        end else begin
          re = $urandom_range(1) ? 384.0 : -384.0;
          im = $urandom_range(1) ? 384.0 : -384.0;
        end
        cs = $cos(6.283185307179586 * fs[c].phase);
        sn = $sin(6.283185307179586 * fs[c].phase);
        eq_beat[c].x[i].re = sat_sym(re * cs - im * sn + fs[c].noise * gauss());
        eq_beat[c].x[i].im = sat_sym(re * sn + im * cs + fs[c].noise * gauss());
        fs[c].phase += fs[c].freq;
        if (fs[c].phase > 1.0) fs[c].phase -= 1.0;
        if (fs[c].phase < 0.0) fs[c].phase += 1.0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop: check outputs of this cycle, then drive and model its inputs
  // ---------------------------------------------------------------------------
  int foe_rsp_seen;
  int sync_seen[NSC];
  int shift_seen[NSC];
  int miss_seen[NSC];
  int sing_seen;
  int sing_flags;
  osd_foe_rsp_t last_rsp;
  int current_hist[$];

  task automatic step();
    for (int c = 0; c < NSC; c++) begin
      drive_cpr(c);
      drive_eq(c);
    end
    current_hist.push_back(hs[0].current);
    if (current_hist.size() > 16) void'(current_hist.pop_front());
    model.step(cycle, glb_cfg, ctl, foe_req, eq_beat, cpr_beat, nco_epoch, rpt, sing_check);
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);
    model.check_outputs(cycle, foe_rsp, sync, hdr_shift, hdr_sf_miss, sing_done, sing_flag);
    if (foe_rsp.valid) begin
      $display("[%0d]   estimator response ctx %0d ok %0d", cycle, foe_rsp.ctx, foe_rsp.ok);
      foe_rsp_seen++;
      last_rsp = foe_rsp;
    end
    for (int c = 0; c < NSC; c++) begin
      if (sync[c].valid) begin
        sync_seen[c]++;
        check_truth(c);
      end
      if (hdr_shift[c] != 0) shift_seen[c]++;
      if (hdr_sf_miss[c]) miss_seen[c]++;
      if (sing_done[c]) sing_seen++;
      if (sing_flag[c]) sing_flags++;
    end
  endtask

  // Sync fields against the header actually sent
  task automatic check_truth(input int c);
    logic [BEAT_IDX_W-1:0] beat;
    beat = BEAT_IDX_W'((int'(hs[c].beat0) + hs[c].hdr_at / P) % SF_BEATS);
    if (sync[c].beat_idx != beat || int'(sync[c].offset) != hs[c].hdr_at % P
        || int'(sync[c].swap) != hs[c].swap || int'(sync[c].quad_x) != hs[c].rot_x
        || int'(sync[c].quad_y) != hs[c].rot_y) begin
      $display("ERROR: ctx %0d sync %p, header sent at beat %0d offset %0d swap %0d quad %0d %0d",
               c, sync[c], beat, hs[c].hdr_at % P, hs[c].swap, hs[c].rot_x, hs[c].rot_y);
      errors++;
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic set_state(input int c, input osd_lock_e state);
    ctl[c].state = state;
  endtask

  task automatic pulse_clear(input int c);
    ctl[c].clear = 1'b1;
    step();
    ctl[c].clear = 1'b0;
  endtask

  task automatic header_case(input int c, input int swap, input int rot_x, input int rot_y,
                             input int y_delay, input int err_pct);
    hs[c].mode      = 1;
    hs[c].pos       = 0;
    hs[c].hdr_at    = 200 + $urandom_range(4 * P - 1) + P * $urandom_range(20);
    hs[c].y_delay   = y_delay;
    hs[c].swap      = swap;
    hs[c].rot_x     = rot_x;
    hs[c].rot_y     = rot_y;
    hs[c].err_pct   = err_pct;
    hs[c].err_count = 0;
    hs[c].beat_idx  = BEAT_IDX_W'($urandom_range(SF_BEATS - 1));
    hs[c].beat0     = hs[c].beat_idx;
    hs[c].beat_prob = 0.977;
  endtask

  // Header threshold cases
  typedef struct {
    int hits;
    int thresh;
    bit found;
  } thresh_case_t;

  thresh_case_t thresh_cases[7] = '{
      '{hits: 48, thresh: 47, found: 1},
      '{hits: 48, thresh: 48, found: 1},
      '{hits: 48, thresh: 64, found: 0},
      '{hits: 47, thresh: 47, found: 1},
      '{hits: 47, thresh: 48, found: 0},
      '{hits: 64, thresh: 64, found: 1},
      '{hits: 63, thresh: 64, found: 0}
  };

  task automatic set_sync_thresh(input int c, input int thresh);
    ctx_cfg[c].sync_thresh = HDR_COUNT_W'(thresh);
    model.sync_thresh[c]   = thresh;
  endtask

  task automatic test_header();
    int expect_sync[NSC];
    $display("[%0d] header search", cycle);
    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < NSC; c++) begin
        header_case(c, $urandom_range(1), $urandom_range(3), $urandom_range(3), 0,
                    (round < 3) ? 0 : 4);
        set_state(c, LOCK_SYNC);
        expect_sync[c] = sync_seen[c] + 1;
      end
      run(2 * (hs[0].hdr_at / P) + 200);
      for (int c = 0; c < NSC; c++) begin
        if (sync_seen[c] != expect_sync[c]) begin
          $display("ERROR: ctx %0d round %0d: %0d syncs, expected %0d", c, round, sync_seen[c],
                   expect_sync[c]);
          errors++;
        end
        set_state(c, LOCK_CMA);
      end
      run(4);
    end

    // Headers one symbol apart, then aligned
    $display("[%0d] header rows one symbol apart", cycle);
    for (int delay = -1; delay <= 1; delay += 2) begin
      int shifts;
      shifts = shift_seen[0];
      header_case(0, $urandom_range(1), $urandom_range(3), $urandom_range(3), delay, 0);
      set_state(0, LOCK_SYNC);
      run(hs[0].hdr_at / P + 120);
      if (shift_seen[0] != shifts + 1 || sync_seen[0] != expect_sync[0]) begin
        $display("ERROR: row delay %0d: %0d shifts, %0d syncs", delay, shift_seen[0] - shifts,
                 sync_seen[0] - expect_sync[0]);
        errors++;
      end
      hs[0].y_delay = 0;
      hs[0].hdr_at  = hs[0].pos + 300;
      run(300 / P + 120);
      if (sync_seen[0] != expect_sync[0] + 1) begin
        $display("ERROR: row delay %0d: no sync after realignment", delay);
        errors++;
      end
      expect_sync[0] = sync_seen[0];
      set_state(0, LOCK_CMA);
      run(4);
    end

    // No header: miss pulses, and a clear in mid-search
    $display("[%0d] header misses", cycle);
    header_case(0, 0, 0, 0, 0, 0);
    header_case(OTHER, 0, 0, 0, 0, 0);
    hs[0].hdr_at = 1 << 30;
    hs[OTHER].hdr_at = 1 << 30;
    set_state(0, LOCK_SYNC);
    set_state(OTHER, LOCK_SYNC);
    run(SF_BEATS + SF_BEATS / 2);
    pulse_clear(OTHER);
    run(SF_BEATS + SF_BEATS / 8);
    if (miss_seen[0] < 2 || miss_seen[OTHER] < 1) begin
      $display("ERROR: misses %0d %0d", miss_seen[0], miss_seen[OTHER]);
      errors++;
    end
    set_state(0, LOCK_CMA);
    set_state(OTHER, LOCK_CMA);
    run(8);

    // Threshold per context: headers with exactly 64, 48 or 47 matches per
    // polarization against thresholds of 47, 48 and 64
    $display("[%0d] header threshold", cycle);
    foreach (thresh_cases[i]) begin
      int syncs;
      set_sync_thresh(0, thresh_cases[i].thresh);
      header_case(0, $urandom_range(1), $urandom_range(3), $urandom_range(3), 0, 0);
      hs[0].err_count = 64 - thresh_cases[i].hits;
      syncs = sync_seen[0];
      set_state(0, LOCK_SYNC);
      run(hs[0].hdr_at / P + 120);
      if ((sync_seen[0] - syncs) != int'(thresh_cases[i].found)) begin
        $display("ERROR: %0d matches, threshold %0d: %0d syncs, expected %0d", thresh_cases[i].hits,
                 thresh_cases[i].thresh, sync_seen[0] - syncs, thresh_cases[i].found);
        errors++;
      end
      set_state(0, LOCK_CMA);
      run(4);
    end
    set_sync_thresh(0, 48);
    test_stale_epoch();
  endtask

  // Beats derotated with an earlier acquisition word carry a header, which
  // must be neither found nor counted toward a miss
  task automatic test_stale_epoch();
    int syncs;
    int misses;
    int stale_at;
    $display("[%0d] header in beats of an earlier word", cycle);
    header_case(0, 1, 2, 1, 0, 0);
    hs[0].epoch = 0;
    nco_epoch[0] = NCO_EPOCH_W'(1);
    syncs = sync_seen[0];
    misses = miss_seen[0];
    set_state(0, LOCK_SYNC);
    run(hs[0].hdr_at / P + 120);
    if (sync_seen[0] != syncs || miss_seen[0] != misses) begin
      $display("ERROR: stale beats gave %0d syncs and %0d misses", sync_seen[0] - syncs,
               miss_seen[0] - misses);
      errors++;
    end
    hs[0].epoch  = 1;
    hs[0].hdr_at = hs[0].pos + 300;
    run(300 / P + 120);
    if (sync_seen[0] != syncs + 1) begin
      $display("ERROR: no sync on beats of the current word");
      errors++;
    end
    set_state(0, LOCK_CMA);
    run(4);

    // A write in mid-search. The miss counts only beats of the new word, and
    // in the second pass the beats still in flight from the old word hold a
    // header, which must not be found.
    for (int with_header = 0; with_header < 2; with_header++) begin
      $display("[%0d] acquisition word written in mid-search, header in flight %0d", cycle,
               with_header);
      header_case(0, 0, 3, 0, 0, 0);
      hs[0].hdr_at = 1 << 30;
      hs[0].epoch = 2 + 2 * with_header;
      nco_epoch[0] = NCO_EPOCH_W'(hs[0].epoch);
      syncs = sync_seen[0];
      misses = miss_seen[0];
      set_state(0, LOCK_SYNC);
      run(SF_BEATS / 2);
      nco_epoch[0] = NCO_EPOCH_W'(hs[0].epoch + 1);
      if (with_header != 0) hs[0].hdr_at = hs[0].pos + 2 * P;
      stale_at = cycle;
      run(64 / P + 60);
      hs[0].epoch   = hs[0].epoch + 1;
      hs[0].current = 0;
      while (miss_seen[0] == misses && cycle < stale_at + 2 * SF_BEATS) step();
      // the pulse comes in the cycle the evaluation of the period's last beat would report
      if (miss_seen[0] != misses + 1 || current_hist[$-(HDR_LAT-1)] != MISS_BEATS ||
          sync_seen[0] != syncs) begin
        $display(
            "ERROR: miss after %0d beats of the new word (%0d misses, %0d syncs), expected %0d",
            current_hist[$-(HDR_LAT-1)], miss_seen[0] - misses, sync_seen[0] - syncs, MISS_BEATS);
        errors++;
      end
      set_state(0, LOCK_CMA);
      run(4);
    end
    hs[0].epoch  = 0;
    nco_epoch[0] = '0;
    test_miss_period();
    test_search_hold();
  endtask

  // A header whose start lies in the last beat position of the first miss
  // period is found without a miss, one beat later gives a miss and then a sync
  task automatic test_miss_period();
    for (int late = 0; late < 2; late++) begin
      int syncs;
      int misses;
      int miss_cycle;
      int sync_cycle;
      $display("[%0d] header at the end of the miss period, one beat late %0d", cycle, late);
      header_case(0, 0, 1, 2, 0, 0);
      hs[0].hdr_at = (SF_BEATS + late) * P + $urandom_range(P - 1);
      syncs = sync_seen[0];
      misses = miss_seen[0];
      miss_cycle = -1;
      sync_cycle = -1;
      set_state(0, LOCK_SYNC);
      while (sync_seen[0] == syncs && cycle < WATCHDOG - 100) begin
        step();
        if (miss_seen[0] != misses && miss_cycle < 0) miss_cycle = int'(cycle);
      end
      sync_cycle = int'(cycle);
      if (sync_seen[0] != syncs + 1 || miss_seen[0] != misses + late ||
          (late != 0 && miss_cycle >= sync_cycle)) begin
        $display("ERROR: header one beat late %0d: %0d syncs, %0d misses (cycles %0d, %0d)", late,
                 sync_seen[0] - syncs, miss_seen[0] - misses, miss_cycle, sync_cycle);
        errors++;
      end
      set_state(0, LOCK_CMA);
      run(4);
    end
  endtask

  // A search hold accepts nothing, drops the evaluation in flight and
  // restarts the search with an empty window when it falls
  task automatic test_search_hold();
    int syncs;
    int misses;
    $display("[%0d] search hold over a header and its evaluation", cycle);
    for (int delay = 0; delay < 2; delay++) begin
      header_case(0, 1, 0, 3, 0, 0);
      syncs  = sync_seen[0];
      misses = miss_seen[0];
      set_state(0, LOCK_SYNC);
      // hold from the beat that completes the header, or HDR_LAT - 2 cycles later
      while ((hs[0].pos < hs[0].hdr_at + 64) && cycle < WATCHDOG - 100) step();
      if (delay != 0) run(HDR_LAT - 2);
      ctl[0].search_hold = 1'b1;
      run(SF_BEATS + SF_BEATS / 2);
      if (sync_seen[0] != syncs || miss_seen[0] != misses) begin
        $display("ERROR: search hold %0d gave %0d syncs and %0d misses", delay,
                 sync_seen[0] - syncs, miss_seen[0] - misses);
        errors++;
      end
      // the window starts empty, so the next header is found only in full
      ctl[0].search_hold = 1'b0;
      hs[0].hdr_at = hs[0].pos + 200;
      run(200 / P + 120);
      if (sync_seen[0] != syncs + 1 || miss_seen[0] != misses) begin
        $display("ERROR: after the hold %0d syncs and %0d misses", sync_seen[0] - syncs,
                 miss_seen[0] - misses);
        errors++;
      end
      set_state(0, LOCK_CMA);
      run(4);
    end

    // a miss period restarts from zero when the hold falls
    $display("[%0d] miss period after a search hold", cycle);
    header_case(0, 0, 0, 0, 0, 0);
    hs[0].hdr_at = 1 << 30;
    misses = miss_seen[0];
    set_state(0, LOCK_SYNC);
    run(SF_BEATS / 2);
    ctl[0].search_hold = 1'b1;
    run(100);
    ctl[0].search_hold = 1'b0;
    hs[0].current = 0;
    while (miss_seen[0] == misses && cycle < WATCHDOG - 100) step();
    if (current_hist[$-(HDR_LAT-1)] != MISS_BEATS) begin
      $display("ERROR: miss after %0d beats from the end of the hold, expected %0d",
               current_hist[$-(HDR_LAT-1)], MISS_BEATS);
      errors++;
    end
    set_state(0, LOCK_CMA);
    run(4);
  endtask


  task automatic foe_case(input int c, input real freq, input int mod16, input real noise);
    fs[c].freq      = freq;
    fs[c].phase     = real'($urandom_range(999)) / 1000.0;
    fs[c].mod16     = mod16;
    fs[c].noise     = noise;
    fs[c].beat_prob = 0.977;
  endtask

  task automatic wait_rsp(input int count, input int limit);
    int guard;
    guard = 0;
    while (foe_rsp_seen < count && guard < limit) begin
      step();
      guard++;
    end
    if (foe_rsp_seen < count) begin
      $display("ERROR: no estimator response after %0d cycles", limit);
      errors++;
    end
  endtask

  task automatic test_foe();
    real freqs[$];
    $display("[%0d] frequency estimator", cycle);
    glb_cfg.foe_limit = 16'd2000;
    glb_cfg.foe_thresh = 16'd2560;
    // Offsets in cycles per symbol, up to the Rs/8 edge
    freqs = '{0.0, 0.0131, -0.047, 0.0993, -0.1105, 0.1249, -0.125, 0.1213};
    foreach (freqs[n]) begin
      real est;
      int  count;
      count = foe_rsp_seen + 1;
      foe_case(0, freqs[n], n % 2, 12.0);
      set_state(0, LOCK_FOE);
      foe_req[0] = 1'b1;
      wait_rsp(count, 3000);
      est = real'($signed(last_rsp.freq)) / 4294967296.0 * 2.0;
      $display("  offset %8.5f estimate %8.5f ok %0d edge %0d", freqs[n], est, last_rsp.ok,
               last_rsp.at_edge);
      if (last_rsp.ok && !(est - freqs[n] < 0.002 && freqs[n] - est < 0.002)
          && !(freqs[n] > 0.12 || freqs[n] < -0.12)) begin
        $display("ERROR: estimate %f far from %f", est, freqs[n]);
        errors++;
      end
      foe_req[0] = 1'b0;
      set_state(0, LOCK_CMA);
      run(3);
    end

    // Noise only, the peak misses the threshold
    $display("[%0d] estimator on noise", cycle);
    foe_case(0, 0.0, 2, 200.0);
    set_state(0, LOCK_CMA);
    foe_req[0] = 1'b1;
    wait_rsp(foe_rsp_seen + 1, 3000);
    if (last_rsp.ok) begin
      $display("ERROR: noise passed the peak threshold");
      errors++;
    end
    foe_req[0] = 1'b0;
    run(3);

    // Dark lane reaches the limit while the other context queues behind it
    $display("[%0d] estimator limit with a dark lane", cycle);
    glb_cfg.foe_limit = 16'd600;
    fs[0].beat_prob   = 0.0;
    if (NSC > 1) foe_case(OTHER, 0.03, 0, 12.0);
    set_state(0, LOCK_FOE);
    set_state(OTHER, LOCK_FOE);
    foe_req[0] = 1'b1;
    step();
    foe_req[OTHER] = 1'b1;
    wait_rsp(foe_rsp_seen + ((NSC > 1) ? 2 : 1), 2000);
    foe_req = '0;
    run(3);

    // Clear in mid-service, the waiting context is served next
    $display("[%0d] clear during service", cycle);
    glb_cfg.foe_limit = 16'd2000;
    foe_case(0, -0.02, 0, 12.0);
    foe_case(OTHER, 0.05, 1, 12.0);
    foe_req[0] = 1'b1;
    foe_req[OTHER] = 1'b1;
    run(150);
    if (!(model.svc_on && model.svc_ctx == 0)) begin
      $display("ERROR: context 0 not in service when cleared");
      errors++;
    end
    pulse_clear(0);
    set_state(0, LOCK_OFF);
    foe_req[0] = 1'b0;
    if (NSC > 1) wait_rsp(foe_rsp_seen + 1, 2000);
    foe_req = '0;
    set_state(0, LOCK_CMA);
    set_state(OTHER, LOCK_CMA);
    run(3);

    // Every context asks in the same cycle, served round-robin from the pointer
    $display("[%0d] simultaneous requests", cycle);
    for (int c = 0; c < NSC; c++) begin
      foe_case(c, 0.01 * real'(c + 1), c % 2, 12.0);
      set_state(c, LOCK_CMA);
    end
    foe_req = '1;
    wait_rsp(foe_rsp_seen + NSC, 1500 * NSC);
    foe_req = '0;
    for (int c = 0; c < NSC; c++) begin
      set_state(c, LOCK_CMA);
    end
    run(3);

    // Clear and request in the same cycle
    $display("[%0d] clear meets request", cycle);
    foe_case(0, 0.01, 0, 12.0);
    ctl[0].clear = 1'b1;
    set_state(0, LOCK_FOE);
    foe_req[0] = 1'b1;
    step();
    ctl[0].clear = 1'b0;
    wait_rsp(foe_rsp_seen + 1, 2000);
    foe_req = '0;
    run(3);

    // FOE_LIMIT written below the age of a running service ends it at once
    for (int n = 0; n < 2; n++) begin
      int write_at;
      $display("[%0d] limit lowered in mid-service", cycle);
      glb_cfg.foe_limit = 16'd2000;
      foe_case(0, 0.02, 0, 12.0);
      set_state(0, LOCK_FOE);
      foe_req[0] = 1'b1;
      run((n == 0) ? 20 : 120);
      if (!(model.svc_on && model.svc_ctx == 0)) begin
        $display("ERROR: context 0 not in service when the limit was lowered");
        errors++;
      end
      glb_cfg.foe_limit = (n == 0) ? 16'd1 : 16'd8;
      write_at = cycle;
      wait_rsp(foe_rsp_seen + 1, 50);
      if (last_rsp.ok || cycle - write_at > 2) begin
        $display("ERROR: lowered limit ended the service after %0d cycles, ok %0d", cycle - write_at,
                 last_rsp.ok);
        errors++;
      end
      foe_req = '0;
      set_state(0, LOCK_CMA);
      run(3);
    end
    glb_cfg.foe_limit = 16'd2000;
  endtask

  // Quadrant turns of the quarter-circle table against the full circle
  task automatic test_twiddle();
    int mismatches;
    $display("[%0d] twiddle table", cycle);
    mismatches = 0;
    for (int e = 0; e < 256; e++) begin
      int                want_re;
      int                want_im;
      osd_acq_pkg::cpx_t got;
      want_re = $rtoi($floor(16384.0 * $cos(6.283185307179586 * e / 256.0) + 0.5));
      want_im = $rtoi($floor(-16384.0 * $sin(6.283185307179586 * e / 256.0) + 0.5));
      got = osd_acq_pkg::twiddle_turn(osd_acq_pkg::twiddle_base(6'(e)), 2'(e >> 6));
      if (int'(got.re) != want_re || int'(got.im) != want_im) begin
        $display("ERROR: twiddle %0d is (%0d, %0d), full table (%0d, %0d)", e, got.re, got.im,
                 want_re, want_im);
        mismatches++;
      end
      got = osd_acq_pkg::twiddle_at(8'(e));
      if (int'(got.re) != want_re || int'(got.im) != want_im) begin
        $display("ERROR: twiddle_at %0d is (%0d, %0d), full table (%0d, %0d)", e, got.re, got.im,
                 want_re, want_im);
        mismatches++;
      end
    end
    errors += mismatches;
  endtask

  // Three-product twiddle product against the document's four-product form,
  // at every table entry with full-scale and random data
  task automatic test_cmul();
    localparam int CORNERS[8] = '{-32768, -32767, -1, 0, 1, 2, 32766, 32767};
    int mismatches;
    $display("[%0d] twiddle products", cycle);
    mismatches = 0;
    for (int e = 0; e < 256; e++) begin
      osd_acq_pkg::cpx_t tw;
      tw = osd_acq_pkg::twiddle_at(8'(e));
      for (int n = 0; n < 64 + 2000; n++) begin
        osd_acq_pkg::cpx_t u;
        osd_acq_pkg::cpx_t got;
        longint            want_re;
        longint            want_im;
        if (n < 64) begin
          u.re = 16'(CORNERS[n/8]);
          u.im = 16'(CORNERS[n%8]);
        end else begin
          u = $urandom;
        end
        want_re = model.sat16((longint'(u.re) * tw.re - longint'(u.im) * tw.im + 8192) >>> 14);
        want_im = model.sat16((longint'(u.re) * tw.im + longint'(u.im) * tw.re + 8192) >>> 14);
        got = osd_acq_pkg::cmul_round(
            osd_acq_pkg::cmul_products(
                u, osd_acq_pkg::data_preadd(u), osd_acq_pkg::twiddle_sums(tw))
        );
        if (longint'(got.re) != want_re || longint'(got.im) != want_im) begin
          if (mismatches < 10) begin
            $display(
                "ERROR: product of (%0d, %0d) and twiddle %0d is (%0d, %0d), expected (%0d, %0d)",
                u.re, u.im, e, got.re, got.im, want_re, want_im);
          end
          mismatches++;
        end
      end
    end
    errors += mismatches;
  endtask

  task automatic test_sing();
    $display("[%0d] singularity check", cycle);
    glb_cfg.sing_thresh = 16'd6554;
    for (int n = 0; n < 400; n++) begin
      int c;
      int scale;
      c = $urandom_range(NSC - 1);
      scale = 1 << $urandom_range(16);
      for (int f = 0; f < 4; f++) begin
        rpt[c].dc[f].re = DC_W'($signed($urandom_range(2 * scale)) - scale);
        rpt[c].dc[f].im = DC_W'($signed($urandom_range(2 * scale)) - scale);
      end
      if (n % 3 == 0) begin
        // Row Y a multiple of row X, singular
        rpt[c].dc[2] = rpt[c].dc[0];
        rpt[c].dc[3] = rpt[c].dc[1];
      end
      sing_check[c] = 1'b1;
      if (n % 50 == 7) ctl[c].clear = 1'b1;
      step();
      sing_check   = '0;
      ctl[c].clear = 1'b0;
      run($urandom_range(3));
    end
    run(20);
    if (sing_flags == 0) begin
      $display("ERROR: no singular case flagged");
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    process::self().srandom(32'd20261);
    model   = new(CFG);
    cycle   = 0;
    errors  = 0;
    glb_cfg = '0;
    ctx_cfg = '0;
    for (int c = 0; c < NSC; c++) ctx_cfg[c].sync_thresh = 7'd48;
    ctl        = '0;
    foe_req    = '0;
    eq_beat    = '0;
    cpr_beat   = '0;
    nco_epoch  = '0;
    rpt        = '0;
    sing_check = '0;
    for (int c = 0; c < NSC; c++) begin
      ctl[c].state = LOCK_OFF;
      hs[c] = '{
          mode: 0,
          pos: 0,
          hdr_at: 1 << 30,
          y_delay: 0,
          swap: 0,
          rot_x: 0,
          rot_y: 0,
          err_pct: 0,
          err_count: 0,
          epoch: 0,
          current: 0,
          beat_idx: '0,
          beat0: '0,
          beat_prob: 0.977
      };
      fs[c] = '{freq: 0.0, phase: 0.0, mod16: 0, noise: 0.0, beat_prob: 0.977};
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_twiddle();
    test_cmul();
    test_header();
    test_sing();
    test_foe();
    run(50);

    errors += model.errors;
    $display("syncs %0d/%0d shifts %0d misses %0d/%0d rsp %0d sing %0d flags %0d checks %0d",
             sync_seen[0], sync_seen[OTHER], shift_seen[0], miss_seen[0], miss_seen[OTHER],
             foe_rsp_seen, sing_seen, sing_flags, model.checks);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// =============================================================================
// tb_osd_mimo.sv : osd_mimo unit testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Stimulus of one cycle
// -----------------------------------------------------------------------------
class mimo_stim #(
    int P     = 8,
    int NTAPS = 11
);
  bit                  valid;
  osd_pkg::osd_tag_t   tag;
  int                  smp_re   [2][2*P];
  int                  smp_im   [2][2*P];
  bit                  load;
  bit                  swap;
  int                  tap_re   [4][NTAPS];
  int                  tap_im   [4][NTAPS];
  bit                  clear;
  bit                  cma_entry;
  osd_pkg::osd_lock_e  state;
  int                  rot_step;
  int                  rot_leak;
  bit                  ref_valid;
  osd_pkg::osd_tag_t   ref_tag;
  int                  ref_re   [2][2];
  int                  ref_im   [2][2];
endclass

// -----------------------------------------------------------------------------
// Expected outputs and references to send
// -----------------------------------------------------------------------------
class mimo_eq_item #(
    int P = 8
);
  longint            due;
  osd_pkg::osd_tag_t tag;
  int                sym_re[2][P];
  int                sym_im[2][P];
endclass

class mimo_win_item #(
    int NTAPS = 11
);
  longint            due;
  osd_pkg::osd_tag_t tag;
  int                win_re[2][2][NTAPS];
  int                win_im[2][2][NTAPS];
endclass

// Equalized picks of a beat, [pick][polarization]
class mimo_pick_item;
  longint            visible;
  osd_pkg::osd_tag_t tag;
  int                out_re[2][2];
  int                out_im[2][2];
endclass

// -----------------------------------------------------------------------------
// Generator
// -----------------------------------------------------------------------------
class mimo_gen #(
    int P     = 8,
    int NTAPS = 11
);
  typedef mimo_stim#(P, NTAPS) stim_t;

  int unsigned        gap_pct;
  int unsigned        load_pct;
  int unsigned        swap_pct;
  int unsigned        clear_per_mil;
  int unsigned        smp_range;
  int unsigned        tap_range;
  int unsigned        beat_idx;
  int unsigned        entry_per_mil;
  int unsigned        state_mode;
  int unsigned        rot_step;
  int unsigned        rot_leak;
  int unsigned        ref_pct;
  int unsigned        ref_noise;
  int unsigned        ref_lag;
  int unsigned        ref_backlog;
  osd_pkg::osd_lock_e state;

  function new();
    gap_pct       = 10;
    load_pct      = 5;
    swap_pct      = 5;
    clear_per_mil = 2;
    smp_range     = 511;
    tap_range     = 2047;
    beat_idx      = 0;
    entry_per_mil = 1;
    state_mode    = 0;
    rot_step      = 4;
    rot_leak      = 8;
    ref_pct       = 100;
    ref_noise     = 100;
    ref_lag       = 30;
    ref_backlog   = 40;
    state         = osd_pkg::LOCK_TRACK;
  endfunction

  function int rand_signed(int unsigned range, int lo, int hi);
    int value;
    value = int'($urandom_range(2 * range)) - int'(range);
    if (value < lo) value = lo;
    if (value > hi) value = hi;
    return value;
  endfunction

  function osd_pkg::osd_lock_e rand_state();
    return osd_pkg::osd_lock_e'($urandom_range(0, 5));
  endfunction

  // Change the character of the traffic from phase to phase
  function void new_phase();
    gap_pct       = $urandom_range(0, 40);
    load_pct      = $urandom_range(1, 30);
    swap_pct      = $urandom_range(1, 30);
    clear_per_mil = $urandom_range(0, 4);
    case ($urandom_range(
        0, 2
    ))
      0: smp_range = 511;
      1: smp_range = 120;
      default: smp_range = 20;
    endcase
    case ($urandom_range(
        0, 2
    ))
      0: tap_range = 2047;
      1: tap_range = 300;
      default: tap_range = 40;
    endcase

    // Rotator traffic
    entry_per_mil = $urandom_range(0, 3);
    state_mode    = $urandom_range(0, 3);
    case (state_mode)
      0: state = osd_pkg::LOCK_TRACK;
      1: state = osd_pkg::LOCK_SYNC;
      2: state = osd_pkg::LOCK_CMA;
      default: state = rand_state();
    endcase
    case ($urandom_range(
        0, 4
    ))
      0: rot_step = 0;
      1: rot_step = $urandom_range(1, 3);
      2: rot_step = $urandom_range(4, 8);
      3: rot_step = $urandom_range(9, 16);
      default: rot_step = $urandom_range(17, 31);
    endcase
    case ($urandom_range(
        0, 3
    ))
      0: rot_leak = 0;
      1: rot_leak = $urandom_range(1, 4);
      2: rot_leak = $urandom_range(5, 14);
      default: rot_leak = $urandom_range(15, 31);
    endcase
    ref_pct = ($urandom_range(0, 3) == 0) ? $urandom_range(30, 99) : 100;
    case ($urandom_range(
        0, 2
    ))
      0: ref_noise = 4095;
      1: ref_noise = 300;
      default: ref_noise = 20;
    endcase
    ref_lag     = $urandom_range(0, 40);
    ref_backlog = $urandom_range(4, 80);
  endfunction

  function stim_t next();
    stim_t stim;
    stim       = new();
    stim.valid = ($urandom_range(0, 99) >= gap_pct);
    stim.tag   = '0;
    if (stim.valid) begin
      stim.tag.beat_idx  = osd_pkg::BEAT_IDX_W'(beat_idx);
      stim.tag.sof       = (beat_idx == 0);
      stim.tag.cfg_epoch = 1'($urandom_range(0, 1));
      stim.tag.nco_epoch = 3'($urandom_range(0, 7));
      stim.tag.framed    = 1'($urandom_range(0, 1));
      stim.tag.track     = 1'($urandom_range(0, 1));
      stim.tag.bank      = 1'($urandom_range(0, 1));
      beat_idx           = (beat_idx + 1) % (osd_pkg::SF_SYMBOLS / P);
    end
    for (int q = 0; q < 2; q++) begin
      for (int i = 0; i < 2 * P; i++) begin
        stim.smp_re[q][i] = rand_signed(smp_range, -512, 511);
        stim.smp_im[q][i] = rand_signed(smp_range, -512, 511);
      end
    end
    stim.load = ($urandom_range(0, 99) < load_pct);
    stim.swap = ($urandom_range(0, 99) < swap_pct);
    if (stim.load) begin
      for (int f = 0; f < 4; f++) begin
        for (int k = 0; k < NTAPS; k++) begin
          stim.tap_re[f][k] = rand_signed(tap_range, -2048, 2047);
          stim.tap_im[f][k] = rand_signed(tap_range, -2048, 2047);
        end
      end
    end
    stim.clear     = ($urandom_range(0, 999) < clear_per_mil);
    stim.cma_entry = ($urandom_range(0, 999) < entry_per_mil);
    if (state_mode == 3 && $urandom_range(0, 99) == 0) state = rand_state();
    stim.state    = state;
    stim.rot_step = rot_step;
    stim.rot_leak = rot_leak;
    stim.ref_valid = 1'b0;
    stim.ref_tag   = '0;
    foreach (stim.ref_re[i, o]) begin
      stim.ref_re[i][o] = 0;
      stim.ref_im[i][o] = 0;
    end
    return stim;
  endfunction

  // A reference for the oldest beat due, with its picks as a base
  function void add_ref(stim_t stim, ref mimo_pick_item pool[$], input longint cycle);
    mimo_pick_item item;
    while (pool.size() > ref_backlog) void'(pool.pop_front());
    if (pool.size() == 0 || pool[0].visible + ref_lag > cycle) return;
    if ($urandom_range(0, 99) >= ref_pct) return;
    item = pool.pop_front();
    if ($urandom_range(0, 19) == 0) return;
    stim.ref_valid = 1'b1;
    stim.ref_tag   = item.tag;
    case ($urandom_range(
        0, 29
    ))
      0: stim.ref_tag.beat_idx = stim.ref_tag.beat_idx ^ osd_pkg::BEAT_IDX_W'(1 << $urandom_range(0, 11));
      1: stim.ref_tag.framed = ~stim.ref_tag.framed;
      2: stim.ref_tag.nco_epoch = stim.ref_tag.nco_epoch + 3'd1;
      default: ;
    endcase
    for (int i = 0; i < 2; i++) begin
      for (int o = 0; o < 2; o++) begin
        stim.ref_re[i][o] = rand_signed(ref_noise, -2048 - item.out_re[i][o], 2047 - item.out_re[i][o]) + item.out_re[i][o];
        stim.ref_im[i][o] = rand_signed(ref_noise, -2048 - item.out_im[i][o], 2047 - item.out_im[i][o]) + item.out_im[i][o];
      end
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reference model, from the osd_mimo unit specification
// -----------------------------------------------------------------------------
// Rotated beat on its way to the butterfly
class mimo_rot_item #(
    int P = 8
);
  longint            enter;
  osd_pkg::osd_tag_t tag;
  int                smp_re[2][2*P];
  int                smp_im[2][2*P];
  int                raw_re[2][3][2];
  int                raw_im[2][3][2];
endclass

// Pairing buffer entry, outputs [pick][polarization], raw samples
// [pick][gradient tap][polarization]
class mimo_entry;
  longint            write;
  int                addr;
  osd_pkg::osd_tag_t tag;
  int                out_re[2][2];
  int                out_im[2][2];
  int                raw_re[2][3][2];
  int                raw_im[2][3][2];
endclass

// Update in flight
class mimo_job;
  longint d;
  longint err_re[2][2];
  longint err_im[2][2];
  longint raw_re[2][3][2];
  longint raw_im[2][3][2];
  longint grad_re[2][2];
  longint grad_im[2][2];
  longint delta_re[2][2];
  longint delta_im[2][2];
endclass

class mimo_model #(
    int P     = 8,
    int NTAPS = 11
);
  typedef mimo_stim#(P, NTAPS) stim_t;
  typedef mimo_eq_item#(P) eq_item_t;
  typedef mimo_win_item#(NTAPS) win_item_t;
  typedef mimo_rot_item#(P) rot_item_t;

  localparam int H = NTAPS - 1;
  localparam int LAT = osd_pkg::MIMO_LAT;
  localparam int ROT_LAT = 2;
  localparam int C = 2 * (NTAPS / 4);
  localparam int T = 3;  // gradient taps C - 1 to C + 1
  localparam int RAW = C + 1;
  localparam int L = (15 + P - 1) / P;
  localparam int Q = (L + osd_pkg::CPR_LAT + 1 <= 32) ? 32 : 64;
  localparam longint ACC_ONE = 64'sd1 <<< 20;
  localparam int ROT_ONE = 4096;

  // Butterfly
  int        hist_re      [2] [H];
  int        hist_im      [2] [H];
  int        bank_re      [2] [4] [NTAPS];
  int        bank_im      [2] [4] [NTAPS];
  bit        active;
  bit        swap_pending;
  bit        loaded;
  bit        s1_valid;
  bit        s1_bank;

  // Rotator
  longint    acc_re       [2] [2];
  longint    acc_im       [2] [2];
  int        rot_re       [2] [2];
  int        rot_im       [2] [2];
  int        raw_hist_re  [2] [RAW];
  int        raw_hist_im  [2] [RAW];
  bit        cfg_taken;
  bit        epoch_last;
  int        step_copy;
  int        leak_copy;
  bit        entry_valid  [Q];
  mimo_entry entry        [Q];

  longint        cycle;
  int            swaps_taken;
  int            saturated;
  int            pairs;
  int            updates;
  int            rot_saturated;
  int            rot_parts;
  eq_item_t      eq_queue     [$];
  win_item_t     win_queue    [$];
  rot_item_t     rot_line     [$];
  mimo_entry     writes       [$];
  mimo_job       jobs         [$];
  mimo_pick_item pool         [$];

  function new();
    reset();
    cycle         = 0;
    swaps_taken   = 0;
    saturated     = 0;
    pairs         = 0;
    updates       = 0;
    rot_saturated = 0;
    rot_parts     = 0;
  endfunction

  function void to_identity();
    foreach (acc_re[q, p]) begin
      acc_re[q][p] = (q == p) ? ACC_ONE : 0;
      acc_im[q][p] = 0;
      rot_re[q][p] = (q == p) ? ROT_ONE : 0;
      rot_im[q][p] = 0;
    end
  endfunction

  // Reset and clear alike
  function void reset();
    foreach (hist_re[q, n]) begin
      hist_re[q][n] = 0;
      hist_im[q][n] = 0;
    end
    foreach (bank_re[b, f, k]) begin
      bank_re[b][f][k] = 0;
      bank_im[b][f][k] = 0;
    end
    active       = 0;
    swap_pending = 0;
    loaded       = 0;
    s1_valid     = 0;
    s1_bank      = 0;
    eq_queue.delete();
    win_queue.delete();

    to_identity();
    foreach (raw_hist_re[q, n]) begin
      raw_hist_re[q][n] = 0;
      raw_hist_im[q][n] = 0;
    end
    cfg_taken  = 0;
    epoch_last = 0;
    step_copy  = 0;
    leak_copy  = 0;
    foreach (entry_valid[a]) entry_valid[a] = 0;
    rot_line.delete();
    writes.delete();
    jobs.delete();
  endfunction

  function bit load_ok();
    return !swap_pending && !(s1_valid && s1_bank != active);
  endfunction

  static function longint sat(longint value, int width);
    longint top;
    top = (64'sd1 <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // floor(n / 2^8) rounded half up, then the 12-bit symbol range
  function int round_sat(longint acc);
    longint quo;
    quo = (acc + 128) >>> 8;
    if (quo > 2047 || quo < -2048) saturated++;
    return int'(sat(quo, 12));
  endfunction

  function int rot_round(longint sum);
    longint quo;
    quo = (sum + 2048) >>> 12;
    rot_parts++;
    if (quo > 511 || quo < -512) rot_saturated++;
    return int'(sat(quo, 10));
  endfunction

  // One cycle, the stimulus is what the unit samples at the end of it
  function void step(stim_t stim);
    bit        accept;
    bit        enter;
    bit        load_acc;
    bit        swap_acc;
    bit        bank_used;
    int        ext_re    [2][H+2*P];
    int        ext_im    [2][H+2*P];
    int        j0;
    longint    acc_next_re[2][2];
    longint    acc_next_im[2][2];
    int        rot_next_re[2][2];
    int        rot_next_im[2][2];
    rot_item_t entering;
    mimo_job   kept      [$];

    cycle = cycle + 1;

    if (stim.clear) begin
      reset();
      return;
    end

    // Pairing read, against the buffer at the start of the cycle
    if (stim.ref_valid) begin
      int  addr;
      bit  collide;
      addr    = int'(stim.ref_tag.beat_idx) % Q;
      collide = 0;
      foreach (writes[w]) begin
        if (writes[w].write == cycle && writes[w].addr == addr) collide = 1;
      end
      if (!collide && entry_valid[addr] && entry[addr].tag.beat_idx == stim.ref_tag.beat_idx
          && entry[addr].tag.framed == stim.ref_tag.framed
          && entry[addr].tag.nco_epoch == stim.ref_tag.nco_epoch) begin
        mimo_job job;
        job   = new();
        job.d = cycle;
        for (int i = 0; i < 2; i++) begin
          for (int o = 0; o < 2; o++) begin
            job.err_re[i][o] = stim.ref_re[i][o] - entry[addr].out_re[i][o];
            job.err_im[i][o] = stim.ref_im[i][o] - entry[addr].out_im[i][o];
          end
        end
        foreach (job.raw_re[i, a, p]) begin
          job.raw_re[i][a][p] = entry[addr].raw_re[i][a][p];
          job.raw_im[i][a][p] = entry[addr].raw_im[i][a][p];
        end
        jobs.push_back(job);
        pairs++;
      end
    end

    // Updates in flight
    foreach (acc_re[q, p]) begin
      acc_next_re[q][p] = acc_re[q][p];
      acc_next_im[q][p] = acc_im[q][p];
    end
    foreach (jobs[n]) begin
      mimo_job job;
      bit      keep;
      job  = jobs[n];
      keep = 1;
      if (job.d + 2 == cycle) begin
        longint eps_re[T][2][2];
        longint eps_im[T][2][2];
        for (int a = 0; a < T; a++) begin
          for (int i = 0; i < 2; i++) begin
            for (int q = 0; q < 2; q++) begin
              longint b_re;
              longint b_im;
              b_re = 0;
              b_im = 0;
              for (int o = 0; o < 2; o++) begin
                longint g_re;
                longint g_im;
                g_re = bank_re[active][2*o+q][C-1+a];
                g_im = bank_im[active][2*o+q][C-1+a];
                b_re += g_re * job.err_re[i][o] + g_im * job.err_im[i][o];
                b_im += g_re * job.err_im[i][o] - g_im * job.err_re[i][o];
              end
              eps_re[a][i][q] = sat((b_re + 128) >>> 8, 16);
              eps_im[a][i][q] = sat((b_im + 128) >>> 8, 16);
            end
          end
        end
        for (int q = 0; q < 2; q++) begin
          for (int p = 0; p < 2; p++) begin
            job.grad_re[q][p] = 0;
            job.grad_im[q][p] = 0;
            for (int a = 0; a < T; a++) begin
              for (int i = 0; i < 2; i++) begin
                job.grad_re[q][p] += eps_re[a][i][q] * job.raw_re[i][a][p]
                    + eps_im[a][i][q] * job.raw_im[i][a][p];
                job.grad_im[q][p] += eps_im[a][i][q] * job.raw_re[i][a][p]
                    - eps_re[a][i][q] * job.raw_im[i][a][p];
              end
            end
          end
        end
      end
      if (job.d + 8 == cycle) begin
        if (step_copy == 0) begin
          keep = 0;
        end else begin
          foreach (job.grad_re[q, p]) begin
            job.delta_re[q][p] = job.grad_re[q][p] >>> step_copy;
            job.delta_im[q][p] = job.grad_im[q][p] >>> step_copy;
          end
        end
      end
      if (job.d + 9 == cycle) begin
        keep = 0;
        if (stim.state == osd_pkg::LOCK_SYNC || stim.state == osd_pkg::LOCK_TRACK) begin
          foreach (acc_re[q, p]) begin
            longint lk_re;
            longint lk_im;
            lk_re = (leak_copy == 0) ? 0 : ((acc_re[q][p] - ((q == p) ? ACC_ONE : 0)) >>> leak_copy);
            lk_im = (leak_copy == 0) ? 0 : (acc_im[q][p] >>> leak_copy);
            acc_next_re[q][p] = sat(acc_re[q][p] + job.delta_re[q][p] - lk_re, 22);
            acc_next_im[q][p] = sat(acc_im[q][p] + job.delta_im[q][p] - lk_im, 22);
          end
          updates++;
        end
      end
      if (keep) kept.push_back(job);
    end
    jobs = kept;

    // R follows the accumulators of the start of the cycle
    foreach (rot_re[q, p]) begin
      rot_next_re[q][p] = int'(sat((acc_re[q][p] + 128) >>> 8, 14));
      rot_next_im[q][p] = int'(sat((acc_im[q][p] + 128) >>> 8, 14));
    end

    // Pairing buffer writes at the end of the cycle
    while (writes.size() > 0 && writes[0].write == cycle) begin
      mimo_entry w;
      w                   = writes.pop_front();
      entry[w.addr]       = w;
      entry_valid[w.addr] = 1;
    end

    // Rotator: the beat accepted now uses R of this cycle
    accept = stim.valid;
    if (accept) begin
      rot_item_t item;
      int        raw_ext_re[2][RAW+2*P];
      int        raw_ext_im[2][RAW+2*P];
      int        jr;
      item       = new();
      item.enter = cycle + ROT_LAT;
      item.tag   = stim.tag;
      for (int i = 0; i < 2 * P; i++) begin
        for (int q = 0; q < 2; q++) begin
          longint s_re;
          longint s_im;
          s_re = 0;
          s_im = 0;
          for (int p = 0; p < 2; p++) begin
            s_re += longint'(rot_re[q][p]) * stim.smp_re[p][i] - longint'(rot_im[q][p]) * stim.smp_im[p][i];
            s_im += longint'(rot_re[q][p]) * stim.smp_im[p][i] + longint'(rot_im[q][p]) * stim.smp_re[p][i];
          end
          item.smp_re[q][i] = rot_round(s_re);
          item.smp_im[q][i] = rot_round(s_im);
        end
      end
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < RAW; n++) begin
          raw_ext_re[p][n] = raw_hist_re[p][n];
          raw_ext_im[p][n] = raw_hist_im[p][n];
        end
        for (int i = 0; i < 2 * P; i++) begin
          raw_ext_re[p][RAW+i] = stim.smp_re[p][i];
          raw_ext_im[p][RAW+i] = stim.smp_im[p][i];
        end
      end
      jr = int'(stim.tag.beat_idx) % (P / 2);
      // sample 2j - (C - 1 + a) under gradient tap a
      for (int i = 0; i < 2; i++) begin
        for (int a = 0; a < T; a++) begin
          for (int p = 0; p < 2; p++) begin
            item.raw_re[i][a][p] = raw_ext_re[p][RAW+2*(jr+i*(P/2))-(C-1+a)];
            item.raw_im[i][a][p] = raw_ext_im[p][RAW+2*(jr+i*(P/2))-(C-1+a)];
          end
        end
      end
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < RAW; n++) begin
          raw_hist_re[p][n] = raw_ext_re[p][2*P+n];
          raw_hist_im[p][n] = raw_ext_im[p][2*P+n];
        end
      end
      if (!cfg_taken || stim.tag.sof || stim.tag.cfg_epoch != epoch_last) begin
        step_copy = stim.rot_step;
        leak_copy = stim.rot_leak;
      end
      cfg_taken  = 1;
      epoch_last = stim.tag.cfg_epoch;
      rot_line.push_back(item);
    end

    // Accumulators and R at the end of the cycle
    acc_re = acc_next_re;
    acc_im = acc_next_im;
    rot_re = rot_next_re;
    rot_im = rot_next_im;
    if (stim.cma_entry) to_identity();

    // Butterfly: the beat that enters now
    enter = 0;
    if (rot_line.size() > 0 && rot_line[0].enter == cycle) begin
      entering = rot_line.pop_front();
      enter    = 1;
    end
    load_acc  = stim.load && load_ok();
    swap_acc  = stim.swap && (loaded || load_acc) && !swap_pending;
    bank_used = active;

    if (enter) begin
      eq_item_t      eq_item;
      win_item_t     win_item;
      mimo_entry     w;
      mimo_pick_item pick;

      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < H; n++) begin
          ext_re[q][n] = hist_re[q][n];
          ext_im[q][n] = hist_im[q][n];
        end
        for (int i = 0; i < 2 * P; i++) begin
          ext_re[q][H+i] = entering.smp_re[q][i];
          ext_im[q][H+i] = entering.smp_im[q][i];
        end
      end

      // Equalized symbols, taps as they are at the end of this cycle
      eq_item          = new();
      eq_item.due      = cycle + LAT - 1;
      eq_item.tag      = entering.tag;
      eq_item.tag.bank = bank_used;
      for (int o = 0; o < 2; o++) begin
        for (int j = 0; j < P; j++) begin
          longint acc_re_sum;
          longint acc_im_sum;
          acc_re_sum = 0;
          acc_im_sum = 0;
          for (int q = 0; q < 2; q++) begin
            for (int k = 0; k < NTAPS; k++) begin
              longint a;
              longint b;
              longint c;
              longint d;
              a = ext_re[q][H+2*j-k];
              b = ext_im[q][H+2*j-k];
              c = bank_re[bank_used][2*o+q][k];
              d = bank_im[bank_used][2*o+q][k];
              acc_re_sum += a * c - b * d;
              acc_im_sum += a * d + b * c;
            end
          end
          eq_item.sym_re[o][j] = round_sat(acc_re_sum);
          eq_item.sym_im[o][j] = round_sat(acc_im_sum);
        end
      end
      eq_queue.push_back(eq_item);

      // Engine windows
      win_item          = new();
      win_item.due      = cycle;
      win_item.tag      = entering.tag;
      win_item.tag.bank = bank_used;
      j0                = int'(entering.tag.beat_idx) % (P / 2);
      for (int pick_idx = 0; pick_idx < 2; pick_idx++) begin
        int j;
        j = j0 + pick_idx * (P / 2);
        for (int q = 0; q < 2; q++) begin
          for (int k = 0; k < NTAPS; k++) begin
            win_item.win_re[pick_idx][q][k] = ext_re[q][H+2*j-k];
            win_item.win_im[pick_idx][q][k] = ext_im[q][H+2*j-k];
          end
        end
      end
      win_queue.push_back(win_item);

      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < H; n++) begin
          hist_re[q][n] = ext_re[q][2*P+n];
          hist_im[q][n] = ext_im[q][2*P+n];
        end
      end

      // Pairing buffer entry, written when the beat is on eq_beat
      w         = new();
      w.write   = cycle + LAT;
      w.addr    = int'(entering.tag.beat_idx) % Q;
      w.tag     = entering.tag;
      pick      = new();
      pick.visible = cycle + LAT;
      pick.tag  = eq_item.tag;
      for (int i = 0; i < 2; i++) begin
        for (int o = 0; o < 2; o++) begin
          w.out_re[i][o] = eq_item.sym_re[o][j0+i*(P/2)];
          w.out_im[i][o] = eq_item.sym_im[o][j0+i*(P/2)];
          pick.out_re[i][o] = w.out_re[i][o];
          pick.out_im[i][o] = w.out_im[i][o];
        end
      end
      w.raw_re = entering.raw_re;
      w.raw_im = entering.raw_im;
      writes.push_back(w);
      pool.push_back(pick);
    end

    // A beat that enters now reads the taps in the next cycle, so a load in
    // this cycle lands before it only for the bank it does not use
    if (load_acc) begin
      for (int f = 0; f < 4; f++) begin
        for (int k = 0; k < NTAPS; k++) begin
          bank_re[!active][f][k] = stim.tap_re[f][k];
          bank_im[!active][f][k] = stim.tap_im[f][k];
        end
      end
      loaded = 1;
    end
    if (swap_acc) begin
      swaps_taken++;
      active       = !active;
      swap_pending = 1;
      loaded       = 0;
    end else if (enter) begin
      swap_pending = 0;
    end

    s1_valid = enter;
    s1_bank  = bank_used;
  endfunction
endclass

// -----------------------------------------------------------------------------
// One configuration: DUT, driver, monitor and scoreboard
// -----------------------------------------------------------------------------
module mimo_bench
  import osd_pkg::*;
#(
    parameter osd_cfg_t    CFG    = OSD_CFG_DEFAULT,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SEED   = 1
) (
    input  logic clk,
    output logic done
);

  `include "osd_types.svh"

  localparam int P = int'(CFG.p);
  localparam int NTAPS = int'(CFG.ntaps);

  typedef mimo_stim#(P, NTAPS) stim_t;
  typedef mimo_gen#(P, NTAPS) gen_t;
  typedef mimo_model#(P, NTAPS) model_t;
  typedef mimo_eq_item#(P) eq_item_t;
  typedef mimo_win_item#(NTAPS) win_item_t;

  logic          rst_n;
  osd_ctx_cfg_t  ctx_cfg;
  osd_ctx_ctl_t  ctl;
  osd_dd_ref_t   dd_ref;
  osd_tr_beat_t  tr_beat;
  osd_eq_beat_t  eq_beat;
  osd_win_t      win;
  osd_bank_req_t bank_req;
  osd_bank_rsp_t bank_rsp;

  osd_mimo #(
      .CFG       (CFG),
      .tr_beat_t (osd_tr_beat_t),
      .eq_beat_t (osd_eq_beat_t),
      .win_t     (osd_win_t),
      .dd_ref_t  (osd_dd_ref_t),
      .bank_req_t(osd_bank_req_t),
      .bank_rsp_t(osd_bank_rsp_t)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx_cfg (ctx_cfg),
      .ctl     (ctl),
      .tr_beat (tr_beat),
      .eq_beat (eq_beat),
      .dd_ref  (dd_ref),
      .win     (win),
      .bank_req(bank_req),
      .bank_rsp(bank_rsp)
  );

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic drive(stim_t stim);
    ctl              = '0;
    ctl.clear        = stim.clear;
    ctl.cma_entry    = stim.cma_entry;
    ctl.state        = stim.state;
    ctx_cfg          = '0;
    ctx_cfg.rot_step = 5'(stim.rot_step);
    ctx_cfg.rot_leak = 5'(stim.rot_leak);
    dd_ref           = '0;
    dd_ref.valid     = stim.ref_valid;
    dd_ref.tag       = stim.ref_tag;
    for (int i = 0; i < 2; i++) begin
      for (int o = 0; o < 2; o++) begin
        dd_ref.ref_rot[i][o].re = SYM_W'(stim.ref_re[i][o]);
        dd_ref.ref_rot[i][o].im = SYM_W'(stim.ref_im[i][o]);
      end
    end
    tr_beat.valid = stim.valid;
    tr_beat.tag   = stim.tag;
    for (int i = 0; i < 2 * P; i++) begin
      tr_beat.x[i].re = SMP_W'(stim.smp_re[0][i]);
      tr_beat.x[i].im = SMP_W'(stim.smp_im[0][i]);
      tr_beat.y[i].re = SMP_W'(stim.smp_re[1][i]);
      tr_beat.y[i].im = SMP_W'(stim.smp_im[1][i]);
    end
    bank_req.load = stim.load;
    bank_req.swap = stim.swap;
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < NTAPS; k++) begin
        bank_req.taps[f][k].re = TAP_W'(stim.tap_re[f][k]);
        bank_req.taps[f][k].im = TAP_W'(stim.tap_im[f][k]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitor and scoreboard
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned eq_checked;
  int unsigned win_checked;
  int unsigned loads_refused;
  int unsigned swaps_seen;
  int unsigned clears;
  int unsigned resets;
  int unsigned refs_sent;
  int unsigned entries;
  int unsigned off_identity;

  function automatic void fail(string what);
    errors++;
    if (errors < 10) begin
      $display("[%m] %t mismatch: %s", $time, what);
    end
  endfunction

  task automatic check(model_t model);
    // Rotator in use
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        int rot_re;
        int rot_im;
        rot_re = int'(u_dut.u_rot_upd.rot_q[q][p].re);
        rot_im = int'(u_dut.u_rot_upd.rot_q[q][p].im);
        if (rot_re != model.rot_re[q][p] || rot_im != model.rot_im[q][p]) begin
          fail($sformatf(
               "R[%0d][%0d] %0d,%0d expected %0d,%0d",
               q,
               p,
               rot_re,
               rot_im,
               model.rot_re[q][p],
               model.rot_im[q][p]
               ));
        end
      end
    end

    // Bank response
    if (bank_rsp.active !== model.active || bank_rsp.swap_pending !== model.swap_pending
        || bank_rsp.load_ok !== model.load_ok()) begin
      fail($sformatf(
           "bank_rsp %b%b%b expected %b%b%b",
           bank_rsp.active,
           bank_rsp.swap_pending,
           bank_rsp.load_ok,
           model.active,
           model.swap_pending,
           model.load_ok()
           ));
    end

    // Equalized beat
    if (model.eq_queue.size() > 0 && model.eq_queue[0].due == model.cycle) begin
      eq_item_t item;
      item = model.eq_queue.pop_front();
      if (eq_beat.valid !== 1'b1) begin
        fail("eq_beat missing");
      end else begin
        if (eq_beat.tag !== item.tag) fail("eq_beat tag");
        for (int j = 0; j < P; j++) begin
          if (int'(eq_beat.x[j].re) != item.sym_re[0][j] || int'(eq_beat.x[j].im) != item.sym_im[0][j]
              || int'(eq_beat.y[j].re) != item.sym_re[1][j]
              || int'(eq_beat.y[j].im) != item.sym_im[1][j]) begin
            fail($sformatf(
                 "eq symbol %0d: x %0d,%0d y %0d,%0d expected x %0d,%0d y %0d,%0d",
                 j,
                 eq_beat.x[j].re,
                 eq_beat.x[j].im,
                 eq_beat.y[j].re,
                 eq_beat.y[j].im,
                 item.sym_re[0][j],
                 item.sym_im[0][j],
                 item.sym_re[1][j],
                 item.sym_im[1][j]
                 ));
          end
        end
        eq_checked++;
      end
    end else if (eq_beat.valid !== 1'b0) begin
      fail("unexpected eq_beat");
    end

    // Engine windows
    if (model.win_queue.size() > 0 && model.win_queue[0].due == model.cycle) begin
      win_item_t item;
      item = model.win_queue.pop_front();
      if (win.valid !== 1'b1) begin
        fail("win missing");
      end else begin
        if (win.tag !== item.tag)
          fail($sformatf("win tag %p expected %p cycle %0d", win.tag, item.tag, model.cycle));
        for (int pick = 0; pick < 2; pick++) begin
          for (int q = 0; q < 2; q++) begin
            for (int k = 0; k < NTAPS; k++) begin
              if (int'(win.win[pick][q][k].re) != item.win_re[pick][q][k]
                  || int'(win.win[pick][q][k].im) != item.win_im[pick][q][k]) begin
                fail($sformatf("win pick %0d pol %0d tap %0d", pick, q, k));
              end
            end
          end
        end
        win_checked++;
      end
    end else if (win.valid !== 1'b0) begin
      fail("unexpected win");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    gen_t   gen;
    model_t model;
    stim_t  stim;
    stim_t  idle;

    process::self().srandom(SEED);
    gen           = new();
    model         = new();
    idle          = new();
    done          = 1'b0;
    errors        = 0;
    eq_checked    = 0;
    win_checked   = 0;
    loads_refused = 0;
    swaps_seen    = 0;
    clears        = 0;
    resets        = 0;
    refs_sent     = 0;
    entries       = 0;
    off_identity  = 0;

    rst_n         = 1'b0;
    drive(idle);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned t = 0; t < CYCLES; t++) begin
      @(negedge clk);

      // Reset in mid-traffic, the first cycle after it carries traffic
      if (t % 997 == 500 && $urandom_range(0, 1) == 1) begin
        rst_n = 1'b0;
        resets++;
        model.reset();
        #1;
        if (eq_beat.valid !== 1'b0 || win.valid !== 1'b0 || bank_rsp.active !== 1'b0) begin
          fail("outputs during reset");
        end
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end

      if (t % 1000 == 0) gen.new_phase();

      check(model);
      stim = gen.next();
      gen.add_ref(stim, model.pool, model.cycle + 1);
      if (stim.load && !bank_rsp.load_ok) loads_refused++;
      if (stim.swap && bank_rsp.swap_pending) swaps_seen++;
      if (stim.clear) clears++;
      if (stim.ref_valid) refs_sent++;
      if (stim.cma_entry) entries++;
      if (model.rot_re[0][0] != 4096 || model.rot_im[0][1] != 0) off_identity++;
      drive(stim);
      model.step(stim);
    end

    // Drain
    for (int t = 0; t < 16; t++) begin
      @(negedge clk);
      check(model);
      drive(idle);
      model.step(idle);
    end

    $display(
        "[%m] P=%0d NTAPS=%0d: %0d beats and %0d windows checked, %0d swaps taken, %0d loads at forbidden times, %0d swaps while pending, %0d of %0d parts saturated, %0d clears, %0d resets, %0d errors",
        P, NTAPS, eq_checked, win_checked, model.swaps_taken, loads_refused, swaps_seen,
        model.saturated, eq_checked * 4 * P, clears, resets, errors);
    $display(
        "[%m] P=%0d NTAPS=%0d: rotator %0d references sent, %0d paired, %0d updates made, %0d entries to CMA, %0d of %0d rotated parts saturated, %0d cycles with R off identity",
        P, NTAPS, refs_sent, model.pairs, model.updates, entries, model.rot_saturated,
        model.rot_parts, off_identity);
    if (errors != 0 || eq_checked < CYCLES / 4 || loads_refused == 0 || clears == 0
        || resets == 0 || model.swaps_taken == 0 || swaps_seen == 0 || model.updates == 0
        || refs_sent == model.pairs || entries == 0 || model.rot_saturated == 0
        || off_identity == 0) begin
      $fatal(1, "[%m] failed");
    end
    done = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top: three configurations side by side
// -----------------------------------------------------------------------------
module tb_osd_mimo;
  import osd_pkg::*;

  localparam osd_cfg_t CFG_SMALL = '{nsc: 1, p: 2, ntaps: 7, slot_cycles: 16, lead: 4};
  localparam osd_cfg_t CFG_WIDE = '{nsc: 1, p: 4, ntaps: 21, slot_cycles: 16, lead: 4};

  logic       clk;
  logic [2:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  mimo_bench #(
      .CFG   (OSD_CFG_DEFAULT),
      .CYCLES(20000),
      .SEED  (11)
  ) u_default (
      .clk (clk),
      .done(done[0])
  );

  mimo_bench #(
      .CFG   (CFG_SMALL),
      .CYCLES(20000),
      .SEED  (22)
  ) u_small (
      .clk (clk),
      .done(done[1])
  );

  mimo_bench #(
      .CFG   (CFG_WIDE),
      .CYCLES(20000),
      .SEED  (33)
  ) u_wide (
      .clk (clk),
      .done(done[2])
  );

  initial begin
    fork
      begin
        wait (&done);
        $display("TEST PASSED");
        $finish;
      end
      begin
        #1000000;
        $fatal(1, "tb_osd_mimo: watchdog timeout");
      end
    join_any
  end

endmodule

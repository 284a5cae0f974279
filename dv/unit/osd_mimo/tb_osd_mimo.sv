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
  bit                valid;
  osd_pkg::osd_tag_t tag;
  int                smp_re[2][  2*P];
  int                smp_im[2][  2*P];
  bit                load;
  bit                swap;
  int                tap_re[4][NTAPS];
  int                tap_im[4][NTAPS];
  bit                clear;
endclass

// -----------------------------------------------------------------------------
// Expected outputs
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

// -----------------------------------------------------------------------------
// Generator
// -----------------------------------------------------------------------------
class mimo_gen #(
    int P     = 8,
    int NTAPS = 11
);
  typedef mimo_stim#(P, NTAPS) stim_t;

  int unsigned gap_pct;
  int unsigned load_pct;
  int unsigned swap_pct;
  int unsigned clear_per_mil;
  int unsigned smp_range;
  int unsigned tap_range;
  int unsigned beat_idx;

  function new();
    gap_pct       = 10;
    load_pct      = 5;
    swap_pct      = 5;
    clear_per_mil = 2;
    smp_range     = 511;
    tap_range     = 2047;
    beat_idx      = 0;
  endfunction

  function int rand_signed(int unsigned range, int lo, int hi);
    int value;
    value = int'($urandom_range(2 * range)) - int'(range);
    if (value < lo) value = lo;
    if (value > hi) value = hi;
    return value;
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
    stim.clear = ($urandom_range(0, 999) < clear_per_mil);
    return stim;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reference model, from the osd_mimo unit specification
// -----------------------------------------------------------------------------
class mimo_model #(
    int P     = 8,
    int NTAPS = 11
);
  typedef mimo_stim#(P, NTAPS) stim_t;
  typedef mimo_eq_item#(P) eq_item_t;
  typedef mimo_win_item#(NTAPS) win_item_t;

  localparam int H = NTAPS - 1;
  localparam int LAT = osd_pkg::MIMO_LAT;

  int        hist_re      [2] [H];
  int        hist_im      [2] [H];
  int        bank_re      [2] [4] [NTAPS];
  int        bank_im      [2] [4] [NTAPS];
  bit        active;
  bit        swap_pending;
  bit        loaded;
  bit        s1_valid;
  bit        s1_bank;
  longint    cycle;
  int        swaps_taken;
  int        saturated;
  eq_item_t  eq_queue     [$];
  win_item_t win_queue    [$];

  function new();
    reset();
    cycle       = 0;
    swaps_taken = 0;
    saturated   = 0;
  endfunction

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
  endfunction

  function bit load_ok();
    return !swap_pending && !(s1_valid && s1_bank != active);
  endfunction

  // floor(n / 2^8) rounded half up, then the 12-bit symbol range
  function int round_sat(longint acc);
    longint num;
    longint quo;
    num = acc + 128;
    quo = num / 256;
    if (num % 256 != 0 && num < 0) quo = quo - 1;
    if (quo > 2047 || quo < -2048) saturated++;
    if (quo > 2047) quo = 2047;
    if (quo < -2048) quo = -2048;
    return int'(quo);
  endfunction

  // One cycle, the stimulus is what the unit samples at the end of it
  function void step(stim_t stim);
    bit accept;
    bit load_acc;
    bit swap_acc;
    bit bank_used;
    int ext_re    [2][H+2*P];
    int ext_im    [2][H+2*P];
    int j0;

    cycle = cycle + 1;

    if (stim.clear) begin
      reset();
      return;
    end

    accept    = stim.valid;
    load_acc  = stim.load && load_ok();
    swap_acc  = stim.swap && (loaded || load_acc) && !swap_pending;
    bank_used = active;

    if (accept) begin
      eq_item_t  eq_item;
      win_item_t win_item;

      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < H; n++) begin
          ext_re[q][n] = hist_re[q][n];
          ext_im[q][n] = hist_im[q][n];
        end
        for (int i = 0; i < 2 * P; i++) begin
          ext_re[q][H+i] = stim.smp_re[q][i];
          ext_im[q][H+i] = stim.smp_im[q][i];
        end
      end

      // Equalized symbols, taps as they are at the end of this cycle
      eq_item          = new();
      eq_item.due      = cycle + LAT - 1;
      eq_item.tag      = stim.tag;
      eq_item.tag.bank = bank_used;
      for (int o = 0; o < 2; o++) begin
        for (int j = 0; j < P; j++) begin
          longint acc_re;
          longint acc_im;
          acc_re = 0;
          acc_im = 0;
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
              acc_re += a * c - b * d;
              acc_im += a * d + b * c;
            end
          end
          eq_item.sym_re[o][j] = round_sat(acc_re);
          eq_item.sym_im[o][j] = round_sat(acc_im);
        end
      end
      eq_queue.push_back(eq_item);

      // Engine windows
      win_item          = new();
      win_item.due      = cycle;
      win_item.tag      = stim.tag;
      win_item.tag.bank = bank_used;
      j0                = int'(stim.tag.beat_idx) % (P / 2);
      for (int pick = 0; pick < 2; pick++) begin
        int j;
        j = j0 + pick * (P / 2);
        for (int q = 0; q < 2; q++) begin
          for (int k = 0; k < NTAPS; k++) begin
            win_item.win_re[pick][q][k] = ext_re[q][H+2*j-k];
            win_item.win_im[pick][q][k] = ext_im[q][H+2*j-k];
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
    end

    // A beat accepted now reads the taps in the next cycle, so a load in this
    // cycle lands before it only for the bank it does not use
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
    end else if (accept) begin
      swap_pending = 0;
    end

    s1_valid = accept;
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
  osd_ctx_ctl_t  ctl;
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
      .bank_req_t(osd_bank_req_t),
      .bank_rsp_t(osd_bank_rsp_t)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctl     (ctl),
      .tr_beat (tr_beat),
      .eq_beat (eq_beat),
      .win     (win),
      .bank_req(bank_req),
      .bank_rsp(bank_rsp)
  );

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic drive(stim_t stim);
    ctl           = '0;
    ctl.clear     = stim.clear;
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

  function automatic void fail(string what);
    errors++;
    if (errors < 10) begin
      $display("[%m] %t mismatch: %s", $time, what);
    end
  endfunction

  task automatic check(model_t model);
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
      if (stim.load && !bank_rsp.load_ok) loads_refused++;
      if (stim.swap && bank_rsp.swap_pending) swaps_seen++;
      if (stim.clear) clears++;
      drive(stim);
      model.step(stim);
    end

    // Drain
    for (int t = 0; t < 12; t++) begin
      @(negedge clk);
      check(model);
      drive(idle);
      model.step(idle);
    end

    $display(
        "[%m] P=%0d NTAPS=%0d: %0d beats and %0d windows checked, %0d swaps taken, %0d loads at forbidden times, %0d swaps while pending, %0d of %0d parts saturated, %0d clears, %0d resets, %0d errors",
        P, NTAPS, eq_checked, win_checked, model.swaps_taken, loads_refused, swaps_seen,
        model.saturated, eq_checked * 4 * P, clears, resets, errors);
    if (errors != 0 || eq_checked < CYCLES / 4 || loads_refused == 0 || clears == 0
        || resets == 0 || model.swaps_taken == 0 || swaps_seen == 0) begin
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

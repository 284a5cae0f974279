// =============================================================================
// tb_osd_ctx.sv : scheduler and lock state machine unit test
// =============================================================================

import osd_pkg::*;

// -----------------------------------------------------------------------------
// Scheduler reference model
// -----------------------------------------------------------------------------
class osd_ctx_sched_model #(
    int unsigned NSC  = 4,
    int unsigned SC   = 16,
    int unsigned LEAD = 4
);

  typedef struct {
    bit          valid;
    bit          reserved;
    bit          cleared;
    int unsigned owner;
  } pend_t;

  int unsigned slot;
  int unsigned cyc;
  bit          tbl_reserved     [ 16];
  int unsigned tbl_ctx          [ 16];
  int unsigned cap              [NSC];
  int unsigned spare            [NSC];
  int unsigned ptr;
  pend_t       pend             [ 16];

  // expected outputs of the current cycle
  osd_sched_t  exp_sched;
  bit          exp_take;
  bit          exp_tick;

  // statistics
  int unsigned n_reserved;
  int unsigned n_spare;
  int unsigned n_idle_decisions;
  int unsigned n_killed;
  int unsigned n_recheck_idle;

  function new();
    slot = 0;
    cyc  = 0;
    ptr  = 0;
    for (int s = 0; s < 16; s++) begin
      tbl_reserved[s] = (s % 8) < NSC;
      tbl_ctx[s]      = s % 8;
      pend[s]         = '{default: 0};
    end
    for (int c = 0; c < NSC; c++) begin
      cap[c]   = 8;
      spare[c] = 0;
    end
  endfunction

  static function bit acquiring(osd_lock_e st);
    return st inside {LOCK_CMA, LOCK_FOE, LOCK_SYNC};
  endfunction

  static function bit served(osd_lock_e st);
    return st inside {LOCK_CMA, LOCK_FOE, LOCK_SYNC, LOCK_TRACK};
  endfunction

  // One cycle: expected outputs from the state and inputs, then the update
  function void step(osd_lock_e state[NSC], bit clear[NSC], osd_glb_cfg_t glb);
    int unsigned n;
    bit          res;
    int unsigned rctx;
    int unsigned use_cap  [NSC];
    int unsigned use_spare[NSC];
    bit          dvalid;
    int unsigned dctx;
    bit          zero;

    exp_sched = '0;
    exp_take  = (cyc == SC - 1) && (slot == 15 - LEAD);
    exp_tick  = (cyc == 0) && (slot == 0);

    if (cyc == 0) begin
      n    = (slot + LEAD) % 16;
      zero = (n == 0);
      res  = tbl_reserved[n];
      rctx = tbl_ctx[n];
      foreach (use_cap[c]) begin
        use_cap[c]   = cap[c];
        use_spare[c] = spare[c];
      end
      if (zero) begin
        res  = glb.slot_table[0].reserved;
        rctx = glb.slot_table[0].ctx;
        foreach (use_cap[c]) begin
          use_cap[c]   = glb.cap[c];
          use_spare[c] = 0;
        end
      end
      dvalid = 0;
      dctx   = 0;
      if (res) begin
        dvalid = (rctx < NSC) && served(state[rctx]);
        dctx   = dvalid ? rctx : 0;
      end else begin
        for (int k = 0; k < NSC; k++) begin
          int unsigned c;
          c = (ptr + k) % NSC;
          if (!dvalid && acquiring(state[c]) && (use_spare[c] < use_cap[c])) begin
            dvalid = 1;
            dctx   = c;
          end
        end
      end

      // recheck of the slot starting
      exp_sched.slot_start = 1'b1;
      exp_sched.slot_idx   = slot[3:0];
      exp_sched.next_valid = dvalid;
      exp_sched.next_ctx   = dctx[1:0];
      if (pend[slot].valid && !pend[slot].cleared && (pend[slot].reserved ? served(
              state[pend[slot].owner]
          ) : acquiring(
              state[pend[slot].owner]
          ))) begin
        exp_sched.now_valid = 1'b1;
        exp_sched.now_ctx   = pend[slot].owner[1:0];
      end else if (pend[slot].valid) begin
        n_recheck_idle++;
      end

      // update of the decision state
      if (zero) begin
        for (int s = 0; s < 16; s++) begin
          tbl_reserved[s] = glb.slot_table[s].reserved;
          tbl_ctx[s]      = glb.slot_table[s].ctx;
        end
      end
      foreach (cap[c]) begin
        cap[c]   = use_cap[c];
        spare[c] = use_spare[c];
      end
      if (res && dvalid) n_reserved++;
      if (!dvalid) n_idle_decisions++;
      if (!res && dvalid) begin
        n_spare++;
        spare[dctx]++;
        ptr = (dctx + 1) % NSC;
      end
    end

    // pending entries: clear marks, then the new decision
    for (int s = 0; s < 16; s++) begin
      if (pend[s].valid && clear[pend[s].owner] && !pend[s].cleared) begin
        pend[s].cleared = 1;
        n_killed++;
      end
    end
    if (cyc == 0) begin
      n = (slot + LEAD) % 16;
      pend[n].valid    = dvalid;
      pend[n].reserved = res;
      pend[n].cleared  = 0;
      pend[n].owner    = dctx;
    end

    // round counter
    if (cyc == SC - 1) begin
      cyc  = 0;
      slot = (slot + 1) % 16;
    end else begin
      cyc++;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Scheduler bench with random eligibility
// -----------------------------------------------------------------------------
module tb_osd_ctx_sched_bench
  import osd_pkg::*;
#(
    parameter osd_cfg_t    CFG    = OSD_CFG_DEFAULT,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SEED   = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned NSC = CFG.nsc;

  logic                   rst_n;
  osd_glb_cfg_t           glb_cfg;
  osd_lock_e    [NSC-1:0] state;
  logic         [NSC-1:0] clear;
  osd_sched_t             sched;
  logic                   table_take;
  logic                   round_tick;

  osd_ctx_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .glb_cfg   (glb_cfg),
      .state     (state),
      .clear     (clear),
      .sched     (sched),
      .table_take(table_take),
      .round_tick(round_tick)
  );

  osd_ctx_sched_model #(
      .NSC (CFG.nsc),
      .SC  (CFG.slot_cycles),
      .LEAD(CFG.lead)
  ) model;

  function automatic osd_glb_cfg_t default_glb();
    osd_glb_cfg_t g;
    g = '0;
    for (int s = 0; s < 16; s++) begin
      g.slot_table[s].reserved = (s % 8) < NSC;
      g.slot_table[s].ctx      = 2'(s % 8);
    end
    for (int c = 0; c < MAX_NSC; c++) begin
      g.cap[c] = 5'd8;
    end
    return g;
  endfunction

  osd_lock_e st_arr[NSC];
  bit        cl_arr[NSC];
  int        rng;

  initial begin
    done    = 1'b0;
    errors  = 0;
    rng     = $urandom(SEED);
    rst_n   = 1'b0;
    glb_cfg = default_glb();
    state   = '0;
    clear   = '0;
    model   = new();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int t = 0; t < CYCLES; t++) begin
      if (t > 0) @(negedge clk);

      // random eligibility: occasional state changes and clears
      for (int c = 0; c < NSC; c++) begin
        clear[c] = ($urandom_range(0, 199) == 0);
        if (clear[c]) begin
          state[c] = LOCK_OFF;
        end else if ($urandom_range(0, 39) == 0) begin
          state[c] = osd_lock_e'($urandom_range(0, 5));
        end
      end

      // random table and caps, sometimes
      if ($urandom_range(0, 999) == 0) begin
        for (int s = 0; s < 16; s++) begin
          glb_cfg.slot_table[s].reserved = ($urandom_range(0, 2) == 0);
          glb_cfg.slot_table[s].ctx      = 2'($urandom_range(0, 3));
        end
        for (int c = 0; c < MAX_NSC; c++) begin
          glb_cfg.cap[c] = 5'($urandom_range(0, 16));
        end
      end else if ($urandom_range(0, 1999) == 0) begin
        glb_cfg = default_glb();
      end

      #1;
      for (int c = 0; c < NSC; c++) begin
        st_arr[c] = state[c];
        cl_arr[c] = clear[c];
      end
      model.step(st_arr, cl_arr, glb_cfg);
      if (sched !== model.exp_sched || table_take !== model.exp_take ||
          round_tick !== model.exp_tick) begin
        errors++;
        if (errors < 10) begin
          $display("sched mismatch nsc=%0d t=%0d: dut %p take %b tick %b, model %p take %b tick %b",
                   NSC, t, sched, table_take, round_tick, model.exp_sched, model.exp_take,
                   model.exp_tick);
        end
      end
    end
    $display(
        "sched bench nsc=%0d sc=%0d lead=%0d: reserved %0d spare %0d idle %0d killed %0d recheck-idle %0d errors %0d",
        NSC, CFG.slot_cycles, CFG.lead, model.n_reserved, model.n_spare, model.n_idle_decisions,
        model.n_killed, model.n_recheck_idle, errors);
    if (model.n_spare == 0 || model.n_reserved == 0 || model.n_killed == 0 || model.n_recheck_idle == 0) begin
      errors++;
      $display("sched bench nsc=%0d: a scheduler case was never exercised", NSC);
    end
    done = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Lock state machine reference model, one context
// -----------------------------------------------------------------------------
class osd_ctx_fsm_model;

  int unsigned        ctx;

  osd_lock_e          state;
  bit                 en_prev;
  bit                 pend;
  bit                 clear;
  bit                 cma_entry;
  bit                 parity_flip;
  bit                 spread_done;
  bit                 win_start;
  bit                 hold;
  bit                 init;
  bit                 orth;
  bit                 apply;
  bit          [31:0] freq;
  bit                 foe_req;
  bit                 sing_check;
  bit                 sing_wait;
  int unsigned        settle;
  bit                 foe_got;
  bit                 edge_flag;
  bit                 edge_used;
  int unsigned        rde;
  int unsigned        dd;
  int unsigned        miss;
  bit                 framed;
  bit                 win_run;
  int unsigned        hdr_run;
  int unsigned        snr_run;
  int unsigned        acq;
  int unsigned        k;
  longint             boff;
  int unsigned        lock_count;
  int unsigned        lol_count;
  bit                 lol;
  int unsigned        attempts;
  int unsigned        failures;
  bit          [31:0] foe_word;

  int unsigned        visits     [6];
  int unsigned        n_spread_checks;
  int unsigned        n_flips;
  int unsigned        n_flip_over_sing;
  int unsigned        n_flip_expired;
  int unsigned        n_holds;

  function new(int unsigned c);
    ctx = c;
    reset_all();
    foe_word = 0;
  endfunction

  function void reset_all();
    state = LOCK_OFF;
    {en_prev, pend, clear, cma_entry, parity_flip, spread_done, win_start, hold, init, orth, apply,
     foe_req, sing_check, sing_wait, foe_got, edge_flag, edge_used, framed, win_run} = '0;
    freq = 0;
    settle = 0;
    rde = 0;
    dd = 0;
    miss = 0;
    hdr_run = 0;
    snr_run = 0;
    acq = 0;
    k = 0;
    boff = 0;
    lock_count = 0;
    lol_count = 0;
    attempts = 0;
    failures = 0;
  endfunction

  static function int unsigned sat(int unsigned v, int unsigned limit);
    return (v > limit) ? limit : v;
  endfunction

  function osd_mode_e mode(osd_ctx_cfg_t cfg);
    case (state)
      LOCK_CMA, LOCK_FOE: return MODE_CMA;
      LOCK_SYNC: return (cfg.mod16 && rde < cfg.rde_updates) ? MODE_RDE : MODE_DD;
      LOCK_TRACK: return MODE_DD;
      default: return MODE_IDLE;
    endcase
  endfunction

  // request of this cycle or one still waiting
  function bit pending_now(osd_ctx_cfg_t cfg, bit reset_req);
    return pend || reset_req || (en_prev && !cfg.enable && state != LOCK_OFF);
  endfunction

  function void expect_out(osd_ctx_cfg_t cfg, bit reset_req, output osd_ctx_ctl_t ctl,
                           output osd_cmd_t cmd, output osd_ctx_cnt_t cnt);
    ctl = '0;
    ctl.state = state;
    ctl.mode = mode(cfg);
    ctl.clear = clear;
    ctl.clear_pending = pending_now(cfg, reset_req);
    ctl.cma_entry = cma_entry;
    ctl.parity_flip = parity_flip;
    ctl.snr_win_start = win_start;
    ctl.search_hold = hold;
    cmd = '0;
    cmd.init = init;
    cmd.orth = orth;
    cmd.apply_freq = apply;
    cmd.freq = freq;
    cnt.lock_count = 16'(lock_count);
    cnt.lol_count = 16'(lol_count);
    cnt.attempts = 16'(attempts);
    cnt.failures = 16'(failures);
  endfunction

  function void step(osd_glb_cfg_t glb, osd_ctx_cfg_t cfg, bit reset_req, bit tick,
                     osd_lane_evt_t evt, osd_upd_rpt_t rpt, osd_foe_rsp_t rsp, osd_sync_t sync,
                     bit hdr_sf_miss, bit sing_done, bit sing_flag);
    bit          creq;
    bit          pnow;
    bit          issue;
    bit          go_cma;
    bit          go_fail;
    bit          go_track;
    bit          expire;
    int unsigned run_limit;
    osd_mode_e   md;
    osd_lock_e   st;

    bit          clr_now;
    bit          hold_q;
    clr_now = clear;
    hold_q = hold;
    lol = 0;
    visits[state]++;
    md = mode(cfg);
    creq = reset_req || (en_prev && !cfg.enable && state != LOCK_OFF);
    pnow = pending_now(cfg, reset_req);
    issue = pnow && !evt.llr_open;
    go_cma = 0;
    go_fail = 0;
    go_track = 0;
    run_limit = (cfg.miss_limit == 0) ? 1 : cfg.miss_limit;
    expire = tick && (state inside {LOCK_CMA, LOCK_FOE, LOCK_SYNC}) &&
        (sat(acq + 1, 65535) >= glb.acq_window);

    // pulses last one cycle, the search hold lasts only in SYNC
    cma_entry = 0;
    parity_flip = 0;
    win_start = 0;
    hold = 0;
    init = 0;
    orth = 0;
    apply = 0;
    sing_check = 0;
    st = state;

    if (issue) begin
      bit [31:0] keep;
      keep = foe_word;
      reset_all();
      foe_word = keep;
      en_prev = cfg.enable;
      clear = 1;
      return;
    end
    pend  = pnow;
    clear = 0;

    case (st)
      LOCK_OFF: if (cfg.enable && (!en_prev || clr_now) && !pnow) go_cma = 1;
      LOCK_CMA: begin
        if (expire) begin
          go_fail = 1;
          if (rpt.slot_done && !sing_wait && !spread_done && rpt.spread != 0 &&
              rpt.err_energy < cfg.cma_thresh &&
              sat(settle + rpt.updates, 8191) >= (cfg.cma_updates >> 1))
            n_flip_expired++;
        end else if (sing_wait) begin
          if (sing_done) begin
            sing_wait = 0;
            if (sing_flag) begin
              orth   = 1;
              settle = 0;
            end else begin
              state   = LOCK_FOE;
              foe_req = 1;
              foe_got = 0;
            end
          end
        end else if (rpt.slot_done) begin
          if (rpt.err_energy < cfg.cma_thresh) begin
            int unsigned v;
            v = sat(settle + rpt.updates, 8191);
            if (!spread_done && v >= (cfg.cma_updates >> 1) && rpt.spread != 0) begin
              // parity restart
              n_spread_checks++;
              n_flips++;
              if (v >= cfg.cma_updates) n_flip_over_sing++;
              spread_done = 1;
              settle      = 0;
              init        = 1;
              parity_flip = 1;
            end else begin
              if (!spread_done && v >= (cfg.cma_updates >> 1)) begin
                n_spread_checks++;
                spread_done = 1;
              end
              settle = v;
              if (v >= cfg.cma_updates) begin
                sing_check = 1;
                sing_wait  = 1;
              end
            end
          end else settle = 0;
        end
      end
      LOCK_FOE: begin
        if (expire) go_fail = 1;
        else if (!foe_got) begin
          if (rsp.valid && rsp.ctx == ctx) begin
            foe_req = 0;
            if (rsp.ok) begin
              foe_got = 1;
              apply = 1;
              freq = rsp.freq;
              foe_word = rsp.freq;
              edge_flag = rsp.at_edge;
            end else go_fail = 1;
          end
        end else if (rpt.freq_done) begin
          state = LOCK_SYNC;
          rde = 0;
          dd = 0;
          miss = 0;
          framed = 0;
          win_run = 0;
        end
      end
      LOCK_SYNC: begin
        bit held;
        held = hold_q;
        if (expire) go_fail = 1;
        else if (evt.buf_error) go_fail = 1;
        else begin
          bit fr;
          int unsigned dd_now;
          fr = framed;
          dd_now = dd;
          if (rpt.slot_done) begin
            if (md == MODE_RDE) rde = sat(rde + rpt.updates, 8191);
            else dd = sat(dd + rpt.updates, 8191);
          end
          // search results wait for the retry word
          if (held) hold = !rpt.freq_done;
          else begin
            if (sync.valid) framed = 1;
            if (!fr && hdr_sf_miss && !sync.valid) begin
              if (edge_flag && !edge_used) begin
                apply = 1;
                freq = foe_word[31] ? foe_word + 32'h2000_0000 : foe_word - 32'h2000_0000;
                foe_word = freq;
                edge_used = 1;
                miss = 0;
                hold = 1;
                n_holds++;
              end else if (miss >= 1) go_fail = 1;
              else miss++;
            end
          end
          if (win_run) begin
            if (evt.snr_win_done) begin
              if (evt.snr_win_pass) go_track = 1;
              else win_start = 1;
            end
          end else if (fr && md == MODE_DD && dd_now >= cfg.dd_updates) begin
            win_start = 1;
            win_run   = 1;
          end
          if (go_fail) go_track = 0;
        end
      end
      LOCK_TRACK: begin
        bit lost;
        int unsigned hn;
        int unsigned sn;
        hn = evt.hdr_miss ? hdr_run + 1 : 0;
        sn = evt.snr_low ? snr_run + 1 : 0;
        lost = evt.buf_error || evt.wd_expired ||
               (evt.sf_closed && (hn >= run_limit || sn >= run_limit));
        if (evt.sf_closed) begin
          hdr_run = hn % 16;
          snr_run = sn % 16;
        end
        if (lost) begin
          lol_count = sat(lol_count + 1, 65535);
          lol = 1;
          go_cma = 1;
        end
      end
      LOCK_BACKOFF: begin
        if (tick) begin
          if (boff <= 1) go_cma = 1;
          else boff--;
        end
      end
      default:  ;
    endcase

    if (tick) acq = sat(acq + 1, 65535);
    if (go_fail) begin
      state = LOCK_BACKOFF;
      foe_req = 0;
      sing_wait = 0;
      win_start = 0;
      apply = 0;
      sing_check = 0;
      k = (k >= glb.backoff_limit) ? glb.backoff_limit : k + 1;
      boff = longint'(glb.backoff_base) << k;
      failures = sat(failures + 1, 65535);
    end else if (go_track) begin
      state = LOCK_TRACK;
      win_start = 0;
      win_run = 0;
      k = 0;
      hdr_run = 0;
      snr_run = 0;
      lock_count = sat(lock_count + 1, 65535);
    end else if (go_cma) begin
      state = LOCK_CMA;
      cma_entry = 1;
      init = 1;
      settle = 0;
      spread_done = 0;
      sing_wait = 0;
      foe_req = 0;
      foe_got = 0;
      edge_flag = 0;
      edge_used = 0;
      framed = 0;
      win_run = 0;
      acq = 0;
      attempts = sat(attempts + 1, 65535);
    end
    en_prev = cfg.enable;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Lock state machine bench, reactive random stimulus
// -----------------------------------------------------------------------------
module tb_osd_ctx_fsm_bench
  import osd_pkg::*;
#(
    parameter osd_cfg_t    CFG    = OSD_CFG_DEFAULT,
    parameter int unsigned CYCLES = 200000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned NSC = CFG.nsc;
  localparam int unsigned ROUND = 16 * CFG.slot_cycles;

  logic                               rst_n;
  osd_glb_cfg_t                       glb_cfg;
  osd_ctx_cfg_t  [NSC-1:0]            ctx_cfg;
  logic          [NSC-1:0]            reset_req;
  logic                               table_take;
  osd_lane_evt_t [NSC-1:0]            evt;
  osd_upd_rpt_t  [NSC-1:0]            rpt;
  osd_foe_rsp_t                       foe_rsp;
  osd_sync_t     [NSC-1:0]            sync;
  logic          [NSC-1:0]            hdr_sf_miss;
  logic          [NSC-1:0][1:0]       hdr_shift;
  logic          [NSC-1:0]            sing_done;
  logic          [NSC-1:0]            sing_flag;
  osd_ctx_ctl_t  [NSC-1:0]            ctl;
  osd_sched_t                         sched;
  osd_cmd_t      [NSC-1:0]            cmd;
  logic          [NSC-1:0]            foe_req;
  logic          [NSC-1:0]            sing_check;
  osd_ctx_cnt_t  [NSC-1:0]            cnt;
  logic          [NSC-1:0]            lol;
  logic          [NSC-1:0][NCO_W-1:0] foe_word;

  osd_ctx #(
      .CFG(CFG)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .glb_cfg    (glb_cfg),
      .ctx_cfg    (ctx_cfg),
      .reset_req  (reset_req),
      .table_take (table_take),
      .evt        (evt),
      .rpt        (rpt),
      .foe_rsp    (foe_rsp),
      .sync       (sync),
      .hdr_sf_miss(hdr_sf_miss),
      .hdr_shift  (hdr_shift),
      .sing_done  (sing_done),
      .sing_flag  (sing_flag),
      .ctl        (ctl),
      .sched      (sched),
      .cmd        (cmd),
      .foe_req    (foe_req),
      .sing_check (sing_check),
      .cnt        (cnt),
      .lol        (lol),
      .foe_word   (foe_word)
  );

  osd_ctx_fsm_model model[NSC];

  // pending reactive responses, cycles to go (0 = none)
  int sing_wait[NSC];
  int freq_wait[NSC];
  int win_wait[NSC];
  int foe_wait;
  int foe_ctx;
  int n_track;
  int n_lol;
  int n_lol_sat;
  int presets;
  int n_fail;
  int n_clear;
  int n_edge;
  int req_kind[NSC];
  bit req_held[NSC];
  int n_released[2];
  int n_at_once[2];
  bit spread_rpt_q[NSC];
  int flips_entry[NSC];
  int n_flip_seen;
  int n_flip_other_cma;

  initial begin
    osd_ctx_ctl_t e_ctl;
    osd_cmd_t     e_cmd;
    osd_ctx_cnt_t e_cnt;
    longint       cyc;

    done                                      = 1'b0;
    errors                                    = 0;
    rst_n                                     = 1'b0;
    glb_cfg                                   = '0;
    ctx_cfg                                   = '0;
    reset_req                                 = '0;
    evt                                       = '0;
    rpt                                       = '0;
    foe_rsp                                   = '0;
    sync                                      = '0;
    hdr_sf_miss                               = '0;
    hdr_shift                                 = '0;
    sing_done                                 = '0;
    sing_flag                                 = '0;
    foe_wait                                  = 0;
    foe_ctx                                   = 0;
    {n_track, n_lol, n_lol_sat, n_fail, n_clear, n_edge} = '0;
    n_flip_seen      = 0;
    n_flip_other_cma = 0;
    n_released = '{0, 0};
    n_at_once  = '{0, 0};
    for (int c = 0; c < NSC; c++) begin
      model[c]     = new(c);
      req_kind[c]  = 0;
      req_held[c]  = 1'b0;
      spread_rpt_q[c] = 1'b0;
      flips_entry[c]  = 0;
      sing_wait[c] = 0;
      freq_wait[c] = 0;
      win_wait[c]  = 0;
    end
    glb_cfg.acq_window    = 16'd12;
    glb_cfg.backoff_base  = 8'd1;
    glb_cfg.backoff_limit = 4'd2;
    for (int c = 0; c < NSC; c++) begin
      ctx_cfg[c].mod16       = c[0];
      ctx_cfg[c].cma_thresh  = 16'd100;
      // Odd and zero halves of the settle count as well
      ctx_cfg[c].cma_updates = (c == 1) ? 12'd31 : (c == 2) ? 12'd1 : 12'd30;
      ctx_cfg[c].rde_updates = 12'd20;
      ctx_cfg[c].dd_updates  = 12'd20;
      ctx_cfg[c].miss_limit  = 4'(c);
    end
    presets = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cyc   = 0;

    for (int t = 0; t < CYCLES; t++) begin
      if (t > 0) @(negedge clk);

      // responses and events of this cycle
      foe_rsp     = '0;
      reset_req   = '0;
      hdr_sf_miss = '0;
      sing_done   = '0;
      sing_flag   = '0;
      for (int c = 0; c < NSC; c++) begin
        rpt[c]              = '0;
        sync[c]             = '0;
        evt[c].sf_closed    = 1'b0;
        evt[c].hdr_miss     = 1'b0;
        evt[c].snr_low      = 1'b0;
        evt[c].snr_win_done = 1'b0;
        evt[c].snr_win_pass = 1'b0;
        evt[c].buf_error    = 1'b0;

        if ($urandom_range(0, 5999) == 0) ctx_cfg[c].enable = !ctx_cfg[c].enable;
        if (t < 50 && c != NSC - 1) ctx_cfg[c].enable = 1'b1;
        if ($urandom_range(0, 2999) == 0) reset_req[c] = 1'b1;
        if ($urandom_range(0, 49) == 0) evt[c].llr_open = !evt[c].llr_open;
        if ($urandom_range(0, 19999) == 0) evt[c].wd_expired = !evt[c].wd_expired;
        if (evt[c].wd_expired && $urandom_range(0, 99) == 0) evt[c].wd_expired = 1'b0;
        if ($urandom_range(0, 9999) == 0) evt[c].buf_error = 1'b1;
        if ($urandom_range(0, 7) == 0) begin
          rpt[c].slot_done  = 1'b1;
          rpt[c].updates    = 8'($urandom_range(0, 16));
          rpt[c].err_energy = 24'($urandom_range(0, 130));
          if ($urandom_range(0, 2) == 0) rpt[c].spread = 2'($urandom_range(1, 3));
          // Mostly above threshold in the second quarter, so that CMA reaches the expiry unchecked
          if (t >= CYCLES / 4 && t < CYCLES / 2) rpt[c].err_energy = 24'($urandom_range(0, 1000));
        end

        // A restart due at the round tick of an expiry
        if (model[c].state == LOCK_CMA && !model[c].sing_wait && !model[c].spread_done &&
            (cyc % ROUND) == 0 && model[c].acq + 1 >= glb_cfg.acq_window &&
            $urandom_range(0, 1) == 0) begin
          rpt[c].slot_done  = 1'b1;
          rpt[c].updates    = 8'd16;
          rpt[c].err_energy = '0;
          rpt[c].spread     = 2'b01;
        end
        if ($urandom_range(0, 149) == 0) sync[c].valid = 1'b1;
        if ($urandom_range(0, 199) == 0) hdr_sf_miss[c] = 1'b1;
        if ($urandom_range(0, 59) == 0) begin
          evt[c].sf_closed = 1'b1;
          evt[c].hdr_miss  = ($urandom_range(0, 2) == 0);
          evt[c].snr_low   = ($urandom_range(0, 2) == 0);
        end

        // reactive answers
        if (sing_check[c]) sing_wait[c] = $urandom_range(1, 6);
        else if (sing_wait[c] > 0 && --sing_wait[c] == 0) begin
          sing_done[c] = 1'b1;
          sing_flag[c] = ($urandom_range(0, 3) == 0);
        end
        if (cmd[c].apply_freq) freq_wait[c] = $urandom_range(1, 12);
        else if (freq_wait[c] > 0 && --freq_wait[c] == 0) rpt[c].freq_done = 1'b1;
        if (ctl[c].snr_win_start) win_wait[c] = $urandom_range(2, 12);
        else if (win_wait[c] > 0 && --win_wait[c] == 0) begin
          evt[c].snr_win_done = 1'b1;
          evt[c].snr_win_pass = ($urandom_range(0, 1) == 0);
        end
      end

      // one estimator, one service at a time
      if (foe_wait == 0) begin
        for (int k = 0; k < NSC; k++) begin
          int c;
          c = (foe_ctx + 1 + k) % NSC;
          if (foe_wait == 0 && foe_req[c]) begin
            foe_ctx  = c;
            foe_wait = $urandom_range(2, 30);
          end
        end
      end else if (--foe_wait == 0) begin
        foe_rsp.valid   = 1'b1;
        foe_rsp.ctx     = 2'(foe_ctx);
        foe_rsp.ok      = ($urandom_range(0, 4) != 0);
        foe_rsp.at_edge = ($urandom_range(0, 2) == 0);
        foe_rsp.freq    = $urandom;
        if (foe_rsp.at_edge) n_edge++;
      end
      if (!foe_rsp.valid && $urandom_range(0, 499) == 0) begin
        foe_rsp.valid = 1'b1;
        foe_rsp.ctx   = 2'($urandom_range(0, NSC - 1));
        foe_rsp.ok    = 1'b1;
        foe_rsp.freq  = $urandom;
      end

      #1;
      for (int c = 0; c < NSC; c++) begin
        model[c].expect_out(ctx_cfg[c], reset_req[c], e_ctl, e_cmd, e_cnt);
        // the decoded loss of lock is checked against lol after the model step
        e_ctl.lol = lol[c];

        // requests that wait for the superframe being sent, by kind
        if (!model[c].pend && ctl[c].clear_pending) begin
          req_kind[c] = reset_req[c] ? 0 : 1;
          req_held[c] = 1'b0;
        end
        if (ctl[c].clear_pending && evt[c].llr_open) req_held[c] = 1'b1;
        if (ctl[c].clear_pending && !evt[c].llr_open) begin
          if (req_held[c]) n_released[req_kind[c]]++;
          else n_at_once[req_kind[c]]++;
        end
        if (ctl[c] !== e_ctl || cmd[c] !== e_cmd || cnt[c] !== e_cnt ||
            foe_req[c] !== model[c].foe_req || sing_check[c] !== model[c].sing_check ||
            foe_word[c] !== model[c].foe_word) begin
          errors++;
          if (errors < 10) begin
            $display(
                "fsm mismatch ctx %0d t=%0d: dut ctl %p cmd.apply %b foe_req %b sing %b cnt %p", c,
                t, ctl[c], cmd[c].apply_freq, foe_req[c], sing_check[c], cnt[c]);
            $display(
                "                           model ctl %p cmd.apply %b foe_req %b sing %b cnt %p",
                e_ctl, e_cmd.apply_freq, model[c].foe_req, model[c].sing_check, e_cnt);
          end
        end
        // Parity restart: in CMA with its init, after an own spread report, once per entry
        if (ctl[c].cma_entry || ctl[c].clear) flips_entry[c] = 0;
        if (ctl[c].parity_flip) begin
          n_flip_seen++;
          flips_entry[c]++;
          for (int o = 0; o < NSC; o++) begin
            if (o != c && ctl[o].state == LOCK_CMA) begin
              n_flip_other_cma++;
              break;
            end
          end
          if (ctl[c].state != LOCK_CMA || !cmd[c].init || ctl[c].cma_entry || ctl[c].clear ||
              !spread_rpt_q[c] || flips_entry[c] > 1) begin
            errors++;
            if (errors < 10)
              $display("flip ctx %0d t=%0d: state %0d init %b entry %b spread report %b flips %0d", c,
                       t, ctl[c].state, cmd[c].init, ctl[c].cma_entry, spread_rpt_q[c],
                       flips_entry[c]);
          end
        end
        spread_rpt_q[c] = rpt[c].slot_done && (rpt[c].spread != 2'b00) && (ctl[c].state == LOCK_CMA);

        if (ctl[c].state == LOCK_TRACK && model[c].state != LOCK_TRACK) n_track++;
        if (ctl[c].clear) n_clear++;
        model[c].step(glb_cfg, ctx_cfg[c], reset_req[c], (cyc % ROUND) == 0, evt[c], rpt[c],
                      foe_rsp, sync[c], hdr_sf_miss[c], sing_done[c], sing_flag[c]);

        // loss-of-lock event, decided by this cycle's inputs
        if (lol[c] !== model[c].lol || ctl[c].lol !== model[c].lol) begin
          errors++;
          if (errors < 10)
            $display("lol mismatch ctx %0d t=%0d: dut %b model %b", c, t, lol[c], model[c].lol);
        end
        if (model[c].lol) begin
          n_lol++;
          if (model[c].lol_count == 65535) n_lol_sat++;
        end
      end
      cyc++;

      // Counter of context 0 held saturated in the second half, so its losses
      // of lock meet a saturated count and must still pulse lol. The copy
      // kept by the counter assertion is set as well, because the jump has
      // no event.
      if (t >= CYCLES / 2 && model[0].lol_count != 65535 && !model[0].lol && !model[0].clear) begin
        u_dut.g_fsm[0].u_fsm.q.cnt.lol_count = 16'hFFFF;
        u_dut.g_fsm[0].u_fsm.lol_count_q     = 16'hFFFF;
        model[0].lol_count                   = 65535;
        presets++;
      end
    end

    for (int c = 0; c < NSC; c++) begin
      $display(
          "fsm bench ctx %0d: visits off %0d cma %0d foe %0d sync %0d track %0d backoff %0d, locks %0d lol %0d attempts %0d failures %0d",
          c, model[c].visits[0], model[c].visits[1], model[c].visits[2], model[c].visits[3],
          model[c].visits[4], model[c].visits[5], model[c].lock_count, model[c].lol_count,
          model[c].attempts, model[c].failures);
      for (int s = 0; s < 6; s++) begin
        if (model[c].visits[s] == 0) begin
          errors++;
          $display("fsm bench ctx %0d: state %0d never visited", c, s);
        end
      end
    end
    begin
      int checks;
      int flips;
      int over_sing;
      int expired;
      checks = 0;
      flips = 0;
      over_sing = 0;
      expired = 0;
      for (int c = 0; c < NSC; c++) begin
        checks += model[c].n_spread_checks;
        flips += model[c].n_flips;
        over_sing += model[c].n_flip_over_sing;
        expired += model[c].n_flip_expired;
      end
      $display(
          "fsm bench: spread checks %0d, parity restarts %0d (%0d seen, %0d with another context in CMA, %0d over a due singularity check), %0d restarts lost to an expiry",
          checks, flips, n_flip_seen, n_flip_other_cma, over_sing, expired);
      if (flips < 20 || checks - flips < 20 || n_flip_other_cma < 5 || over_sing < 1 ||
          expired < 1) begin
        errors++;
        $display("fsm bench: a parity restart case was never exercised");
      end
    end
    $display(
        "fsm bench: clears %0d edge responses %0d losses of lock %0d, %0d saturated (%0d presets), errors %0d",
        n_clear, n_edge, n_lol, n_lol_sat, presets, errors);
    begin
      int holds;
      holds = 0;
      for (int c = 0; c < NSC; c++) holds += model[c].n_holds;
      $display("fsm bench: search holds after an edge retry %0d", holds);
      if (holds < 5) begin
        errors++;
        $display("fsm bench: fewer than five search holds");
      end
    end
    if (n_lol_sat < 2) begin
      errors++;
      $display("fsm bench: fewer than two losses of lock with a saturated counter");
    end
    $display(
        "fsm bench: clears after llr_open fell, soft reset %0d disable %0d, at once %0d and %0d",
        n_released[0], n_released[1], n_at_once[0], n_at_once[1]);
    if (n_released[0] == 0 || n_released[1] == 0 || n_at_once[0] == 0 || n_at_once[1] == 0) begin
      errors++;
      $display("fsm bench: a soft reset or disable waiting for llr_open was never exercised");
    end
    done = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Lock bench: one context with osd_demap closing the loop, directed cases
// -----------------------------------------------------------------------------
// The context is walked to TRACK by reactive answers. Beats to osd_demap run
// without gaps, carry the header only once frame lock is found, and take
// their framed and track tags from the context, so the superframe that ends
// first in TRACK was opened before frame lock. Elastic-buffer errors are then
// sent in SYNC alone and beside an expiry, a header miss failure and a
// passing SNR window.
module tb_osd_ctx_lock_bench
  import osd_pkg::*;
#(
    parameter osd_cfg_t CFG = '{nsc: 1, p: 4, ntaps: 7, slot_cycles: 2, lead: 3}
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int P = CFG.p;
  localparam int BEATS = SF_SYMBOLS / P;
  localparam int HDR_BEATS = HDR_SYMBOLS / P;

  `include "osd_types.svh"

  logic                      rst_n;
  osd_glb_cfg_t              glb_cfg;
  osd_ctx_cfg_t              ctx_cfg;
  logic                      round_tick;
  osd_lane_evt_t             evt;
  osd_upd_rpt_t              rpt;
  osd_foe_rsp_t              foe_rsp;
  osd_sync_t                 sync;
  logic                      hdr_sf_miss;
  logic                      sing_done;
  osd_ctx_ctl_t              ctl;
  osd_cmd_t                  cmd;
  logic                      foe_req;
  logic                      sing_check;
  osd_ctx_cnt_t              cnt;
  logic                      lol;
  logic          [NCO_W-1:0] foe_word;

  osd_cpr_beat_t             cpr_beat;
  osd_llr_axis_t             llr;
  osd_sts_axis_t             sts;
  logic                      sf_closed;
  logic                      llr_open;
  logic                      hdr_miss;
  logic                      snr_low;
  logic                      snr_win_done;
  logic                      snr_win_pass;
  logic signed   [SNR_W-1:0] snr;
  logic          [CNT_W-1:0] slip_count;

  osd_ctx_fsm #(
      .CFG(CFG),
      .CTX(0)
  ) u_fsm (
      .clk        (clk),
      .rst_n      (rst_n),
      .glb_cfg    (glb_cfg),
      .ctx_cfg    (ctx_cfg),
      .reset_req  (1'b0),
      .round_tick (round_tick),
      .evt        (evt),
      .rpt        (rpt),
      .foe_rsp    (foe_rsp),
      .sync       (sync),
      .hdr_sf_miss(hdr_sf_miss),
      .hdr_shift  (2'b00),
      .sing_done  (sing_done),
      .sing_flag  (1'b0),
      .ctl        (ctl),
      .cmd        (cmd),
      .foe_req    (foe_req),
      .sing_check (sing_check),
      .cnt        (cnt),
      .lol        (lol),
      .foe_word   (foe_word)
  );

  osd_demap #(
      .CFG       (CFG),
      .cpr_beat_t(osd_cpr_beat_t),
      .llr_axis_t(osd_llr_axis_t),
      .sts_axis_t(osd_sts_axis_t)
  ) u_demap (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_cfg     (ctx_cfg),
      .ctl         (ctl),
      .cnt         (cnt),
      .buf_error   (evt.buf_error),
      .wd_expired  (1'b0),
      .cpr_beat    (cpr_beat),
      .llr         (llr),
      .sts         (sts),
      .sf_closed   (sf_closed),
      .llr_open    (llr_open),
      .hdr_miss    (hdr_miss),
      .snr_low     (snr_low),
      .snr_win_done(snr_win_done),
      .snr_win_pass(snr_win_pass),
      .snr         (snr),
      .slip_count  (slip_count)
  );

  // ---------------------------------------------------------------------------
  // Reactive answers and beats
  // ---------------------------------------------------------------------------
  int cyc;
  int beat_idx;
  bit locked;
  int sync_at;
  int sing_left;
  int foe_left;
  int freq_left;
  bit mask_win;
  bit inj_buf_error;
  bit inj_miss;
  bit inj_win;
  bit inj_sync;
  bit edge_rsp;

  function automatic logic signed [SYM_W-1:0] qpsk(bit negative);
    int v;
    v = 384 + int'($urandom_range(0, 40)) - 20;
    return SYM_W'(negative ? -v : v);
  endfunction

  // Inputs of one cycle from the outputs of the last, then the clock edge
  task automatic step();
    @(negedge clk);
    round_tick = (cyc % (ROUND_SLOTS * CFG.slot_cycles)) == 0;
    rpt        = '0;
    foe_rsp    = '0;
    sync       = '0;
    sing_done  = 1'b0;

    // engine reports below the CMA threshold
    if (cyc % 8 == 0 && ctl.state inside {LOCK_CMA, LOCK_FOE, LOCK_SYNC, LOCK_TRACK}) begin
      rpt.slot_done  = 1'b1;
      rpt.updates    = 8'd16;
      rpt.err_energy = '0;
    end
    if (sing_check) sing_left = 3;
    else if (sing_left > 0 && --sing_left == 0) sing_done = 1'b1;
    if (foe_req && foe_left == 0) foe_left = 5;
    else if (foe_left > 0 && --foe_left == 0) begin
      foe_rsp.valid = 1'b1;
      foe_rsp.ok    = 1'b1;
      foe_rsp.freq  = 32'h0123_4000;
      foe_rsp.at_edge = edge_rsp;
    end
    if (cmd.apply_freq) freq_left = 4;
    else if (freq_left > 0 && --freq_left == 0) rpt.freq_done = 1'b1;

    // frame lock at a set point of the superframe after the entry to SYNC
    if (ctl.state != LOCK_SYNC && ctl.state != LOCK_TRACK) locked = 1'b0;
    if (ctl.state == LOCK_SYNC && !locked && beat_idx == sync_at) begin
      sync.valid = 1'b1;
      locked     = 1'b1;
    end
    if (inj_sync) sync.valid = 1'b1;

    // beat without gaps, header symbols only once frame lock is held
    cpr_beat                 = '0;
    cpr_beat.valid           = 1'b1;
    cpr_beat.tag.beat_idx    = BEAT_IDX_W'(beat_idx);
    cpr_beat.tag.sof         = beat_idx == 0;
    cpr_beat.tag.framed      = locked;
    cpr_beat.tag.track       = ctl.state == LOCK_TRACK;
    for (int j = 0; j < P; j++) begin
      int n;
      n = beat_idx * P + j;
      if (locked && beat_idx < HDR_BEATS) begin
        cpr_beat.x[j].re = qpsk(osd_frame_pkg::HDR_X[n][1]);
        cpr_beat.x[j].im = qpsk(osd_frame_pkg::HDR_X[n][0]);
        cpr_beat.y[j].re = qpsk(osd_frame_pkg::HDR_Y[n][1]);
        cpr_beat.y[j].im = qpsk(osd_frame_pkg::HDR_Y[n][0]);
      end else begin
        cpr_beat.x[j].re = qpsk($urandom_range(0, 1));
        cpr_beat.x[j].im = qpsk($urandom_range(0, 1));
        cpr_beat.y[j].re = qpsk($urandom_range(0, 1));
        cpr_beat.y[j].im = qpsk($urandom_range(0, 1));
      end
    end
    beat_idx = (beat_idx + 1) % BEATS;

    evt              = '0;
    evt.sf_closed    = sf_closed;
    evt.hdr_miss     = hdr_miss;
    evt.snr_low      = snr_low;
    evt.llr_open     = llr_open;
    evt.snr_win_done = (snr_win_done && !mask_win) || inj_win;
    evt.snr_win_pass = (snr_win_pass && !mask_win) || inj_win;
    evt.buf_error    = inj_buf_error;
    hdr_sf_miss      = inj_miss;
    inj_buf_error    = 1'b0;
    inj_miss         = 1'b0;
    inj_win          = 1'b0;
    inj_sync         = 1'b0;
    cyc++;
  endtask

  task automatic restart(int miss_limit, int lock_at);
    rst_n                  = 1'b0;
    glb_cfg                = '0;
    glb_cfg.acq_window     = 16'hFFFF;
    glb_cfg.backoff_base   = 8'd1;
    glb_cfg.backoff_limit  = 4'd2;
    ctx_cfg                = '0;
    ctx_cfg.cma_thresh     = 16'd100;
    ctx_cfg.cma_updates    = 12'd30;
    ctx_cfg.dd_updates     = 12'd20;
    ctx_cfg.miss_limit     = 4'(miss_limit);
    ctx_cfg.snr_thresh     = 16'h0A00;
    ctx_cfg.hdr_thresh     = 8'd100;
    ctx_cfg.llr_scale_qpsk = 8'd40;
    ctx_cfg.llr_scale_16qam = 8'd128;
    {round_tick, hdr_sf_miss, sing_done, mask_win, inj_buf_error, inj_miss, inj_win, inj_sync,
     edge_rsp} = '0;
    rpt      = '0;
    foe_rsp  = '0;
    sync     = '0;
    evt      = '0;
    cpr_beat = '0;
    {sing_left, foe_left, freq_left} = '0;
    locked   = 1'b0;
    sync_at  = lock_at;
    beat_idx = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ctx_cfg.enable = 1'b1;
  endtask

  task automatic run_to(osd_lock_e state, int limit, string what);
    int t;
    t = 0;
    while (ctl.state != state && t < limit) begin
      step();
      t++;
    end
    if (ctl.state != state) begin
      errors++;
      $display("lock bench: %s, state %0d after %0d cycles", what, ctl.state, t);
    end
  endtask

  task automatic expect_state(osd_lock_e state, bit entry, string what);
    if (ctl.state != state || ctl.cma_entry != entry) begin
      errors++;
      $display("lock bench: %s, state %0d cma_entry %b, expected %0d %b", what, ctl.state,
               ctl.cma_entry, state, entry);
    end
  endtask

  task automatic expect_counts(osd_ctx_cnt_t prev, int locks, int attempts, int failures,
                              string what);
    if (cnt.lol_count != prev.lol_count || cnt.lock_count != prev.lock_count + 16'(locks) ||
        cnt.attempts != prev.attempts + 16'(attempts) ||
        cnt.failures != prev.failures + 16'(failures)) begin
      errors++;
      $display("lock bench: %s, counters %p, before %p", what, cnt, prev);
    end
  endtask

  // A buffer error beside whatever else is injected: BACKOFF with one more
  // failure and no loss of lock
  task automatic buf_error_fails(string what);
    osd_ctx_cnt_t prev;
    prev          = cnt;
    inj_buf_error = 1'b1;
    step();
    step();
    expect_state(LOCK_BACKOFF, 1'b0, what);
    expect_counts(prev, 0, 0, 1, what);
  endtask

  // In SYNC with frame lock held and the SNR window running
  task automatic to_window(int lock_at);
    restart(4, lock_at);
    run_to(LOCK_SYNC, 20000, "SYNC not reached");
    mask_win = 1'b1;
    while (!(u_fsm.q.win_run) && cyc < 400000) step();
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    cyc    = 0;

    // The first superframe to end in TRACK began before frame lock, so it
    // counts no header miss at any miss_limit
    for (int limit = 0; limit < 2; limit++) begin
      int ends;
      restart(limit, 300);
      run_to(LOCK_TRACK, 40000, "TRACK not reached");
      ends = 0;
      for (int t = 0; t < 3 * BEATS && ctl.state == LOCK_TRACK; t++) begin
        step();
        if (evt.sf_closed) begin
          ends++;
          if (evt.hdr_miss) begin
            errors++;
            $display("lock bench: miss_limit %0d, superframe end %0d in TRACK has a header miss",
                     limit, ends);
          end
        end
      end
      $display("lock bench: miss_limit %0d, superframe ends in TRACK %0d, lol_count %0d", limit, ends,
               cnt.lol_count);
      if (ctl.state != LOCK_TRACK || ends < 2 || cnt.lol_count != 0) begin
        errors++;
        $display("lock bench: miss_limit %0d did not hold TRACK, state %0d", limit, ctl.state);
      end
    end

    // Buffer error in SYNC after frame lock: a failed attempt, no loss of lock counted
    to_window(40);
    buf_error_fails("buffer error in SYNC");

    // beside a passing SNR window the buffer error wins
    to_window(40);
    inj_win = 1'b1;
    buf_error_fails("buffer error beside a window pass");

    // an expiry in the same cycle is one failure
    to_window(40);
    while (!((cyc % (ROUND_SLOTS * CFG.slot_cycles)) == 0)) step();
    glb_cfg.acq_window = 16'd1;
    buf_error_fails("buffer error beside an expiry");

    // a second header miss before frame lock, beside a buffer error, is one failure
    restart(4, BEATS + 10);
    run_to(LOCK_SYNC, 20000, "SYNC not reached");
    inj_miss = 1'b1;
    step();
    step();
    expect_state(LOCK_SYNC, 1'b0, "first header miss");
    inj_miss = 1'b1;
    buf_error_fails("buffer error beside a header miss failure");

    // Repeated buffer errors in SYNC back off for longer each time
    restart(4, BEATS + 10);
    glb_cfg.backoff_base = 8'd2;
    for (int n = 1; n <= 3; n++) begin
      run_to(LOCK_SYNC, 400000, "SYNC not reached after a backoff");
      inj_buf_error = 1'b1;
      step();
      step();
      expect_state(LOCK_BACKOFF, 1'b0, "repeated buffer error in SYNC");
      if (u_fsm.q.k != 4'((n < 2) ? n : 2) || cnt.failures != 16'(n)) begin
        errors++;
        $display("lock bench: buffer error %0d in SYNC, backoff exponent %0d, failures %0d", n,
                 u_fsm.q.k, cnt.failures);
      end
    end

    // Edge retry: the search is held from the retry until its word lands, and
    // a sync or miss reported meanwhile belongs to the old word
    restart(4, BEATS + 10);
    edge_rsp = 1'b1;
    run_to(LOCK_SYNC, 20000, "SYNC not reached");
    inj_miss = 1'b1;
    step();
    step();
    if (!cmd.apply_freq || !ctl.search_hold) begin
      errors++;
      $display("lock bench: edge retry apply %b search_hold %b", cmd.apply_freq, ctl.search_hold);
    end
    inj_sync = 1'b1;
    inj_miss = 1'b1;
    step();
    while (!rpt.freq_done && cyc < 400000) begin
      if (!ctl.search_hold || ctl.state != LOCK_SYNC || u_fsm.q.framed || u_fsm.q.miss_count != 0)
      begin
        errors++;
        $display("lock bench: during the retry hold %b state %0d framed %b misses %0d",
                 ctl.search_hold, ctl.state, u_fsm.q.framed, u_fsm.q.miss_count);
      end
      step();
    end
    if (!ctl.search_hold) begin
      errors++;
      $display("lock bench: search hold fell before freq_done");
    end
    step();
    if (ctl.search_hold || u_fsm.q.framed) begin
      errors++;
      $display("lock bench: after freq_done search_hold %b framed %b", ctl.search_hold,
               u_fsm.q.framed);
    end
    inj_sync = 1'b1;
    step();
    step();
    if (!u_fsm.q.framed) begin
      errors++;
      $display("lock bench: sync after the retry word did not set frame lock");
    end

    $display("lock bench: errors %0d", errors);
    @(negedge clk);
    cpr_beat = '0;
    rst_n    = 1'b0;
    done     = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------
module tb_osd_ctx;
  import osd_pkg::*;

  localparam osd_cfg_t CFG_A = '{nsc: 4, p: 8, ntaps: 11, slot_cycles: 2, lead: 3};
  localparam osd_cfg_t CFG_B = '{nsc: 3, p: 2, ntaps: 7, slot_cycles: 1, lead: 15};
  localparam osd_cfg_t CFG_C = '{nsc: 1, p: 4, ntaps: 7, slot_cycles: 3, lead: 1};
  localparam osd_cfg_t CFG_D = '{nsc: 2, p: 4, ntaps: 7, slot_cycles: 5, lead: 4};
  localparam osd_cfg_t CFG_F = '{nsc: 4, p: 8, ntaps: 11, slot_cycles: 1, lead: 4};

  logic       clk;
  logic [5:0] done;
  int         errors[6];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_osd_ctx_sched_bench #(
      .CFG(CFG_A),
      .CYCLES(60000),
      .SEED(1)
  ) u_sched_a (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_osd_ctx_sched_bench #(
      .CFG(CFG_B),
      .CYCLES(60000),
      .SEED(2)
  ) u_sched_b (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_osd_ctx_sched_bench #(
      .CFG(CFG_C),
      .CYCLES(60000),
      .SEED(3)
  ) u_sched_c (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_osd_ctx_sched_bench #(
      .CFG(CFG_D),
      .CYCLES(60000),
      .SEED(4)
  ) u_sched_d (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_osd_ctx_fsm_bench #(
      .CFG(CFG_F),
      .CYCLES(300000)
  ) u_fsm (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_osd_ctx_lock_bench u_lock (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_osd_ctx: timeout");
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $fatal(1, "tb_osd_ctx: %0d errors", total);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

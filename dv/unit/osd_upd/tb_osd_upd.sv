// =============================================================================
// tb_osd_upd.sv : unit testbench of the shared tap-update engine
// =============================================================================


module tb_osd_upd;
  import osd_pkg::*;

  // Reduced build by default, other builds through defines
`ifndef TB_NSC
  `define TB_NSC 2
`endif
`ifndef TB_P
  `define TB_P 8
`endif
`ifndef TB_NTAPS
  `define TB_NTAPS 7
`endif
`ifndef TB_SC
  `define TB_SC 8
`endif
`ifndef TB_LEAD
  `define TB_LEAD 5
`endif

  localparam osd_cfg_t CFG = '{
      nsc: `TB_NSC,
      p: `TB_P,
      ntaps: `TB_NTAPS,
      slot_cycles: `TB_SC,
      lead: `TB_LEAD
  };

  `include "osd_types.svh"

  // ---------------------------------------------------------------------------
  // Sizes from the unit document
  // ---------------------------------------------------------------------------
  localparam int NSC = CFG.nsc;
  localparam int N = CFG.ntaps;
  localparam int SC = CFG.slot_cycles;
  localparam int LEAD = CFG.lead;
  localparam int P = CFG.p;
  localparam int NS = (N <= 16) ? 2 : 3;
  localparam int L = 12 + NS;
  localparam int C = 2 * (N / 4);
  localparam int BPS = 8192 / P;
  localparam int PAIR_LAT = MIMO_LAT + CPR_LAT + (15 + P - 1) / P;
  localparam int RPT_OFS = 16 + NS;
  localparam int WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  osd_ctx_cfg_t  [NSC-1:0] ctx_cfg;
  osd_ctx_ctl_t  [NSC-1:0] ctl;
  osd_sched_t              sched;
  osd_cmd_t      [NSC-1:0] cmd;
  logic          [NSC-1:0] ted_parity = '0;
  osd_win_t      [NSC-1:0] win;
  osd_dd_ref_t   [NSC-1:0] dd_ref;
  osd_bank_req_t [NSC-1:0] bank_req;
  osd_bank_rsp_t [NSC-1:0] bank_rsp;
  osd_tr_ctl_t   [NSC-1:0] tr_ctl;
  osd_upd_rpt_t  [NSC-1:0] rpt;

  osd_upd #(
      .CFG       (CFG),
      .win_t     (osd_win_t),
      .dd_ref_t  (osd_dd_ref_t),
      .bank_req_t(osd_bank_req_t),
      .bank_rsp_t(osd_bank_rsp_t)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx_cfg (ctx_cfg),
      .ctl     (ctl),
      .sched   (sched),
      .cmd       (cmd),
      .ted_parity(ted_parity),
      .win     (win),
      .dd_ref  (dd_ref),
      .bank_req(bank_req),
      .bank_rsp(bank_rsp),
      .tr_ctl  (tr_ctl),
      .rpt     (rpt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  function automatic longint sat(input longint value, input int bits);
    longint hi;
    longint lo;
    hi = (64'sd1 <<< (bits - 1)) - 1;
    lo = -(64'sd1 <<< (bits - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  // Spread flag of one row of rounded taps, 4 max < 3 sum
  function automatic bit spread_row(input longint tre[4][N], input longint tim[4][N], input int r);
    longint row_max;
    longint row_sum;
    row_max = 0;
    row_sum = 0;
    for (int k = 0; k < N; k++) begin
      longint energy;
      energy = tre[2*r][k] ** 2 + tim[2*r][k] ** 2 + tre[2*r+1][k] ** 2 + tim[2*r+1][k] ** 2;
      if (energy > row_max) row_max = energy;
      row_sum += energy;
    end
    return 4 * row_max < 3 * row_sum;
  endfunction

  function automatic longint trig(input int index, input bit sine);
    real angle;
    angle = 6.283185307179586 * real'(index) / 256.0;
    if (sine) return longint'($floor(16384.0 * $sin(angle) + 0.5));
    return longint'($floor(16384.0 * $cos(angle) + 0.5));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, written from the unit document
  // ---------------------------------------------------------------------------
  class cap_entry;
    int     beat;
    int     epoch;
    bit     paired;
    bit     current;
    longint xr     [2][2] [N];
    longint xi     [2][2] [N];
    longint rr     [2][2];
    longint ri     [2][2];
  endclass

  class cap_rec;
    bit       active;
    bit       capture;
    int       ctx;
    cap_entry entry   [$];
  endclass

  class flight;
    int     ctx;
    int     land;
    bit     dropped;
    longint incr    [4][N];
    longint inci    [4][N];
    longint energy;
  endclass

  class rot_op;
    int     ctx;
    longint start;
    bit     dropped;
    longint word;
    int     index   [N];
    longint newr    [4] [N];
    longint newi    [4] [N];
  endclass

  class post_ev;
    int     ctx;
    longint slot_start;
    longint p0;
    bit     dropped;
    bit     taken;
    longint tr         [4][N];
    longint ti         [4][N];
    longint energy;
    int     updates;
  endclass

  class upd_model;
    longint                    tr             [NSC] [4][N];
    longint                    ti             [NSC] [4][N];
    int                        epoch          [NSC];
    longint                    word           [NSC];
    longint                    energy         [NSC];
    int                        landed         [NSC];
    bit                        p_init         [NSC];
    bit                        parity         [NSC];
    bit                        active         [NSC];
    bit                        stale          [NSC];
    bit                        armed          [NSC];
    bit                        fresh_bank     [NSC];
    bit                        change_prev    [NSC];
    bit                        p_orth         [NSC];
    bit                        p_freq         [NSC];
    bit           [1:0]        p_shift        [NSC];
    longint                    p_word         [NSC];
    cap_rec                    recs           [  $];
    cap_rec                    serve;
    bit                        slot_on;
    int                        slot_ctx;
    longint                    slot_t0;
    bit                        slot_exec;
    flight                     fl             [  $];
    rot_op                     rots           [  $];
    post_ev                    posts          [  $];
    longint                    cycle;
    int                        updates_issued;
    int                        rows_delayed;
    int                        n_cma_drops;
    int                        rows_advanced;
    int                        n_dd_stale;
    int                        n_fresh;

    // Registered outputs, visible in the next cycle
    osd_upd_rpt_t              rpt_o          [NSC];
    osd_tr_ctl_t               tr_o           [NSC];
    bit                        swap_o         [NSC];

    // Combinational outputs of the current cycle
    bit                        load_c         [NSC];
    osd_tap_t     [3:0][N-1:0] load_taps_c;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (tr[c, f, k]) begin
        tr[c][f][k] = 0;
        ti[c][f][k] = 0;
      end
      for (int c = 0; c < NSC; c++) begin
        epoch[c]   = 0;
        word[c]    = 0;
        energy[c]  = 0;
        landed[c]  = 0;
        p_init[c]  = 0;
        p_orth[c]  = 0;
        p_freq[c]  = 0;
        p_shift[c] = 0;
        p_word[c]  = 0;
        active[c]  = 0;
        stale[c]   = 0;
        armed[c]   = 0;
        fresh_bank[c]  = 0;
        change_prev[c] = 0;
        rpt_o[c]   = '0;
        tr_o[c]    = '0;
        swap_o[c]  = 0;
      end
      recs.delete();
      serve     = null;
      slot_on   = 0;
      slot_ctx  = 0;
      slot_t0   = 0;
      slot_exec = 0;
      fl.delete();
      rots.delete();
      posts.delete();
      cycle = 0;
      updates_issued = 0;
      rows_delayed = 0;
      n_cma_drops = 0;
      rows_advanced = 0;
      n_dd_stale = 0;
      n_fresh = 0;
    endfunction

    // One update, section 6
    function flight compute(input int c, input cap_entry e, input osd_mode_e mode, input bit mod16,
                            input int step);
      flight u;
      longint yr[2][2];
      longint yi[2][2];
      longint er[2][2];
      longint ei[2][2];
      longint nr[2][2];
      longint ni[2][2];
      longint esum;
      u = new();
      u.ctx = c;
      for (int q = 0; q < 2; q++) begin
        for (int o = 0; o < 2; o++) begin
          longint sr;
          longint si;
          longint pw;
          longint radius;
          longint dist_v;
          sr = 0;
          si = 0;
          for (int k = 0; k < N; k++) begin
            for (int i = 0; i < 2; i++) begin
              longint gr;
              longint gi;
              gr = tr[c][2*o+i][k] >>> 8;
              gi = ti[c][2*o+i][k] >>> 8;
              sr += gr * e.xr[q][i][k] - gi * e.xi[q][i][k];
              si += gr * e.xi[q][i][k] + gi * e.xr[q][i][k];
            end
          end
          yr[q][o] = sat(sr >>> 8, 16);
          yi[q][o] = sat(si >>> 8, 16);
          pw = (yr[q][o] * yr[q][o] + yi[q][o] * yi[q][o]) >>> 8;
          if (mode == MODE_DD) begin
            er[q][o] = sat(16 * e.rr[q][o] - yr[q][o], 16);
            ei[q][o] = sat(16 * e.ri[q][o] - yi[q][o], 16);
            nr[q][o] = er[q][o];
            ni[q][o] = ei[q][o];
          end else begin
            if (mode == MODE_RDE) begin
              radius = (pw < 85788) ? 32768 : (pw < 224595) ? 163840 : 294912;
            end else begin
              radius = mod16 ? 216269 : 294912;
            end
            dist_v   = sat((radius - pw) >>> 5, 16);
            er[q][o] = sat((yr[q][o] * dist_v) >>> 13, 16);
            ei[q][o] = sat((yi[q][o] * dist_v) >>> 13, 16);
            nr[q][o] = dist_v;
            ni[q][o] = 0;
          end
        end
      end
      for (int f = 0; f < 4; f++) begin
        for (int k = 0; k < N; k++) begin
          longint gr;
          longint gi;
          gr = 0;
          gi = 0;
          for (int q = 0; q < 2; q++) begin
            gr += er[q][f/2] * e.xr[q][f%2][k] + ei[q][f/2] * e.xi[q][f%2][k];
            gi += ei[q][f/2] * e.xr[q][f%2][k] - er[q][f/2] * e.xi[q][f%2][k];
          end
          if (step > 0) begin
            gr = (gr + (64'sd1 <<< (step - 1))) >>> step;
            gi = (gi + (64'sd1 <<< (step - 1))) >>> step;
          end
          u.incr[f][k] = sat(gr, 24);
          u.inci[f][k] = sat(gi, 24);
        end
      end
      esum = 0;
      for (int q = 0; q < 2; q++) begin
        for (int o = 0; o < 2; o++) begin
          esum += nr[q][o] * nr[q][o] + ni[q][o] * ni[q][o];
        end
      end
      esum = esum >>> 12;
      u.energy = (esum > 64'd16777215) ? 64'd16777215 : esum;
      return u;
    endfunction

    function longint round12(input longint value);
      return sat((value + 2048) >>> 12, 12);
    endfunction

    // Advance one cycle with the inputs of that cycle
    function void step(input osd_sched_t s, input osd_ctx_ctl_t ctl_in[NSC],
                       input osd_ctx_cfg_t cfg_in[NSC], input osd_cmd_t cmd_in[NSC],
                       input osd_win_t win_in[NSC], input osd_dd_ref_t ref_in[NSC],
                       input bit load_ok[NSC]);
      bit     clr      [NSC];
      bit     exec     [NSC];
      bit     exec_freq[NSC];
      bit     late     [NSC];
      bit     land     [NSC];
      flight  landing  [NSC];
      bit     issue;
      int     slot_i;
      cap_rec cap;
      post_ev p0_ev    [NSC];
      bit     rot_write[NSC];
      rot_op  rot_w    [NSC];
      bit     rpt_now  [NSC];
      post_ev rpt_ev   [NSC];
      bit     tap_change[NSC];

      for (int c = 0; c < NSC; c++) begin
        clr[c]       = ctl_in[c].clear;
        exec[c]      = 0;
        exec_freq[c] = 0;
        // Held centroid as visible in this cycle, before this cycle's report,
        // against the middle of the span
        late[c]      = $signed(tr_o[c].centroid) > 64 * ((N - 1) / 2 - C);
        land[c]      = 0;
        landing[c]   = null;
        p0_ev[c]     = null;
        rot_write[c] = 0;
        rot_w[c]     = null;
        rpt_now[c]   = 0;
        rpt_ev[c]    = null;
        load_c[c]    = 0;
      end

      // Slot start, capture record and command execution
      if (s.slot_start) begin
        cap_rec r;
        r         = new();
        r.active  = s.next_valid && !clr[s.next_ctx];
        r.capture = s.next_valid;
        r.ctx     = s.next_ctx;
        recs.push_back(r);
        while (recs.size() > LEAD + 1) void'(recs.pop_front());
        serve    = (recs.size() == LEAD + 1) ? recs[0] : null;
        slot_on  = s.now_valid;
        slot_ctx = s.now_ctx;
        slot_t0  = cycle;
        if (s.now_valid && s.now_ctx < NSC) begin
          int c;
          bit busy;
          c = s.now_ctx;
          busy = 0;
          foreach (rots[j]) begin
            if (rots[j].ctx == c && !rots[j].dropped && cycle - rots[j].start <= 4) busy = 1;
          end
          if ((p_init[c] || p_orth[c] || p_freq[c] || p_shift[c] != 0) && !clr[c] && !busy) begin
            exec[c]      = 1;
            exec_freq[c] = p_freq[c];
          end
        end
      end
      cap = (recs.size() > 0) ? recs[$] : null;

      // Issue
      slot_i = int'(cycle - slot_t0);
      issue = 0;
      if (slot_on && slot_i < SC && serve != null && slot_ctx < NSC) begin
        int c;
        c = slot_ctx;
        if (serve.active && serve.ctx == c && slot_i < serve.entry.size()
            && serve.entry[slot_i].paired && serve.entry[slot_i].epoch == epoch[c]
            && (ctl_in[c].mode != MODE_DD || serve.entry[slot_i].current)
            && ctl_in[c].mode != MODE_IDLE && !clr[c] && !(slot_i == 0 && exec[c])) begin
          flight     u;
          osd_mode_e m;
          int        st;
          m = ctl_in[c].mode;
          if (m == MODE_CMA) st = cfg_in[c].mod16 ? cfg_in[c].step_cma_16qam : cfg_in[c].step_cma;
          else if (m == MODE_RDE) st = cfg_in[c].step_rde;
          else st = cfg_in[c].mod16 ? cfg_in[c].step_dd_16qam : cfg_in[c].step_dd;
          u = compute(c, serve.entry[slot_i], m, cfg_in[c].mod16, st);
          u.land = int'(cycle) + L;
          fl.push_back(u);
          issue = 1;
          updates_issued++;
        end else if (serve.active && serve.ctx == c && slot_i < serve.entry.size()
                     && serve.entry[slot_i].paired && ctl_in[c].mode == MODE_DD
                     && !serve.entry[slot_i].current) begin
          n_dd_stale++;
        end
      end

      // Drops by clear and command execution, then landings
      foreach (fl[j]) begin
        if (clr[fl[j].ctx] || exec[fl[j].ctx]) fl[j].dropped = 1;
      end
      foreach (fl[j]) begin
        if (fl[j].land == int'(cycle) && !fl[j].dropped) begin
          land[fl[j].ctx]    = 1;
          landing[fl[j].ctx] = fl[j];
        end
      end
      while (fl.size() > 0 && fl[0].land <= int'(cycle)) void'(fl.pop_front());

      // Rotation, taps read in T + 3 and written at the end of T + 4
      foreach (rots[j]) begin
        if (rots[j].start < cycle && clr[rots[j].ctx]) rots[j].dropped = 1;
      end
      foreach (rots[j]) begin
        rot_op r;
        r = rots[j];
        if (r.dropped) continue;
        if (cycle - r.start == 3) begin
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              longint gr;
              longint gi;
              longint cs;
              longint sn;
              gr = tr[r.ctx][f][k] >>> 8;
              gi = ti[r.ctx][f][k] >>> 8;
              cs = trig(r.index[k], 0);
              sn = trig(r.index[k], 1);
              r.newr[f][k] = sat((gr * cs + gi * sn) >>> 6, 24);
              r.newi[f][k] = sat((gi * cs - gr * sn) >>> 6, 24);
            end
          end
        end
        if (cycle - r.start == 4) begin
          rot_write[r.ctx] = 1;
          rot_w[r.ctx]     = r;
        end
      end
      while (rots.size() > 0 && cycle - rots[0].start >= 4) void'(rots.pop_front());

      // Post-slot work
      foreach (posts[j]) begin
        if (clr[posts[j].ctx]) posts[j].dropped = 1;
      end
      foreach (posts[j]) begin
        post_ev e;
        e = posts[j];
        if (e.dropped) continue;
        if (e.p0 == cycle) begin
          e.taken   = 1;
          e.energy  = energy[e.ctx];
          e.updates = landed[e.ctx];
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              e.tr[f][k] = round12(tr[e.ctx][f][k]);
              e.ti[f][k] = round12(ti[e.ctx][f][k]);
            end
          end
          p0_ev[e.ctx] = e;
        end
        if (e.p0 + 1 == cycle && load_ok[e.ctx]) begin
          load_c[e.ctx] = 1;
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              load_taps_c[f][k].re = 12'(e.tr[f][k]);
              load_taps_c[f][k].im = 12'(e.ti[f][k]);
            end
          end
        end
        if (e.p0 + RPT_OFS == cycle) begin
          rpt_now[e.ctx] = 1;
          rpt_ev[e.ctx]  = e;
        end
      end
      while (posts.size() > 0 && (posts[0].dropped || posts[0].p0 + RPT_OFS <= cycle))
      void'(posts.pop_front());
      if (s.slot_start && s.now_valid && s.now_ctx < NSC && !clr[s.now_ctx]) begin
        post_ev e;
        e            = new();
        e.ctx        = s.now_ctx;
        e.slot_start = cycle;
        e.p0         = cycle + SC + L;
        posts.push_back(e);
      end

      // Registered outputs
      for (int c = 0; c < NSC; c++) begin
        swap_o[c]          = load_c[c];
        rpt_o[c].slot_done = 0;
        rpt_o[c].cmd_done  = (exec[c] && !p_freq[c]) || rot_write[c];
        rpt_o[c].freq_done = rot_write[c];
        tr_o[c].nco_wr     = rot_write[c];
        tr_o[c].cent_valid = 0;
        if (clr[c]) begin
          rpt_o[c] = '0;
          tr_o[c]  = '0;
        end else begin
          if (rot_write[c]) tr_o[c].nco_word = 32'(rot_w[c].word);
          if (rpt_now[c]) begin
            post_ev e;
            longint a[N];
            longint as_sum;
            longint mom;
            longint quo;
            e = rpt_ev[c];
            rpt_o[c].slot_done  = 1;
            rpt_o[c].err_energy = 24'(e.energy);
            rpt_o[c].updates    = 8'(e.updates);
            for (int f = 0; f < 4; f++) begin
              longint dr;
              longint di;
              dr = 0;
              di = 0;
              for (int k = 0; k < N; k++) begin
                dr += e.tr[f][k];
                di += e.ti[f][k];
              end
              rpt_o[c].dc[f].re = 18'(dr);
              rpt_o[c].dc[f].im = 18'(di);
            end
            as_sum = 0;
            mom    = 0;
            for (int k = 0; k < N; k++) begin
              a[k] = 0;
              for (int f = 0; f < 4; f++) a[k] += e.tr[f][k] ** 2 + e.ti[f][k] ** 2;
              as_sum += a[k];
              mom += (k - C) * a[k];
            end
            if (as_sum == 0) begin
              quo = 0;
            end else begin
              quo = ((mom < 0 ? -mom : mom) * 64) / as_sum;
              if (mom < 0) quo = -quo;
            end
            tr_o[c].cent_valid = 1;
            tr_o[c].centroid   = 12'(quo);
            for (int r = 0; r < 2; r++) begin
              rpt_o[c].spread[r] = spread_row(e.tr, e.ti, r);
            end
          end
        end
      end

      // Taps, epoch, word, energy, count, pending
      for (int c = 0; c < NSC; c++) begin
        if (clr[c]) begin
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              tr[c][f][k] = 0;
              ti[c][f][k] = 0;
            end
          end
        end else if (exec[c]) begin
          longint wr[4][N];
          longint wi[4][N];
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              wr[f][k] = p_init[c] ? 0 : tr[c][f][k];
              wi[f][k] = p_init[c] ? 0 : ti[c][f][k];
            end
          end
          if (p_init[c]) begin
            wr[0][C+parity[c]] = 64'sh400000;
            wr[3][C+parity[c]] = 64'sh400000;
          end
          if (p_orth[c]) begin
            longint sr[4][N];
            longint si[4][N];
            sr = wr;
            si = wi;
            // mirror about the centre tap, zero past the mirrored end
            for (int k = 0; k < N; k++) begin
              wr[2][k] = (k <= 2 * C) ? sat(-sr[1][2*C-k], 24) : 0;
              wi[2][k] = (k <= 2 * C) ? si[1][2*C-k] : 0;
              wr[3][k] = (k <= 2 * C) ? sr[0][2*C-k] : 0;
              wi[3][k] = (k <= 2 * C) ? sat(-si[0][2*C-k], 24) : 0;
            end
          end
          // The early row is delayed, or the other row advanced after a late centroid
          for (int early = 0; early < 2; early++) begin
            if (p_shift[c][early] && !late[c]) begin
              rows_delayed++;
              for (int f = 2 * early; f < 2 * early + 2; f++) begin
                for (int k = N - 1; k >= 0; k--) begin
                  wr[f][k] = (k >= 2) ? wr[f][k-2] : 0;
                  wi[f][k] = (k >= 2) ? wi[f][k-2] : 0;
                end
              end
            end else if (p_shift[c][early]) begin
              rows_advanced++;
              for (int f = 2 - 2 * early; f < 4 - 2 * early; f++) begin
                for (int k = 0; k < N; k++) begin
                  wr[f][k] = (k < N - 2) ? wr[f][k+2] : 0;
                  wi[f][k] = (k < N - 2) ? wi[f][k+2] : 0;
                end
              end
            end
          end
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              tr[c][f][k] = wr[f][k];
              ti[c][f][k] = wi[f][k];
            end
          end
        end else if (rot_write[c]) begin
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              tr[c][f][k] = rot_w[c].newr[f][k];
              ti[c][f][k] = rot_w[c].newi[f][k];
            end
          end
        end else if (land[c]) begin
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              tr[c][f][k] = sat(tr[c][f][k] + landing[c].incr[f][k], 24);
              ti[c][f][k] = sat(ti[c][f][k] + landing[c].inci[f][k], 24);
            end
          end
        end

        if (clr[c]) begin
          epoch[c]  = 0;
          word[c]   = 0;
          energy[c] = 0;
          landed[c] = 0;
        end else begin
          if (exec_freq[c]) begin
            rot_op  r;
            longint dw;
            r = new();
            r.ctx = c;
            r.start = cycle;
            r.word = p_word[c];
            dw = ((p_word[c] - word[c]) & 64'hffffffff) >> 16;
            for (int k = 0; k < N; k++) begin
              r.index[k] = int'(((((dw * (k - C)) & 64'hffff) + 128) >> 8) & 255);
            end
            rots.push_back(r);
            epoch[c] = (epoch[c] + 1) % 8;
            word[c]  = p_word[c];
          end else if (ctl_in[c].cma_entry) begin
            word[c] = 0;
          end
          if (land[c]) begin
            energy[c] = energy[c] + ((landing[c].energy - energy[c]) >>> 6);
          end
          if (p0_ev[c] != null) begin
            landed[c] = land[c] ? 1 : 0;
          end else if (land[c] && landed[c] < 255) begin
            landed[c]++;
          end
        end

        if (clr[c]) begin
          p_init[c]  = 0;
          p_orth[c]  = 0;
          p_freq[c]  = 0;
          p_shift[c] = 0;
          p_word[c]  = 0;
        end else begin
          if (exec[c]) begin
            p_init[c]  = 0;
            p_orth[c]  = 0;
            p_freq[c]  = 0;
            p_shift[c] = 0;
          end
          p_init[c] |= cmd_in[c].init;
          p_orth[c] |= cmd_in[c].orth;
          p_freq[c] |= cmd_in[c].apply_freq;
          p_shift[c] |= cmd_in[c].shift_row;
          if (cmd_in[c].apply_freq) p_word[c] = cmd_in[c].freq;
          // an entry to CMA keeps only the init command
          if (ctl_in[c].cma_entry) begin
            if (p_orth[c] || p_freq[c] || p_shift[c] != 0) n_cma_drops++;
            p_orth[c]  = 0;
            p_freq[c]  = 0;
            p_shift[c] = 0;
          end
        end
      end

      // Tap changes of the cycle, section 7.5
      for (int c = 0; c < NSC; c++) tap_change[c] = !clr[c] && (exec[c] || rot_write[c]);

      // Pairing against the records as they were at the start of the cycle
      foreach (recs[j]) begin
        cap_rec r;
        r = recs[j];
        if (r.active && r.ctx < NSC && ref_in[r.ctx].valid && !clr[r.ctx] && r.entry.size() > 0) begin
          int off;
          off = (int'(ref_in[r.ctx].tag.beat_idx) - r.entry[0].beat) & (BPS - 1);
          if (off < r.entry.size() && r.entry[off].beat == int'(ref_in[r.ctx].tag.beat_idx)
              && r.entry[off].epoch == int'(ref_in[r.ctx].tag.nco_epoch)) begin
            r.entry[off].paired = 1;
            for (int q = 0; q < 2; q++) begin
              for (int o = 0; o < 2; o++) begin
                r.entry[off].rr[q][o] = ref_in[r.ctx].ref_rot[q][o].re;
                r.entry[off].ri[q][o] = ref_in[r.ctx].ref_rot[q][o].im;
              end
            end
          end
        end
      end

      // Capture into the record of the current slot
      if (cap != null && cap.capture && cap.ctx < NSC && !clr[cap.ctx]
          && win_in[cap.ctx].valid && cap.entry.size() < SC) begin
        cap_entry e;
        e = new();
        e.beat = win_in[cap.ctx].tag.beat_idx;
        e.epoch = win_in[cap.ctx].tag.nco_epoch;
        e.paired = 0;
        e.current = !tap_change[cap.ctx] && (!stale[cap.ctx] || (armed[cap.ctx]
                    && win_in[cap.ctx].tag.bank == fresh_bank[cap.ctx]));
        for (int q = 0; q < 2; q++) begin
          for (int i = 0; i < 2; i++) begin
            for (int k = 0; k < N; k++) begin
              e.xr[q][i][k] = win_in[cap.ctx].win[q][i][k].re;
              e.xi[q][i][k] = win_in[cap.ctx].win[q][i][k].im;
            end
          end
        end
        cap.entry.push_back(e);
      end

      // Stale flag, armed flag and bank of the current taps
      for (int c = 0; c < NSC; c++) begin
        bit match;
        match = armed[c] && win_in[c].tag.bank == fresh_bank[c];
        if (clr[c]) begin
          stale[c]       = 0;
          armed[c]       = 0;
          fresh_bank[c]  = 0;
          change_prev[c] = 0;
          continue;
        end
        if (tap_change[c]) begin
          stale[c] = 1;
          armed[c] = 0;
          foreach (recs[j]) begin
            if (recs[j].ctx == c) begin
              foreach (recs[j].entry[i]) recs[j].entry[i].current = 0;
            end
          end
        end else if (stale[c]) begin
          if (load_c[c] && !change_prev[c]) begin
            armed[c]      = 1;
            fresh_bank[c] = !active[c];
          end
          if (win_in[c].valid && match) begin
            stale[c] = 0;
            n_fresh++;
          end
        end
        change_prev[c] = tap_change[c];
      end

      // Clear drops buffered windows and the capture in progress
      foreach (recs[j]) begin
        if (recs[j].ctx < NSC && clr[recs[j].ctx]) begin
          recs[j].active  = 0;
          recs[j].capture = 0;
        end
      end

      cycle++;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stimulus: scheduler, lanes, commands and control
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    int     beat;
    int     epoch;
    int     rr[2][2];
    int     ri[2][2];
  } ref_item_t;

  class stim_gen;
    // Knobs
    int        p_next;  // percent of decided slots
    int        p_recheck;  // percent of owners dropped at recheck
    int        p_beat;  // percent of cycles with a beat
    int        p_ref_miss;  // percent of references lost
    int        p_ref_epoch;  // percent of references with a wrong epoch
    int        ref_jitter;  // extra reference delay, cycles
    int        p_cmd_mil;  // commands per thousand cycles per context
    int        p_clear_mil;  // clears per ten thousand cycles per context
    int        p_mode_mil;  // mode changes per ten thousand cycles
    int        p_load_ok;  // percent of cycles with load_ok
    int        sample_amp;
    bit        directed;  // convergence runs: channel samples and ideal references
    bit        bank_refs;  // directed references sliced from the lane bank output
    bit        init_once;  // one init command at the first cycle
    bit  [1:0] shift_once;  // one shift_row command of only_ctx at the next cycle
    int        only_ctx;

    // State
    longint    cycle;
    int        decided_valid                                                       [  $];
    int        decided_ctx                                                         [  $];
    int        beat                                                                [NSC];
    int        lane_epoch                                                          [NSC];
    longint    epoch_due                                                           [NSC] [$];
    ref_item_t refs                                                                [NSC] [$];
    osd_mode_e mode                                                                [NSC];

    // Lane banks as osd_mimo keeps them: load into the inactive bank, swap,
    // and the bank of a window is the one active when its beat entered
    bit        active                                                              [NSC];
    bit        rsp_active                                                          [NSC];
    bit        entry_bank                                                          [NSC];
    int        bank_re                                                             [NSC] [2][4][N];
    int        bank_im                                                             [NSC] [2][4][N];

    // Directed channel
    real       h_re                                                                [  2] [2];
    real       h_im                                                                [  2] [2];
    real       scale;
    bit        mod16_dir;
    int        sym_re                                                              [  2] [$];
    int        sym_im                                                              [  2] [$];

    function new();
      cycle = 0;
      for (int c = 0; c < NSC; c++) begin
        beat[c]       = 0;
        lane_epoch[c] = 0;
        mode[c]       = MODE_CMA;
      end
      directed   = 0;
      bank_refs  = 0;
      init_once  = 0;
      shift_once = 0;
      only_ctx   = 0;
      for (int c = 0; c < NSC; c++) clear_banks(c);
    endfunction

    function void clear_banks(input int c);
      active[c]     = 0;
      rsp_active[c] = 0;
      entry_bank[c] = 0;
      for (int b = 0; b < 2; b++) begin
        for (int f = 0; f < 4; f++) begin
          for (int k = 0; k < N; k++) begin
            bank_re[c][b][f][k] = 0;
            bank_im[c][b][f][k] = 0;
          end
        end
      end
    endfunction

    // A load writes the bank that is inactive in its cycle
    function void load_bank(input int c, input osd_tap_t [3:0][N-1:0] taps);
      for (int f = 0; f < 4; f++) begin
        for (int k = 0; k < N; k++) begin
          bank_re[c][!rsp_active[c]][f][k] = int'(taps[f][k].re);
          bank_im[c][!rsp_active[c]][f][k] = int'(taps[f][k].im);
        end
      end
    endfunction

    // Nearest constellation level of one dimension at D = 128
    function int slice(input int value, input bit mod16);
      if (!mod16) return (value >= 0) ? 384 : -384;
      if (value >= 256) return 384;
      if (value >= 0) return 128;
      if (value >= -256) return -128;
      return -384;
    endfunction

    function int level(input bit mod16);
      int v;
      if (mod16) begin
        v = $urandom_range(3);
        return (v == 0) ? -384 : (v == 1) ? -128 : (v == 2) ? 128 : 384;
      end
      return $urandom_range(1) ? 384 : -384;
    endfunction

    // Symbol n of polarization pol, drawn on first use
    function void ensure_symbols(input int upto);
      while (sym_re[0].size() <= upto) begin
        for (int p = 0; p < 2; p++) begin
          sym_re[p].push_back(level(mod16_dir));
          sym_im[p].push_back(level(mod16_dir));
        end
      end
    endfunction

    // Channel sample m (two per symbol) of polarization pol
    function void channel_sample(input int m, input int pol, output int sr, output int si);
      real ar;
      real ai;
      ar = 0.0;
      ai = 0.0;
      if (m < 0) begin
        sr = 0;
        si = 0;
        return;
      end
      ensure_symbols(m / 2 + 1);
      for (int p = 0; p < 2; p++) begin
        real tr_;
        real ti_;
        if (m % 2 == 0) begin
          tr_ = real'(sym_re[p][m/2]);
          ti_ = real'(sym_im[p][m/2]);
        end else begin
          tr_ = 0.5 * real'(sym_re[p][m/2] + sym_re[p][m/2+1]);
          ti_ = 0.5 * real'(sym_im[p][m/2] + sym_im[p][m/2+1]);
        end
        ar += h_re[pol][p] * tr_ - h_im[pol][p] * ti_;
        ai += h_re[pol][p] * ti_ + h_im[pol][p] * tr_;
      end
      sr = int'($floor(scale * ar + 0.5));
      si = int'($floor(scale * ai + 0.5));
    endfunction

    // Drive the inputs of one cycle; nco_wr is the DUT output seen in this cycle
    function void drive(ref osd_sched_t s, ref osd_ctx_ctl_t ctl_o[NSC],
                        ref osd_ctx_cfg_t cfg_o[NSC], ref osd_cmd_t cmd_o[NSC],
                        ref osd_win_t win_o[NSC], ref osd_dd_ref_t ref_o[NSC], ref bit load_ok[NSC],
                        input bit nco_wr[NSC], input bit swap_seen[NSC]);
      s = '0;
      if (cycle % SC == 0) begin
        int nv;
        int nc;
        s.slot_start = 1;
        s.slot_idx = 4'((cycle / SC) % 16);
        nv = directed ? 1 : ($urandom_range(99) < p_next);
        nc = directed ? only_ctx : $urandom_range(NSC - 1);
        s.next_valid = nv[0];
        s.next_ctx = CTX_W'(nc);
        decided_valid.push_back(nv);
        decided_ctx.push_back(nc);
        if (decided_valid.size() > LEAD) begin
          int ov;
          int oc;
          ov = decided_valid.pop_front();
          oc = decided_ctx.pop_front();
          if (ov != 0 && (directed || $urandom_range(99) >= p_recheck)) begin
            s.now_valid = 1;
            s.now_ctx   = CTX_W'(oc);
          end
        end
      end

      for (int c = 0; c < NSC; c++) begin
        ctl_o[c].clear     = 0;
        ctl_o[c].cma_entry = 0;
        cmd_o[c]           = '0;
        if (!directed) begin
          if ($urandom_range(9999) < p_clear_mil) ctl_o[c].clear = 1;
          if ($urandom_range(9999) < p_mode_mil) begin
            mode[c] = osd_mode_e'($urandom_range(3));
            cfg_o[c].mod16 = $urandom_range(1);
          end
          if ($urandom_range(9999) < 10) ctl_o[c].cma_entry = 1;
          if ($urandom_range(999) < p_cmd_mil) begin
            int pick;
            pick = $urandom_range(4);
            case (pick)
              0: cmd_o[c].init = 1;
              1: cmd_o[c].orth = 1;
              2: begin
                cmd_o[c].apply_freq = 1;
                cmd_o[c].freq       = $urandom();
              end
              3: cmd_o[c].shift_row = 2'($urandom_range(1, 3));
              default: begin
                cmd_o[c].init = 1;
                cmd_o[c].orth = 1;
                cmd_o[c].apply_freq = 1;
                cmd_o[c].freq = $urandom();
              end
            endcase
          end
        end
        if (init_once && c == only_ctx) begin
          cmd_o[c].init = 1;
          init_once     = 0;
        end
        if (shift_once != 0 && c == only_ctx) begin
          cmd_o[c].shift_row = shift_once;
          shift_once         = 0;
        end
        ctl_o[c].mode = mode[c];
        ctl_o[c].state = LOCK_CMA;
        load_ok[c] = ($urandom_range(99) < p_load_ok);

        // Lane epoch follows nco_wr after the lane latency
        if (nco_wr[c]) epoch_due[c].push_back(cycle + TR_LAT + MIMO_LAT);
        while (epoch_due[c].size() > 0 && epoch_due[c][0] <= cycle) begin
          void'(epoch_due[c].pop_front());
          lane_epoch[c] = (lane_epoch[c] + 1) % 8;
        end
        if (ctl_o[c].clear) begin
          lane_epoch[c] = 0;
          epoch_due[c].delete();
          refs[c].delete();
        end

        // Window of this cycle
        win_o[c] = '0;
        if ((!directed || c == only_ctx) && $urandom_range(99) < p_beat && !ctl_o[c].clear) begin
          ref_item_t item;
          win_o[c].valid         = 1;
          win_o[c].tag.beat_idx  = 12'(beat[c]);
          win_o[c].tag.sof       = (beat[c] == 0);
          win_o[c].tag.nco_epoch = 3'(lane_epoch[c]);
          win_o[c].tag.bank      = entry_bank[c];
          for (int q = 0; q < 2; q++) begin
            int j;
            j = (beat[c] % (P / 2)) + q * (P / 2);
            for (int pol = 0; pol < 2; pol++) begin
              for (int k = 0; k < N; k++) begin
                int sr;
                int si;
                if (directed) begin
                  channel_sample(2 * (beat[c] * P + j) - k, pol, sr, si);
                end else begin
                  sr = $urandom_range(2 * sample_amp) - sample_amp;
                  si = $urandom_range(2 * sample_amp) - sample_amp;
                end
                win_o[c].win[q][pol][k].re = 10'(sr);
                win_o[c].win[q][pol][k].im = 10'(si);
              end
              if (directed && !bank_refs) begin
                int n;
                n = beat[c] * P + j - C / 2;
                ensure_symbols(n < 0 ? 0 : n);
                item.rr[q][pol] = (n < 0) ? 0 : sym_re[pol][n];
                item.ri[q][pol] = (n < 0) ? 0 : sym_im[pol][n];
              end else if (!directed) begin
                item.rr[q][pol] = $urandom_range(800) - 400;
                item.ri[q][pol] = $urandom_range(800) - 400;
              end
            end
          end
          // The lane's decision on its own output of this beat
          if (directed && bank_refs) begin
            for (int q = 0; q < 2; q++) begin
              for (int o = 0; o < 2; o++) begin
                longint ar;
                longint ai;
                ar = 0;
                ai = 0;
                for (int pol = 0; pol < 2; pol++) begin
                  for (int k = 0; k < N; k++) begin
                    longint hr;
                    longint hi;
                    longint xr;
                    longint xi;
                    hr = bank_re[c][entry_bank[c]][2*o+pol][k];
                    hi = bank_im[c][entry_bank[c]][2*o+pol][k];
                    xr = longint'($signed(win_o[c].win[q][pol][k].re));
                    xi = longint'($signed(win_o[c].win[q][pol][k].im));
                    ar += hr * xr - hi * xi;
                    ai += hr * xi + hi * xr;
                  end
                end
                item.rr[q][o] = slice(int'(sat((ar + 128) >>> 8, 12)), mod16_dir);
                item.ri[q][o] = slice(int'(sat((ai + 128) >>> 8, 12)), mod16_dir);
              end
            end
          end
          item.due   = cycle + PAIR_LAT - 1 + (directed ? 0 : $urandom_range(ref_jitter));
          item.beat  = beat[c];
          item.epoch = lane_epoch[c];
          if (!directed && $urandom_range(99) < p_ref_epoch) item.epoch = (item.epoch + 1) % 8;
          if (refs[c].size() > 0 && refs[c][$].due > item.due) item.due = refs[c][$].due + 1;
          if (directed || $urandom_range(99) >= p_ref_miss) refs[c].push_back(item);
          beat[c] = (beat[c] + 1) % BPS;
        end

        // Reference of an earlier beat
        ref_o[c] = '0;
        if (refs[c].size() > 0 && refs[c][0].due <= cycle) begin
          ref_item_t item;
          item                   = refs[c].pop_front();
          ref_o[c].valid         = 1;
          ref_o[c].tag.beat_idx  = 12'(item.beat);
          ref_o[c].tag.nco_epoch = 3'(item.epoch);
          for (int q = 0; q < 2; q++) begin
            for (int pol = 0; pol < 2; pol++) begin
              ref_o[c].ref_rot[q][pol].re = 12'(item.rr[q][pol]);
              ref_o[c].ref_rot[q][pol].im = 12'(item.ri[q][pol]);
            end
          end
        end

        // Bank of this cycle, then the swap and the clear at its end
        if (ctl_o[c].clear) begin
          bit held;
          held = active[c];
          clear_banks(c);
          rsp_active[c] = held;
        end else begin
          rsp_active[c] = active[c];
          entry_bank[c] = active[c];
          if (swap_seen[c]) active[c] = !active[c];
        end
      end
      cycle++;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  upd_model                  model;
  stim_gen                   gen;
  int                        errors;
  longint                    total_cycles;
  int                        slot_done_seen;
  int                        loads_seen;
  int                        cmd_done_seen;
  int                        freq_done_seen;
  int                        spread_seen    [4];
  longint                    energy_trace   [NSC] [$];
  osd_tap_t     [3:0][N-1:0] last_load      [NSC];

  osd_sched_t                s_in;
  osd_ctx_ctl_t              ctl_in         [NSC];
  osd_ctx_cfg_t              cfg_in         [NSC];
  osd_cmd_t                  cmd_in         [NSC];
  osd_win_t                  win_in         [NSC];
  osd_dd_ref_t               ref_in         [NSC];
  bit                        load_ok_in     [NSC];
  bit                        nco_wr_seen    [NSC];
  bit                        swap_seen      [NSC];

  task automatic check(input string what, input longint got, input longint exp);
    if (got != exp) begin
      errors++;
      if (errors < 20) begin
        $display("MISMATCH cycle %0d %s: got %0d expected %0d", model.cycle, what, got, exp);
      end
    end
  endtask

  task automatic run_cycles(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int c = 0; c < NSC; c++) begin
        nco_wr_seen[c] = tr_ctl[c].nco_wr;
        swap_seen[c]   = bank_req[c].swap;
      end

      // Registered outputs against the model
      for (int c = 0; c < NSC; c++) begin
        if (rpt[c] !== model.rpt_o[c]) begin
          errors++;
          if (errors < 20) begin
            $display("MISMATCH cycle %0d rpt[%0d]: got %h expected %h", model.cycle, c, rpt[c],
                     model.rpt_o[c]);
          end
        end
        if (tr_ctl[c] !== model.tr_o[c]) begin
          errors++;
          if (errors < 20) begin
            $display("MISMATCH cycle %0d tr_ctl[%0d]: got %h expected %h", model.cycle, c,
                     tr_ctl[c], model.tr_o[c]);
          end
        end
        check($sformatf("swap[%0d]", c), bank_req[c].swap, model.swap_o[c]);
        if (rpt[c].slot_done) begin
          slot_done_seen++;
          spread_seen[rpt[c].spread]++;
          energy_trace[c].push_back(rpt[c].err_energy);
        end
        if (rpt[c].cmd_done) cmd_done_seen++;
        if (rpt[c].freq_done) freq_done_seen++;
      end

      gen.drive(s_in, ctl_in, cfg_in, cmd_in, win_in, ref_in, load_ok_in, nco_wr_seen, swap_seen);
      sched = s_in;
      for (int c = 0; c < NSC; c++) begin
        ctl[c]              = ctl_in[c];
        ctx_cfg[c]          = cfg_in[c];
        cmd[c]              = cmd_in[c];
        win[c]              = win_in[c];
        dd_ref[c]           = ref_in[c];
        bank_rsp[c]         = '0;
        bank_rsp[c].load_ok = load_ok_in[c];
        bank_rsp[c].active  = gen.rsp_active[c];
        model.active[c]     = gen.rsp_active[c];
        // The parity changes at random, as at any CMA entry of the lane
        if ($urandom_range(63) == 0) ted_parity[c] = ~ted_parity[c];
        model.parity[c] = ted_parity[c];
      end
      #1;
      model.step(s_in, ctl_in, cfg_in, cmd_in, win_in, ref_in, load_ok_in);
      for (int c = 0; c < NSC; c++) begin
        check($sformatf("load[%0d]", c), bank_req[c].load, model.load_c[c]);
        if (model.load_c[c] && bank_req[c].load) begin
          loads_seen++;
          last_load[c] = bank_req[c].taps;
          gen.load_bank(c, bank_req[c].taps);
          for (int f = 0; f < 4; f++) begin
            for (int k = 0; k < N; k++) begin
              check($sformatf("taps[%0d][%0d][%0d]", c, f, k), longint'(bank_req[c].taps[f][k]),
                    longint'(model.load_taps_c[f][k]));
            end
          end
        end
      end
      total_cycles++;
    end
  endtask

  task automatic do_reset();
    rst_n    = 1'b0;
    sched    = '0;
    ctl      = '0;
    cmd      = '0;
    win      = '0;
    dd_ref   = '0;
    bank_rsp = '0;
    model    = new();
    gen      = new();
    for (int c = 0; c < NSC; c++) begin
      cfg_in[c]                = '0;
      cfg_in[c].step_cma       = 5'd9;
      cfg_in[c].step_rde       = 5'd9;
      cfg_in[c].step_dd        = 5'd8;
      cfg_in[c].step_cma_16qam = 5'd9;
      cfg_in[c].step_dd_16qam  = 5'd8;
      ctx_cfg[c]               = cfg_in[c];
      energy_trace[c].delete();
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Spread flag at its boundary, on a second osd_upd_post
  // ---------------------------------------------------------------------------
  localparam int POST_STAGES = 16 + NS;

  logic                      pd_settled = 1'b0;
  logic                      pd_start;
  osd_mtap_t [3:0][N-1:0]    pd_taps;
  logic                      pd_load_valid;
  logic      [CTX_W-1:0]     pd_load_ctx;
  osd_tap_t  [3:0][N-1:0]    pd_load_taps;
  logic                      pd_rpt_valid;
  logic      [CTX_W-1:0]     pd_rpt_ctx;
  osd_dc_t   [3:0]           pd_rpt_dc;
  logic      [ENERGY_W-1:0]  pd_rpt_energy;
  logic      [7:0]           pd_rpt_updates;
  logic signed [CENT_W-1:0]  pd_rpt_centroid;
  logic      [1:0]           pd_rpt_spread;

  osd_upd_post #(
      .CFG(CFG)
  ) u_post_dir (
      .clk          (clk),
      .rst_n        (rst_n),
      .settled      (pd_settled),
      .start_valid  (pd_start),
      .start_ctx    (CTX_W'(0)),
      .start_taps   (pd_taps),
      .start_energy ('0),
      .start_updates('0),
      .clear        ('0),
      .load_valid   (pd_load_valid),
      .load_ctx     (pd_load_ctx),
      .load_taps    (pd_load_taps),
      .rpt_valid    (pd_rpt_valid),
      .rpt_ctx      (pd_rpt_ctx),
      .rpt_dc       (pd_rpt_dc),
      .rpt_energy   (pd_rpt_energy),
      .rpt_updates  (pd_rpt_updates),
      .rpt_centroid (pd_rpt_centroid),
      .rpt_spread   (pd_rpt_spread)
  );

  initial pd_start = 1'b0;

  // Rounded tap value t placed exactly, h = 4096 t
  task automatic post_case(input string what, input longint tre[4][N], input longint tim[4][N]);
    bit [1:0] expected;
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < N; k++) begin
        pd_taps[f][k].re = MTAP_W'(tre[f][k] * 4096);
        pd_taps[f][k].im = MTAP_W'(tim[f][k] * 4096);
      end
    end
    for (int r = 0; r < 2; r++) expected[r] = spread_row(tre, tim, r);
    @(negedge clk);
    pd_start = 1'b1;
    @(negedge clk);
    pd_start = 1'b0;
    for (int n = 0; n < POST_STAGES - 1; n++) begin
      if (pd_rpt_valid) break;
      @(negedge clk);
    end
    if (!pd_rpt_valid) begin
      errors++;
      $display("post %s: no report after %0d cycles", what, POST_STAGES);
    end else if (pd_rpt_spread !== expected) begin
      errors++;
      $display("post %s: spread %b expected %b", what, pd_rpt_spread, expected);
    end else begin
      $display("post %s: spread %b", what, pd_rpt_spread);
    end
  endtask

  task automatic post_directed();
    longint tre[4][N];
    longint tim[4][N];
    pd_taps = '0;
    do_reset();
    repeat (POST_STAGES + 4) @(posedge clk);
    pd_settled = 1'b1;

    // Row X on one tap, row Y empty
    tre = '{default: 0};
    tim = '{default: 0};
    tre[0][C] = 1024;
    tim[1][C] = -300;
    post_case("single tap", tre, tim);
    if (pd_rpt_spread != 2'b00) errors++;

    // 4 max = 3 sum exactly is not spread (energies 900 and 300)
    tre[0][C] = 30;
    tim[1][C] = 0;
    tre[0][C+1] = 10;
    tim[0][C+1] = 10;
    tre[1][C+1] = 10;
    post_case("boundary X", tre, tim);
    if (pd_rpt_spread != 2'b00) errors++;

    // One unit more energy off the peak is spread (900 and 301)
    tim[1][C-1] = 1;
    post_case("boundary X plus one", tre, tim);
    if (pd_rpt_spread != 2'b01) errors++;

    // Row Y at the same boundary from filters 2 and 3, X back on one tap
    tre = '{default: 0};
    tim = '{default: 0};
    tre[0][C] = 2047;
    tim[3][C] = -1500;
    tre[2][C+1] = 800;
    tim[2][C+1] = 300;
    tre[3][C+1] = -100;
    tim[3][C+1] = 100;
    post_case("boundary Y", tre, tim);
    if (pd_rpt_spread != 2'b00) errors++;
    tre[2][C-1] = -1;
    post_case("boundary Y plus one", tre, tim);
    if (pd_rpt_spread != 2'b10) errors++;

    // Both rows spread over two equal taps, full scale
    tre = '{default: 0};
    tim = '{default: 0};
    for (int f = 0; f < 4; f++) begin
      tre[f][0]   = -2048;
      tim[f][0]   = -2048;
      tre[f][N-1] = -2048;
      tim[f][N-1] = -2048;
    end
    post_case("full scale pair", tre, tim);
    if (pd_rpt_spread != 2'b11) errors++;

    // Every tap at full scale, sums at their largest
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < N; k++) begin
        tre[f][k] = -2048;
        tim[f][k] = -2048;
      end
    end
    post_case("full scale all", tre, tim);
    if (pd_rpt_spread != 2'b11) errors++;
  endtask

  // Tap of the last load as a real number
  function automatic real tap_real(input int c, input int f, input int k, input bit imag);
    return imag ? real'(last_load[c][f][k].im) / 256.0 : real'(last_load[c][f][k].re) / 256.0;
  endfunction

  // Output SNR in dB of the last loaded taps of context c on fresh channel samples
  function automatic real eq_snr(input int c);
    real sig;
    real err;
    sig = 0.0;
    err = 0.0;
    for (int n = 2000; n < 2400; n++) begin
      for (int o = 0; o < 2; o++) begin
        real yr;
        real yi;
        yr = 0.0;
        yi = 0.0;
        for (int i = 0; i < 2; i++) begin
          for (int k = 0; k < N; k++) begin
            int  sr;
            int  si;
            real hr;
            real hi;
            gen.channel_sample(2 * n - k, i, sr, si);
            hr = tap_real(c, 2 * o + i, k, 0);
            hi = tap_real(c, 2 * o + i, k, 1);
            yr += hr * real'(sr) - hi * real'(si);
            yi += hr * real'(si) + hi * real'(sr);
          end
        end
        gen.ensure_symbols(n);
        sig += real'(gen.sym_re[o][n-C/2]) ** 2 + real'(gen.sym_im[o][n-C/2]) ** 2;
        err += (yr - real'(gen.sym_re[o][n-C/2])) ** 2 + (yi - real'(gen.sym_im[o][n-C/2])) ** 2;
      end
    end
    return 10.0 * $log10(sig / (err + 1.0e-9));
  endfunction

  // DD from the centre spike on a 16QAM channel that mixes the polarizations,
  // context 0 alone, with ideal references
  task automatic dd_converge();
    real th;
    real ph;
    do_reset();
    gen.directed            = 1;
    gen.only_ctx            = 0;
    gen.p_beat              = 100;
    gen.p_load_ok           = 100;
    gen.mod16_dir           = 1;
    gen.scale               = 0.2;
    th                      = 0.5;
    ph                      = 0.3;
    gen.h_re[0][0]          = $cos(th);
    gen.h_im[0][0]          = 0.0;
    gen.h_re[0][1]          = -$sin(th) * $cos(ph);
    gen.h_im[0][1]          = -$sin(th) * $sin(ph);
    gen.h_re[1][0]          = $sin(th) * $cos(ph);
    gen.h_im[1][0]          = -$sin(th) * $sin(ph);
    gen.h_re[1][1]          = $cos(th);
    gen.h_im[1][1]          = 0.0;
    gen.mode[0]             = MODE_DD;
    cfg_in[0].mod16         = 1;
    cfg_in[0].step_dd       = 5'd8;
    cfg_in[0].step_dd_16qam = 5'd8;
    gen.init_once           = 1;
    run_cycles(6000);
  endtask

  initial begin
    int  cma_step;
    int  cma_cycles;
    real snr;
    if (!$value$plusargs("cma_step=%d", cma_step)) cma_step = 8;
    if (!$value$plusargs("cma_cycles=%d", cma_cycles)) cma_cycles = 12000;
    errors = 0;
    total_cycles = 0;
    slot_done_seen = 0;
    loads_seen = 0;
    cmd_done_seen = 0;
    freq_done_seen = 0;
    spread_seen = '{default: 0};
    void'($urandom(32'd20261220));

    // Random traffic, commands and clears
    do_reset();
    gen.p_next      = 75;
    gen.p_recheck   = 10;
    gen.p_beat      = 95;
    gen.p_ref_miss  = 3;
    gen.p_ref_epoch = 2;
    gen.ref_jitter  = 4;
    gen.p_cmd_mil   = 4;
    gen.p_clear_mil = 6;
    gen.p_mode_mil  = 20;
    gen.p_load_ok   = 85;
    gen.sample_amp  = 120;
    for (int c = 0; c < NSC; c++) begin
      cfg_in[c].step_cma = 5'd12;
      cfg_in[c].step_rde = 5'd12;
      cfg_in[c].step_dd = 5'd10;
      cfg_in[c].step_cma_16qam = 5'd11;
      cfg_in[c].step_dd_16qam = 5'd11;
    end
    run_cycles(120000);
    $display(
        "random: %0d cycles, %0d updates, %0d reports, %0d loads, %0d commands, %0d apply-frequency, %0d errors",
        total_cycles, model.updates_issued, slot_done_seen, loads_seen, cmd_done_seen,
        freq_done_seen, errors);
    $display("random: %0d rows delayed, %0d rows advanced, %0d commands dropped at an entry to CMA",
             model.rows_delayed, model.rows_advanced, model.n_cma_drops);
    $display("random: %0d DD updates refused on stale windows, %0d returns to current windows",
             model.n_dd_stale, model.n_fresh);
    $display("random: spread flags 00 %0d, 01 %0d, 10 %0d, 11 %0d", spread_seen[0],
             spread_seen[1], spread_seen[2], spread_seen[3]);
    if (spread_seen[0] < 20 || spread_seen[1] + spread_seen[2] + spread_seen[3] < 20) begin
      $display("random run reached too few reports with and without a spread flag");
      errors++;
    end
    if (model.updates_issued < 1000 || slot_done_seen < 500 || freq_done_seen < 5
        || model.rows_delayed < 5 || model.rows_advanced < 5 || model.n_cma_drops < 5
        || model.n_dd_stale < 20 || model.n_fresh < 20) begin
      $display("random run made too little traffic");
      errors++;
    end

    // DD convergence from the centre spike toward the inverse channel
    begin
      longint first_e;
      longint last_e;
      dd_converge();
      first_e = 0;
      foreach (energy_trace[0][j]) if (energy_trace[0][j] > first_e) first_e = energy_trace[0][j];
      last_e = energy_trace[0][$];
      $display("dd: energy %0d -> %0d, centre taps xx (%f,%f) xy (%f,%f)", first_e, last_e,
               tap_real(0, 0, C, 0), tap_real(0, 0, C, 1), tap_real(0, 1, C, 0), tap_real(
               0, 1, C, 1));
      // T/2 taps leave the optimum non-unique, so the equalized output is judged
      snr = eq_snr(0);
      $display("dd: output SNR of the loaded 12-bit taps %f dB", snr);
      if (snr < 30.0 || last_e * 100 > first_e) begin
        $display("dd convergence failed");
        errors++;
      end
    end

    // DD through a row shift, with the references sliced from the lane's own
    // bank output as osd_cpr gives them. The shifted row must keep its taps.
    begin
      int     shift_at;
      longint settled_e;
      longint peak_e;
      real    main_before;
      real    main_after;
      dd_converge();
      gen.bank_refs = 1;
      run_cycles(1000);
      settled_e = 0;
      for (int j = energy_trace[0].size() - 8; j < energy_trace[0].size(); j++) begin
        if (energy_trace[0][j] > settled_e) settled_e = energy_trace[0][j];
      end
      main_before = $sqrt(tap_real(0, 3, C, 0) ** 2 + tap_real(0, 3, C, 1) ** 2);
      shift_at = energy_trace[0].size();
      gen.shift_once = 2'b10;
      run_cycles(3000);
      peak_e = 0;
      for (int j = shift_at; j < energy_trace[0].size(); j++) begin
        if (energy_trace[0][j] > peak_e) peak_e = energy_trace[0][j];
      end
      main_after = $sqrt(tap_real(0, 3, C + 2, 0) ** 2 + tap_real(0, 3, C + 2, 1) ** 2);
      $display("shift: %0d rows delayed, energy %0d before, peak %0d after, yy main tap %f -> %f",
               model.rows_delayed, settled_e, peak_e, main_before, main_after);
      // Only the taps shifted out of the span are lost, which costs an energy
      // of 41 here. Stale references put it near 19,000.
      if (model.rows_delayed != 1 || peak_e > settled_e + 256
          || main_after < 0.97 * main_before) begin
        $display("shift: DD did not keep the shifted row");
        errors++;
      end
    end

    // CMA convergence from the centre spike, QPSK
    begin
      longint first_e;
      longint last_e;
      do_reset();
      gen.directed       = 1;
      gen.only_ctx       = 1;
      gen.p_beat         = 100;
      gen.p_load_ok      = 100;
      gen.mod16_dir      = 0;
      gen.scale          = 0.17;
      gen.h_re[0][0]     = 0.8;
      gen.h_im[0][0]     = 0.0;
      gen.h_re[0][1]     = 0.36;
      gen.h_im[0][1]     = 0.48;
      gen.h_re[1][0]     = -0.36;
      gen.h_im[1][0]     = 0.48;
      gen.h_re[1][1]     = 0.8;
      gen.h_im[1][1]     = 0.0;
      gen.mode[1]        = MODE_CMA;
      cfg_in[1].mod16    = 0;
      cfg_in[1].step_cma = 5'(cma_step);
      gen.init_once      = 1;
      run_cycles(cma_cycles);
      first_e = 0;
      foreach (energy_trace[1][j]) if (energy_trace[1][j] > first_e) first_e = energy_trace[1][j];
      last_e = energy_trace[1][$];
      $display("cma: energy %0d -> %0d, centre taps xx (%f,%f) xy (%f,%f)", first_e, last_e,
               tap_real(1, 0, C, 0), tap_real(1, 0, C, 1), tap_real(1, 1, C, 0), tap_real(
               1, 1, C, 1));
      snr = eq_snr(1);
      $display("cma: output SNR of the loaded 12-bit taps %f dB (phase and pol order free)", snr);
      $display("cma: spread flags of the last report %b", rpt[1].spread);
      if (last_e * 20 > first_e) begin
        $display("cma convergence failed");
        errors++;
      end
    end

    post_directed();

    if (errors != 0) begin
      $fatal(1, "tb_osd_upd: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_osd_upd: watchdog expired");
  end

endmodule

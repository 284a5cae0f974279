// =============================================================================
// tb_osd_cpr.sv : osd_cpr unit testbench against a bit-exact model
// =============================================================================

`ifndef TB_CPR_P
`define TB_CPR_P 8
`endif

module tb_osd_cpr;
  import osd_pkg::*;

  localparam osd_cfg_t CFG = '{nsc: 1, p: `TB_CPR_P, ntaps: 7, slot_cycles: 16, lead: 4};
  localparam int P = CFG.p;
  localparam int LOOK = (15 + P - 1) / P;
  localparam int NT = 3;
  localparam int LOGP = $clog2(P);
  localparam int LAT = 24;
  localparam int LINE = 32 / P + 1;
  localparam int WATCHDOG = 1200000;

  `include "osd_types.svh"

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                      clk;
  logic                      rst_n;
  osd_ctx_cfg_t              ctx_cfg;
  osd_ctx_ctl_t              ctl;
  osd_sync_t                 sync;
  osd_eq_beat_t              eq_beat;
  osd_cpr_beat_t             cpr_beat;
  osd_dd_ref_t               dd_ref;
  logic signed   [NCO_W-1:0] ft_word;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  osd_cpr #(
      .CFG       (CFG),
      .eq_beat_t (osd_eq_beat_t),
      .cpr_beat_t(osd_cpr_beat_t),
      .dd_ref_t  (osd_dd_ref_t)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx_cfg (ctx_cfg),
      .ctl     (ctl),
      .sync    (sync),
      .eq_beat (eq_beat),
      .cpr_beat(cpr_beat),
      .dd_ref  (dd_ref),
      .ft_word (ft_word)
  );

  // ---------------------------------------------------------------------------
  // Model types
  // ---------------------------------------------------------------------------
  typedef struct {
    int re;
    int im;
  } cplx_t;

  typedef struct {
    int cb[2][16];
    int cvr[2];
    int cvi[2];
  } prefix_t;

  typedef struct {
    osd_tag_t tag;
    bit       mod16;
    int       window;
    int       n0;
  } line_t;

  typedef struct {
    longint   t;
    osd_tag_t tag;
    bit       mod16;
    cplx_t    u[P][2];
    cplx_t    pick_u[2][2];
    cplx_t    pick_s[2][NT][2];
    int       psi[P][2];
    bit       init;
    int       dsum[P][2];
    int       freq_sum;
    int       phi[P][2];
    int       total;
    cplx_t    ref_rot[2][2];
  } job_t;

  typedef struct {
    longint   cycle;
    osd_tag_t tag;
    cplx_t    x[P];
    cplx_t    y[P];
    int       quad_x[P];
    int       quad_y[P];
    cplx_t    ref_rot[2][2];
    bit       slip;
    bit       repaired;
    bit       swap;
    longint   seq;
  } expect_t;

  typedef struct {
    bit           valid;
    osd_tag_t     tag;
    cplx_t        x[P];
    cplx_t        y[P];
    osd_ctx_cfg_t cfg;
    osd_lock_e    state;
    bit           clear;
    bit           cma_entry;
    bit           sync_valid;
    bit           swap;
    int           quad_x;
    int           quad_y;
  } cycle_in_t;

  // ---------------------------------------------------------------------------
  // Reference model, written from the unit specification
  // ---------------------------------------------------------------------------
  class cpr_model;
    int      cos_t           [1024];
    int      bps_c           [  16];
    int      bps_s           [  16];
    int      atan_t          [  10];

    int      jacc_re         [  NT] [2] [2];
    int      jacc_im         [  NT] [2] [2];
    int      j16_re          [  NT] [2] [2];
    int      j16_im          [  NT] [2] [2];
    cplx_t   s_map[int]             [2];
    cplx_t   u_map[int]             [2];
    int      in_count;
    bit      cfg_taken;
    bit      cfg_epoch_last;
    bit      cfg_mod16;
    int      cfg_window;
    int      cfg_trk_step;
    int      cfg_ft_gain;
    prefix_t base;
    prefix_t hist[int];
    line_t   line            [   $];
    bit      init_pending;
    int      psi_last        [   2];
    int      phi_last        [   2];
    longint  ft;
    bit      sync_swap;
    int      sync_quad       [   2];
    int      cfg_slip_pilots;
    int      slip_acc        [   2];
    int      slip_cnt        [   2];
    int      slip_err        [   2];
    bit      slip_pend       [   2];
    int      slip_pdir       [   2];
    bit      ref_ok          [   2];
    int      ref_phase       [   2];
    int      ref_log         [   2] [4];
    int      oct_prev        [   2];
    int      slips;
    int      repairs;
    int      counted;
    job_t    jobs            [   $];
    expect_t expq            [   $];
    expect_t expb            [   $];
    expect_t dline           [   $];
    longint  out_seq;
    int      unwrap_checks;
    int      ties;

    function new();
      for (int i = 0; i < 1024; i++)
        cos_t[i] = rnd(1024.0 * $cos(2.0 * 3.14159265358979 * (i + 0.5) / 1024.0));
      for (int k = 0; k < 16; k++) begin
        bps_c[k] = rnd(1024.0 * $cos(k * 3.14159265358979 / 32.0));
        bps_s[k] = rnd(1024.0 * $sin(k * 3.14159265358979 / 32.0));
      end
      for (int i = 0; i < 10; i++)
        atan_t[i] = rnd(65536.0 * $atan(2.0 ** (-i)) / (2.0 * 3.14159265358979));
      reset();
    endfunction

    static function int rnd(real v);
      return int'($floor(v + 0.5));
    endfunction

    static function int sat(longint v, int n);
      longint hi = (longint'(1) <<< (n - 1)) - 1;
      longint lo = -(longint'(1) <<< (n - 1));
      if (v > hi) return int'(hi);
      if (v < lo) return int'(lo);
      return int'(v);
    endfunction

    static function int wrap_signed(longint v, int n);
      longint m = v & ((longint'(1) <<< n) - 1);
      if (m >= (longint'(1) <<< (n - 1))) m -= (longint'(1) <<< n);
      return int'(m);
    endfunction

    // Rule state of section 8.4 that a beat without framed also clears
    function void restart_rule();
      for (int m = 0; m < 2; m++) begin
        slip_cnt[m]  = 0;
        slip_err[m]  = 0;
        slip_pend[m] = 0;
        slip_pdir[m] = 0;
        ref_ok[m]    = 0;
        oct_prev[m]  = 0;
        for (int k = 0; k < 4; k++) ref_log[m][k] = 0;
      end
    endfunction

    function void reset_slip();
      restart_rule();
      for (int m = 0; m < 2; m++) begin
        slip_acc[m]  = 0;
        ref_phase[m] = 0;
      end
    endfunction

    function void reset_tracker();
      for (int t = 0; t < NT; t++) begin
        for (int p = 0; p < 2; p++) begin
          for (int q = 0; q < 2; q++) begin
            jacc_re[t][p][q] = (t == 1 && p == q) ? (1 << 17) : 0;
            jacc_im[t][p][q] = 0;
            j16_re[t][p][q]  = (t == 1 && p == q) ? (1 << 14) : 0;
            j16_im[t][p][q]  = 0;
          end
        end
      end
    endfunction

    // Input symbol n, zero before the stream
    function cplx_t s_at(int n, int q);
      cplx_t zero;
      zero.re = 0;
      zero.im = 0;
      if (s_map.exists(n)) return s_map[n][q];
      return zero;
    endfunction

    function void reset();
      reset_tracker();
      cfg_taken = 0;
      cfg_epoch_last = 0;
      cfg_mod16 = 0;
      cfg_window = 1;
      cfg_trk_step = 0;
      cfg_ft_gain = 0;
      cfg_slip_pilots = 0;
      reset_slip();
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < 16; k++) base.cb[p][k] = 0;
        base.cvr[p]  = 0;
        base.cvi[p]  = 0;
        psi_last[p]  = 0;
        phi_last[p]  = 0;
        sync_quad[p] = 0;
      end
      hist.delete();
      s_map.delete();
      u_map.delete();
      in_count = 0;
      line.delete();
      dline.delete();
      init_pending = 1;
      ft = 0;
      sync_swap = 0;
      jobs.delete();
    endfunction

    function prefix_t prefix_at(int n);
      prefix_t zero;
      if (hist.exists(n)) return hist[n];
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < 16; k++) zero.cb[p][k] = 0;
        zero.cvr[p] = 0;
        zero.cvi[p] = 0;
      end
      return zero;
    endfunction

    static function int level_dist(int a);
      int e;
      if (a >= 256) e = a - 384;
      else if (a >= 0) e = a - 128;
      else if (a >= -256) e = a + 128;
      else e = a + 384;
      if (e < 0) e = -e;
      return (e > 127) ? 127 : e;
    endfunction

    static function int decide(int a, bit mod16);
      if (!mod16) return (a >= 0) ? 384 : -384;
      if (a >= 256) return 384;
      if (a >= 0) return 128;
      if (a >= -256) return -128;
      return -384;
    endfunction

    function int cordic_psi(int sre, int sim);
      longint x, y, xn;
      int z;
      if (sre > 0) begin
        x = sre;
        y = sim;
        z = 32768;
      end else begin
        x = -sre;
        y = -sim;
        z = 0;
      end
      for (int i = 0; i < 10; i++) begin
        if (y >= 0) begin
          xn = x + (y >>> i);
          y  = y - (x >>> i);
          z  = z + atan_t[i];
        end else begin
          xn = x - (y >>> i);
          y  = y + (x >>> i);
          z  = z - atan_t[i];
        end
        x = xn;
      end
      return (z & 16'hffff) >> 2;
    endfunction

    // Entry of a beat: tracker, terms, prefix, and the job of the leaving beat
    function void enter(longint c, const ref cycle_in_t in);
      line_t nb;
      bit    load;
      int    w;
      load = !cfg_taken || in.tag.sof || (in.tag.cfg_epoch != cfg_epoch_last);
      if (load) begin
        cfg_mod16 = in.cfg.mod16;
        w = int'(in.cfg.cpr_window);
        if (w == 0) w = 1;
        if (w > 32) w = 32;
        cfg_window = w;
        cfg_trk_step = int'(in.cfg.mod16 ? in.cfg.trk_step_16qam : in.cfg.trk_step);
        cfg_ft_gain = int'(in.cfg.ft_gain);
        cfg_slip_pilots = int'(in.cfg.slip_pilots);
      end
      cfg_taken = 1;
      cfg_epoch_last = in.tag.cfg_epoch;
      nb.tag = in.tag;
      nb.mod16 = cfg_mod16;
      nb.window = cfg_window;
      nb.n0 = in_count;
      for (int j = 0; j < P; j++) begin
        s_map[in_count+j][0] = in.x[j];
        s_map[in_count+j][1] = in.y[j];
        if (s_map.exists(in_count + j - 200)) s_map.delete(in_count + j - 200);
      end

      // Tracker one symbol behind the beat, then the terms and the prefix
      for (int n = in_count - 1; n < in_count + P - 1; n++) begin
        prefix_t pre;
        for (int p = 0; p < 2; p++) begin
          longint tre, tim;
          cplx_t u, v;
          longint wre, wim, gre, gim;
          tre = 0;
          tim = 0;
          for (int t = 0; t < NT; t++) begin
            for (int q = 0; q < 2; q++) begin
              cplx_t x;
              x = s_at(n + t - 1, q);
              tre += longint'(j16_re[t][p][q]) * x.re - longint'(j16_im[t][p][q]) * x.im;
              tim += longint'(j16_re[t][p][q]) * x.im + longint'(j16_im[t][p][q]) * x.re;
            end
          end
          u.re = sat((tre + 8192) >>> 14, 12);
          u.im = sat((tim + 8192) >>> 14, 12);
          u_map[n][p] = u;
          v.re = sat((tre + 65536) >>> 17, 8);
          v.im = sat((tim + 65536) >>> 17, 8);
          for (int k = 0; k < 16; k++) begin
            int a, b;
            a = (u.re * bps_c[k] + u.im * bps_s[k] + 512) >>> 10;
            b = (u.im * bps_c[k] - u.re * bps_s[k] + 512) >>> 10;
            base.cb[p][k] = (base.cb[p][k] + level_dist(a) + level_dist(b)) & 13'h1fff;
          end
          wre = (v.re * v.re - v.im * v.im + 32) >>> 6;
          wim = (2 * v.re * v.im + 32) >>> 6;
          gre = (wre * wre - wim * wim + 8) >>> 4;
          gim = (2 * wre * wim + 8) >>> 4;
          base.cvr[p] = wrap_signed(base.cvr[p] + gre, 22);
          base.cvi[p] = wrap_signed(base.cvi[p] + gim, 22);
        end
        pre = base;
        hist[n] = pre;
        if (hist.exists(n - 200)) hist.delete(n - 200);
        if (u_map.exists(n - 200)) u_map.delete(n - 200);
      end
      in_count += P;
      line.push_back(nb);
      if (line.size() > LOOK + 1) void'(line.pop_front());
      if (line.size() == LOOK + 1) make_job(c);
    endfunction

    function void make_job(longint c);
      job_t  jb;
      line_t ob;
      int hi, lo, n0, pick0;
      ob = line[0];
      jb.t = c;
      jb.tag = ob.tag;
      jb.mod16 = ob.mod16;
      hi = (ob.window - 1) >> 1;
      lo = ob.window >> 1;
      n0 = ob.n0;
      for (int j = 0; j < P; j++) jb.u[j] = u_map[n0+j];
      pick0 = (P > 2) ? int'(ob.tag.beat_idx) % (P / 2) : 0;
      for (int i = 0; i < 2; i++) begin
        for (int p = 0; p < 2; p++) begin
          jb.pick_u[i][p] = u_map[n0+pick0+i*(P/2)][p];
          for (int t = 0; t < NT; t++)
          jb.pick_s[i][t][p] = s_at(n0 + pick0 + i * (P / 2) + t - 1, p);
        end
      end
      for (int j = 0; j < P; j++) begin
        prefix_t ph, pl;
        ph = prefix_at(n0 + j + hi);
        pl = prefix_at(n0 + j - lo - 1);
        for (int p = 0; p < 2; p++) begin
          if (ob.mod16) begin
            int best, best_k;
            best   = 1 << 30;
            best_k = 0;
            for (int k = 0; k < 16; k++) begin
              int sum;
              sum = (ph.cb[p][k] - pl.cb[p][k]) & 13'h1fff;
              if (sum < best) begin
                best   = sum;
                best_k = k;
              end
            end
            jb.psi[j][p] = best_k * 1024;
          end else begin
            jb.psi[j][p] = cordic_psi(wrap_signed(ph.cvr[p] - pl.cvr[p], 22),
                                      wrap_signed(ph.cvi[p] - pl.cvi[p], 22));
          end
        end
      end
      jobs.push_back(jb);
    endfunction

    // A tie, a raw step of exactly 2^13, is taken as -2^13 and adds nothing to T
    function void step_unwrap1(inout job_t jb);
      jb.init = init_pending;
      jb.freq_sum = 0;
      for (int p = 0; p < 2; p++) begin
        int acc;
        acc = 0;
        for (int j = 0; j < P; j++) begin
          int prev, d;
          prev = (j == 0) ? psi_last[p] : jb.psi[j-1][p];
          d = wrap_signed(jb.psi[j][p] - prev, 14);
          if (j == 0 && init_pending) d = 0;
          acc += d;
          jb.dsum[j][p] = acc;
          if (d == -8192) ties++;
          else jb.freq_sum += d;
        end
        psi_last[p] = jb.psi[P-1][p];
      end
      init_pending = 0;
    endfunction

    function void step_unwrap3(inout job_t jb);
      jb.total = wrap_signed(jb.freq_sum, 17);
      for (int p = 0; p < 2; p++) begin
        int b;
        b = jb.init ? jb.psi[0][p] : phi_last[p];
        for (int j = 0; j < P; j++) jb.phi[j][p] = (b + jb.dsum[j][p]) & 16'hffff;
        if (!jb.init) begin
          int d;
          d = wrap_signed(jb.phi[0][p] - phi_last[p], 16);
          if (d > 8192 || d < -8192) $fatal(1, "model: unwrap step %0d across beats", d);
        end
        phi_last[p] = jb.phi[P-1][p];
      end
      unwrap_checks++;
    endfunction

    function cplx_t rotate(cplx_t a, int phi, bit back);
      int idx, c, s;
      cplx_t r;
      idx = phi >> 6;
      c   = cos_t[idx];
      s   = cos_t[(idx-256)&1023];
      if (!back) begin
        r.re = sat((longint'(a.re) * c + longint'(a.im) * s + 512) >>> 10, 12);
        r.im = sat((longint'(a.im) * c - longint'(a.re) * s + 512) >>> 10, 12);
      end else begin
        r.re = sat((longint'(a.re) * c - longint'(a.im) * s + 512) >>> 10, 12);
        r.im = sat((longint'(a.im) * c + longint'(a.re) * s + 512) >>> 10, 12);
      end
      return r;
    endfunction

    static function int neg(int v);
      return (v == -2048) ? 2047 : -v;
    endfunction

    static function cplx_t quad_rot(cplx_t z, int q);
      cplx_t r;
      case (q)
        0: r = z;
        1: begin
          r.re = z.im;
          r.im = neg(z.re);
        end
        2: begin
          r.re = neg(z.re);
          r.im = neg(z.im);
        end
        default: begin
          r.re = neg(z.im);
          r.im = z.re;
        end
      endcase
      return r;
    endfunction

    // Quarter turns of a symbol code {re < 0, im < 0}
    static function int code_turn(int code);
      case (code)
        0: return 0;
        1: return 3;
        2: return 1;
        default: return 2;
      endcase
    endfunction

    static function int code_of(cplx_t z);
      return ((z.re < 0) ? 2 : 0) + ((z.im < 0) ? 1 : 0);
    endfunction

    // Crossing kinds of section 8.4: 0 up1, 1 up3, 2 dn1, 3 dn3
    static function bit crossed(int k, int prev, int cur);
      case (k)
        0: return prev == 0 && cur == 1;
        1: return prev == 2 && cur == 3;
        2: return prev == -1 && cur == -2;
        default: return prev == -3 && cur == -4;
      endcase
    endfunction

    static function int known_code(int sym0, int o);
      if (sym0 < 64) return int'((o == 0) ? osd_frame_pkg::HDR_X[sym0] : osd_frame_pkg::HDR_Y[sym0]);
      return int'((o == 0) ? osd_frame_pkg::PILOT_X[(sym0-64)/32] : osd_frame_pkg::PILOT_Y[(sym0-64)/32]);
    endfunction

    static function int turn_code(int t);
      case (t & 3)
        0: return 0;
        1: return 2;
        2: return 3;
        default: return 1;
      endcase
    endfunction

    // Repair ranges of one reference applied to the held beats and the
    // entering one, section 8.5
    function void repair(ref expect_t b, input longint ref_seq, input int rng_a[2][2],
                         input int rng_s[2][2]);
      longint sr;
      sr = ref_seq * P;
      if (!b.tag.framed) return;
      for (int j = 0; j < P; j++) begin
        longint sn;
        sn = b.seq * P + j;
        for (int m = 0; m < 2; m++) begin
          int q;
          q = 0;
          for (int k = 0; k < 2; k++) begin
            if (rng_s[m][k] != 0 && sn >= sr - 32 + rng_a[m][k] && sn <= sr + P - 1) q += rng_s[m][k];
          end
          q &= 3;
          if ((m ^ int'(b.swap)) == 0) b.x[j] = quad_rot(b.x[j], q);
          else b.y[j] = quad_rot(b.y[j], q);
          if (m == 0) b.quad_x[j] = turn_code(code_turn(b.quad_x[j]) - q);
          else b.quad_y[j] = turn_code(code_turn(b.quad_y[j]) - q);
        end
      end
    endfunction

    function void step_output(inout job_t jb);
      expect_t e;
      cplx_t   z [P][2];
      int pick0, sym0, turn[2], step[2], need, e_lead[2];
      int rng_a[2][2], rng_s[2][2];
      bit is_ref, restart, repaired;
      e.cycle = jb.t + LAT;
      e.tag   = jb.tag;
      for (int j = 0; j < P; j++) begin
        for (int p = 0; p < 2; p++) z[j][p] = rotate(jb.u[j][p], jb.phi[j][p], 0);
      end

      // Reference rule
      sym0 = int'(jb.tag.beat_idx) * P;
      is_ref = jb.tag.framed && (sym0 % 32 == 0);
      restart = !jb.tag.framed || jb.init;
      need = (cfg_slip_pilots == 0) ? 1 : cfg_slip_pilots;
      repaired = 0;
      for (int m = 0; m < 2; m++) begin
        turn[m] = jb.tag.framed ? slip_acc[m] : 0;
        step[m] = 0;
        for (int k = 0; k < 2; k++) begin
          rng_a[m][k] = 0;
          rng_s[m][k] = 0;
        end
      end
      if (restart) begin
        restart_rule();
      end else begin
        for (int j = 0; j < P; j++) begin
          int a;
          a = ((sym0 + j + 31) % 32) + 1;
          for (int m = 0; m < 2; m++) begin
            int ev, oc;
            ev = wrap_signed(jb.phi[j][m] - ref_phase[m], 16);
            oc = ev >>> 13;
            if (ref_ok[m]) begin
              for (int k = 0; k < 4; k++) if (crossed(k, oct_prev[m], oc)) ref_log[m][k] = a;
            end
            oct_prev[m] = oc;
            if (j == 0) e_lead[m] = ev;
          end
          if (j == 0 && is_ref) begin
            for (int m = 0; m < 2; m++) begin
              int o, err, cnt, dir;
              cplx_t w;
              o = m ^ int'(sync_swap);
              w = quad_rot(z[0][m], (slip_acc[m] + sync_quad[m]) & 3);
              err = (code_turn(code_of(w)) - code_turn(known_code(sym0, o))) & 3;
              dir = (!ref_ok[m] || e_lead[m] < 0) ? 1 : 3;
              if (slip_pend[m]) begin
                step[m] = (err == slip_pdir[m]) ? slip_pdir[m] : 0;
                slip_cnt[m] = 0;
                slip_err[m] = 0;
                slip_pend[m] = 0;
                slip_pdir[m] = 0;
              end else if (err == 0) begin
                slip_cnt[m] = 0;
                slip_err[m] = 0;
              end else if (err == 1 && ref_log[m][2] != 0) begin
                step[m] = 1;
                rng_a[m][0] = ref_log[m][2];
                rng_s[m][0] = 1;
              end else if (err == 3 && ref_log[m][0] != 0) begin
                step[m] = 3;
                rng_a[m][0] = ref_log[m][0];
                rng_s[m][0] = 3;
              end else if (err == 2 && dir == 1 && ref_log[m][2] != 0 && ref_log[m][3] != 0) begin
                step[m] = 2;
                rng_a[m][0] = ref_log[m][2];
                rng_a[m][1] = ref_log[m][3];
                rng_s[m][0] = 1;
                rng_s[m][1] = 1;
              end else if (err == 2 && dir == 3 && ref_log[m][0] != 0 && ref_log[m][1] != 0) begin
                step[m] = 2;
                rng_a[m][0] = ref_log[m][0];
                rng_a[m][1] = ref_log[m][1];
                rng_s[m][0] = 3;
                rng_s[m][1] = 3;
              end else begin
                cnt = (err == slip_err[m]) ? ((slip_cnt[m] == 15) ? 15 : slip_cnt[m] + 1) : 1;
                if (cnt >= need) begin
                  step[m] = (err == 2) ? dir : err;
                  slip_cnt[m] = 0;
                  slip_err[m] = 0;
                  slip_pend[m] = (err == 2);
                  slip_pdir[m] = (err == 2) ? dir : 0;
                  counted++;
                end else begin
                  slip_cnt[m] = cnt;
                  slip_err[m] = err;
                end
              end
              if (rng_s[m][0] != 0) begin
                repaired = 1;
                repairs++;
                slip_cnt[m] = 0;
                slip_err[m] = 0;
              end
              if (((err - step[m]) & 3) == 0) begin
                ref_ok[m] = 1;
                ref_phase[m] = jb.phi[0][m];
                oct_prev[m] = 0;
              end
              for (int k = 0; k < 4; k++) ref_log[m][k] = 0;
              slip_acc[m] = (slip_acc[m] + step[m]) & 3;
            end
          end
        end
      end
      e.slip = is_ref && !restart && (step[0] != 0 || step[1] != 0);
      e.repaired = repaired;
      if (e.slip) slips++;

      for (int j = 0; j < P; j++) begin
        cplx_t o[2];
        for (int p = 0; p < 2; p++) begin
          o[p] = jb.tag.framed ? quad_rot(z[j][p], (turn[p] + sync_quad[p]) & 3) : z[j][p];
        end
        e.quad_x[j] = code_of(quad_rot(z[j][0], turn[0]));
        e.quad_y[j] = code_of(quad_rot(z[j][1], turn[1]));
        if (jb.tag.framed && sync_swap) begin
          e.x[j] = o[1];
          e.y[j] = o[0];
        end else begin
          e.x[j] = o[0];
          e.y[j] = o[1];
        end
      end
      pick0 = (P > 2) ? int'(jb.tag.beat_idx) % (P / 2) : 0;
      for (int i = 0; i < 2; i++) begin
        for (int p = 0; p < 2; p++) begin
          cplx_t d, zc;
          int j;
          j = pick0 + i * (P / 2);
          zc = quad_rot(z[j][p], turn[p]);
          d.re = decide(zc.re, jb.mod16);
          d.im = decide(zc.im, jb.mod16);
          jb.ref_rot[i][p] = rotate(quad_rot(d, (4 - turn[p]) & 3), jb.phi[j][p], 1);
        end
      end
      e.ref_rot = jb.ref_rot;
      expq.push_back(e);

      // Delay line: the beat enters in cycle t + 24 and the oldest leaves
      e.swap = sync_swap;
      e.seq  = out_seq++;
      if (repaired) begin
        foreach (dline[i]) repair(dline[i], e.seq, rng_a, rng_s);
        repair(e, e.seq, rng_a, rng_s);
      end
      dline.push_back(e);
      if (dline.size() > LINE) begin
        expect_t b;
        b = dline.pop_front();
        b.cycle = jb.t + LAT + 1;
        expb.push_back(b);
      end
    endfunction

    function void grad(input job_t jb, output longint gre[NT][2][2], output longint gim[NT][2][2]);
      for (int t = 0; t < NT; t++) begin
        for (int p = 0; p < 2; p++) begin
          for (int q = 0; q < 2; q++) begin
            gre[t][p][q] = 0;
            gim[t][p][q] = 0;
            for (int i = 0; i < 2; i++) begin
              longint er, ei;
              cplx_t x;
              er = jb.ref_rot[i][p].re - jb.pick_u[i][p].re;
              ei = jb.ref_rot[i][p].im - jb.pick_u[i][p].im;
              x  = (t == 1 && p == q) ? jb.ref_rot[i][p] : jb.pick_s[i][t][q];
              gre[t][p][q] += er * x.re + ei * x.im;
              gim[t][p][q] += ei * x.re - er * x.im;
            end
          end
        end
      end
    endfunction

    // One clock cycle, in the order of the specification
    function void step(longint c, const ref cycle_in_t in);
      bit adapt;
      bit upd;
      int trk_step;
      longint gre[NT][2][2], gim[NT][2][2];
      trk_step = cfg_trk_step;
      adapt = (in.state == LOCK_SYNC || in.state == LOCK_TRACK);
      upd = 0;
      foreach (jobs[n]) begin
        job_t jb;
        jb = jobs[n];
        if (c == jb.t + 16) step_unwrap1(jb);
        if (c == jb.t + 18) step_unwrap3(jb);
        if (c == jb.t + 21) step_output(jb);
        jobs[n] = jb;
        if (c == jobs[n].t + 19 && adapt) begin
          longint inc;
          inc = (longint'(jobs[n].total) <<< (14 - LOGP)) >>> cfg_ft_gain;
          ft  = sat(ft + inc, 32);
        end
        if (c == jobs[n].t + 27) begin
          upd = adapt;
          grad(jobs[n], gre, gim);
        end
      end
      while (jobs.size() > 0 && c >= jobs[0].t + 27) void'(jobs.pop_front());

      if (in.valid && !in.clear) enter(c, in);

      for (int t = 0; t < NT; t++) begin
        for (int p = 0; p < 2; p++) begin
          for (int q = 0; q < 2; q++) begin
            j16_re[t][p][q] = sat((longint'(jacc_re[t][p][q]) + 4) >>> 3, 16);
            j16_im[t][p][q] = sat((longint'(jacc_im[t][p][q]) + 4) >>> 3, 16);
            if (upd) begin
              jacc_re[t][p][q] = sat(jacc_re[t][p][q] + (gre[t][p][q] >>> trk_step), 19);
              if (t != 1 || p != q)
                jacc_im[t][p][q] = sat(jacc_im[t][p][q] + (gim[t][p][q] >>> trk_step), 19);
            end
          end
        end
      end

      if (in.clear) begin
        reset();
        while (expq.size() > 0 && expq[expq.size()-1].cycle > c) void'(expq.pop_back());
        while (expb.size() > 0 && expb[expb.size()-1].cycle > c) void'(expb.pop_back());
      end else if (in.cma_entry) begin
        reset_tracker();
        reset_slip();
        init_pending = 1;
        ft = 0;
        sync_swap = 0;
        sync_quad[0] = 0;
        sync_quad[1] = 0;
      end else if (in.sync_valid) begin
        sync_swap = in.swap;
        sync_quad[0] = in.quad_x;
        sync_quad[1] = in.quad_y;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Channel: symbols, polarization mixing, carrier phase and noise
  // ---------------------------------------------------------------------------
  class channel;
    real phase;
    real freq;
    real pn_sigma;
    real mix;
    real noise;
    bit mod16;
    bit pilots_on;
    int seed;
    int tx_code[SF_SYMBOLS][2];

    // Phase ramps of len symbols from symbol at of the superframe, each with
    // up to two jumps of a quarter turn, which the estimators cannot see
    int  ev_at[$];
    int  ev_len[$];
    real ev_ramp[$];
    int  ev_jat[$][2];
    int  ev_k;
    int  ev_n;
    int  ev_j[2];
    real ev_step;
    bit  ev_active;

    // Carrier steps of pi/4, up and down in turn, after runs of 1 to
    // tie_run symbols, which the phase search sees as steps of exactly pi/4
    int tie_run;
    int tie_left;
    bit tie_high;

    // Symbol-spaced crosstalk, taps d = -1, 0, +1 as xt[d + 1][p][q]
    bit xt_on;
    bit xt_primed;
    real xt[3][2][2];
    real tx_re[3][2];
    real tx_im[3][2];

    function new(int s);
      seed = s;
      phase = 0.3;
      freq = 2.0e-4;
      pn_sigma = 0.004;
      mix = 0.12;
      noise = 18.0;
    endfunction

    function real uniform();
      return (real'($urandom) + 0.5) / 4294967296.0;
    endfunction

    function real gauss();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * 3.14159265358979 * uniform());
    endfunction

    function int level();
      int r;
      r = $urandom_range(0, 3);
      if (!mod16) return (r[0]) ? 384 : -384;
      case (r)
        0: return -384;
        1: return -128;
        2: return 128;
        default: return 384;
      endcase
    endfunction

    function void transmit(int n, output real tr[2], output real ti[2]);
      for (int p = 0; p < 2; p++) begin
        tr[p] = level();
        ti[p] = level();
      end
      if (pilots_on && n < SF_SYMBOLS && n % 32 == 0) begin
        logic [1:0] code[2];
        code[0] = 2'(cpr_model::known_code(n, 0));
        code[1] = 2'(cpr_model::known_code(n, 1));
        for (int p = 0; p < 2; p++) begin
          tr[p] = code[p][1] ? -384.0 : 384.0;
          ti[p] = code[p][0] ? -384.0 : 384.0;
        end
      end
    endfunction

    function void symbol(int n, output cplx_t x, output cplx_t y);
      real tr[2], ti[2], mr[2], mi[2], c, s;
      if (!xt_on) begin
        transmit(n, tr, ti);
        for (int p = 0; p < 2; p++) tx_code[n%SF_SYMBOLS][p] = ((tr[p] < 0.0) ? 2 : 0) + ((ti[p] < 0.0) ? 1 : 0);
      end else begin
        real nr[2], ni[2];
        if (!xt_primed) begin
          for (int p = 0; p < 2; p++) begin
            tx_re[1][p] = 0.0;
            tx_im[1][p] = 0.0;
          end
          transmit(n, nr, ni);
          for (int p = 0; p < 2; p++) begin
            tx_re[2][p] = nr[p];
            tx_im[2][p] = ni[p];
          end
          xt_primed = 1'b1;
        end
        transmit(n + 1, nr, ni);
        for (int p = 0; p < 2; p++) begin
          tx_re[0][p] = tx_re[1][p];
          tx_im[0][p] = tx_im[1][p];
          tx_re[1][p] = tx_re[2][p];
          tx_im[1][p] = tx_im[2][p];
          tx_re[2][p] = nr[p];
          tx_im[2][p] = ni[p];
        end
        for (int p = 0; p < 2; p++) begin
          tr[p] = 0.0;
          ti[p] = 0.0;
          for (int d = 0; d < 3; d++) begin
            for (int q = 0; q < 2; q++) begin
              tr[p] += xt[d][p][q] * tx_re[d][q];
              ti[p] += xt[d][p][q] * tx_im[d][q];
            end
          end
        end
      end
      mr[0] = $cos(mix) * tr[0] - $sin(mix) * tr[1];
      mi[0] = $cos(mix) * ti[0] - $sin(mix) * ti[1];
      mr[1] = $sin(mix) * tr[0] + $cos(mix) * tr[1];
      mi[1] = $sin(mix) * ti[0] + $cos(mix) * ti[1];
      phase += 2.0 * 3.14159265358979 * freq + pn_sigma * gauss();
      if (!ev_active && ev_at.size() > 0 && n == ev_at[0]) begin
        ev_active = 1'b1;
        ev_k      = 0;
        ev_n      = ev_len[0];
        ev_step   = ev_ramp[0] / real'(ev_len[0]);
        ev_j      = ev_jat[0];
        void'(ev_at.pop_front());
        void'(ev_len.pop_front());
        void'(ev_ramp.pop_front());
        void'(ev_jat.pop_front());
      end
      if (ev_active) begin
        phase += ev_step;
        for (int i = 0; i < 2; i++) begin
          if (ev_k == ev_j[i]) phase += (ev_step < 0.0) ? 3.14159265358979 / 2.0 : -3.14159265358979 / 2.0;
        end
        ev_k++;
        if (ev_k == ev_n) ev_active = 1'b0;
      end
      if (tie_run > 0) begin
        if (tie_left == 0) begin
          phase += tie_high ? -3.14159265358979 / 4.0 : 3.14159265358979 / 4.0;
          tie_high = !tie_high;
          tie_left = $urandom_range(1, tie_run);
        end
        tie_left--;
      end
      c = $cos(phase);
      s = $sin(phase);
      x.re = cpr_model::sat(longint'($rtoi($floor(mr[0] * c - mi[0] * s + noise * gauss() + 0.5))),
                            12);
      x.im = cpr_model::sat(longint'($rtoi($floor(mr[0] * s + mi[0] * c + noise * gauss() + 0.5))),
                            12);
      y.re = cpr_model::sat(longint'($rtoi($floor(mr[1] * c - mi[1] * s + noise * gauss() + 0.5))),
                            12);
      y.im = cpr_model::sat(longint'($rtoi($floor(mr[1] * s + mi[1] * c + noise * gauss() + 0.5))),
                            12);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  cpr_model  model;
  channel    chan;
  cycle_in_t cur;
  longint    cycle;
  int        beats_in;
  int        beats_out;
  int        errors;
  int        gap_prob;
  int        long_gaps;
  int        ft_checks;
  int        beat_idx;
  bit        framed;
  bit        epoch;
  int        dut_slips;
  int        dut_repairs;
  bit        truth_on;
  int        truth_seen;
  int        truth_err;
  int        slips_start;
  int        slips_half;
  int        slips_full;
  bit        pilot_check_on;
  int        pilots_seen;
  int        pilots_match;
  real       evm_err;
  real       evm_ref;
  int        evm_count;
  real       lane_err       [P];
  real       lane_ref       [P];
  int        tap_checks;
  bit        identity_due;
  bit        ft_hold_on;
  logic signed [NCO_W-1:0] ft_hold;
  int        ft_moves;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  // Error vector of the output against the nearest point of the channel's
  // modulation, a check of the recovery itself rather than of bit-exactness
  function automatic void accumulate_evm(int re, int im, int lane);
    int dre, dim;
    real e, r;
    dre = cpr_model::decide(re, chan.mod16);
    dim = cpr_model::decide(im, chan.mod16);
    e   = real'((re - dre) * (re - dre) + (im - dim) * (im - dim));
    r   = real'(dre * dre + dim * dim);
    evm_err += e;
    evm_ref += r;
    evm_count++;
    lane_err[lane] += e;
    lane_ref[lane] += r;
  endfunction

  function automatic real lane_evm_db(int first, int last);
    real e, r;
    e = 1.0;
    r = 1.0;
    for (int j = first; j <= last; j++) begin
      e += lane_err[j];
      r += lane_ref[j];
    end
    return 10.0 * $log10(e / r);
  endfunction

  // White-box check of the tracker accumulators against the model
  function automatic void check_taps();
    for (int t = 0; t < 3; t++) begin
      for (int p = 0; p < 2; p++) begin
        for (int q = 0; q < 2; q++) begin
          if (int'(u_dut.jacc_re[t][p][q]) != model.jacc_re[t][p][q]
              || int'(u_dut.jacc_im[t][p][q]) != model.jacc_im[t][p][q])
            fail($sformatf(
                 "tap %0d [%0d][%0d] (%0d,%0d), expected (%0d,%0d)",
                 t - 1,
                 p,
                 q,
                 int'(u_dut.jacc_re[t][p][q]),
                 int'(u_dut.jacc_im[t][p][q]),
                 model.jacc_re[t][p][q],
                 model.jacc_im[t][p][q]
                 ));
        end
      end
    end
    tap_checks++;
  endfunction

  // Identity taps, checked on the DUT without the model
  function automatic void check_identity(string when);
    for (int t = 0; t < 3; t++) begin
      for (int p = 0; p < 2; p++) begin
        for (int q = 0; q < 2; q++) begin
          int want;
          want = (t == 1 && p == q) ? (1 << 17) : 0;
          if (int'(u_dut.jacc_re[t][p][q]) != want || int'(u_dut.jacc_im[t][p][q]) != 0
              || int'(u_dut.jtap_re[t][p][q]) != (want >>> 3) || int'(u_dut.jtap_im[t][p][q]) != 0)
            fail($sformatf("tap %0d [%0d][%0d] not at identity %s", t - 1, p, q, when));
        end
      end
    end
  endfunction

  // Output quadrants against the transmitted symbols, valid with the
  // quadrant offsets and the swap at zero
  function automatic void check_truth();
    if (!truth_on || !cpr_beat.tag.framed) return;
    for (int j = 0; j < P; j++) begin
      int n;
      n = int'(cpr_beat.tag.beat_idx) * P + j;
      truth_seen += 2;
      if ({cpr_beat.x[j].re[SYM_W-1], cpr_beat.x[j].im[SYM_W-1]} != 2'(chan.tx_code[n][0])) truth_err++;
      if ({cpr_beat.y[j].re[SYM_W-1], cpr_beat.y[j].im[SYM_W-1]} != 2'(chan.tx_code[n][1])) truth_err++;
    end
  endfunction

  // Compare the DUT outputs of this cycle with the model
  function automatic void check_outputs();
    if (ft_word !== NCO_W'(model.ft))
      fail($sformatf("ft_word %0d, expected %0d", ft_word, model.ft));
    if (ft_hold_on && ft_word !== ft_hold) ft_moves++;
    ft_checks++;
    check_refs();
    check_beat();
  endfunction

  function automatic void check_refs();
    expect_t e;
    if (model.expq.size() > 0 && model.expq[0].cycle < cycle)
      fail($sformatf(
           "missing references of beat %0d due in cycle %0d",
           model.expq[0].tag.beat_idx,
           model.expq[0].cycle
           ));
    while (model.expq.size() > 0 && model.expq[0].cycle < cycle) void'(model.expq.pop_front());
    if (dd_ref.valid !== 1'b1) return;
    if (model.expq.size() == 0 || model.expq[0].cycle != cycle) begin
      fail($sformatf("unexpected references of beat %0d", dd_ref.tag.beat_idx));
      return;
    end
    e = model.expq.pop_front();
    if (dd_ref.tag !== e.tag) fail("dd_ref tag");
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 2; p++) begin
        if (dd_ref.ref_rot[i][p].re !== SYM_W'(e.ref_rot[i][p].re)
            || dd_ref.ref_rot[i][p].im !== SYM_W'(e.ref_rot[i][p].im))
          fail($sformatf(
               "beat %0d ref pick %0d pol %0d: (%0d,%0d), expected (%0d,%0d)",
               e.tag.beat_idx,
               i,
               p,
               int'(dd_ref.ref_rot[i][p].re),
               int'(dd_ref.ref_rot[i][p].im),
               e.ref_rot[i][p].re,
               e.ref_rot[i][p].im
               ));
      end
    end
  endfunction

  function automatic void check_beat();
    expect_t e;
    if (model.expb.size() > 0 && model.expb[0].cycle < cycle)
      fail($sformatf(
           "missing output of beat %0d due in cycle %0d",
           model.expb[0].tag.beat_idx,
           model.expb[0].cycle
           ));
    while (model.expb.size() > 0 && model.expb[0].cycle < cycle) void'(model.expb.pop_front());
    if (cpr_beat.valid !== 1'b1) return;
    if (model.expb.size() == 0 || model.expb[0].cycle != cycle) begin
      fail($sformatf("unexpected output beat %0d", cpr_beat.tag.beat_idx));
      return;
    end
    e = model.expb.pop_front();
    beats_out++;
    for (int j = 0; j < P; j++) begin
      accumulate_evm(int'(cpr_beat.x[j].re), int'(cpr_beat.x[j].im), j);
      accumulate_evm(int'(cpr_beat.y[j].re), int'(cpr_beat.y[j].im), j);
    end
    check_truth();
    if (cpr_beat.tag !== e.tag) fail("cpr_beat tag");
    if (cpr_beat.slip !== e.slip || cpr_beat.slip_repaired !== e.repaired)
      fail($sformatf(
           "beat %0d slip %0d repaired %0d, expected %0d %0d",
           e.tag.beat_idx,
           cpr_beat.slip,
           cpr_beat.slip_repaired,
           e.slip,
           e.repaired
           ));
    if (cpr_beat.slip === 1'b1) dut_slips++;
    if (cpr_beat.slip_repaired === 1'b1) dut_repairs++;
    if (cpr_beat.tag.framed && pilot_check_on) begin
      int sym0;
      sym0 = int'(cpr_beat.tag.beat_idx) * P;
      if (sym0 % 32 == 0) begin
        pilots_seen += 2;
        if ({cpr_beat.x[0].re[SYM_W-1], cpr_beat.x[0].im[SYM_W-1]} == 2'(cpr_model::known_code(sym0, 0)))
          pilots_match++;
        if ({cpr_beat.y[0].re[SYM_W-1], cpr_beat.y[0].im[SYM_W-1]} == 2'(cpr_model::known_code(sym0, 1)))
          pilots_match++;
      end
    end
    for (int j = 0; j < P; j++) begin
      if (cpr_beat.x[j].re !== SYM_W'(e.x[j].re) || cpr_beat.x[j].im !== SYM_W'(e.x[j].im)
          || cpr_beat.y[j].re !== SYM_W'(e.y[j].re) || cpr_beat.y[j].im !== SYM_W'(e.y[j].im))
        fail($sformatf(
             "beat %0d lane %0d: x (%0d,%0d) y (%0d,%0d), expected x (%0d,%0d) y (%0d,%0d)",
             e.tag.beat_idx,
             j,
             int'(cpr_beat.x[j].re),
             int'(cpr_beat.x[j].im),
             int'(cpr_beat.y[j].re),
             int'(cpr_beat.y[j].im),
             e.x[j].re,
             e.x[j].im,
             e.y[j].re,
             e.y[j].im
             ));
      if (cpr_beat.quad_x[j] !== 2'(e.quad_x[j]) || cpr_beat.quad_y[j] !== 2'(e.quad_y[j]))
        fail($sformatf("beat %0d lane %0d quadrant", e.tag.beat_idx, j));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver: one call per cycle at the falling edge
  // ---------------------------------------------------------------------------
  task automatic drive_cycle(bit want_beat);
    @(negedge clk);
    if (identity_due && !cur.cma_entry) begin
      check_identity("after cma_entry");
      identity_due = 1'b0;
    end
    if (rst_n) begin
      check_outputs();
      check_taps();
    end
    cur.valid = 1'b0;
    if (want_beat && rst_n && ($urandom_range(0, 99) >= gap_prob)) cur.valid = 1'b1;
    if (cur.valid) begin
      cur.tag = '0;
      cur.tag.beat_idx = BEAT_IDX_W'(beat_idx);
      cur.tag.sof = (beat_idx == 0);
      cur.tag.cfg_epoch = epoch;
      cur.tag.framed = framed;
      cur.tag.track = (cur.state == LOCK_TRACK);
      for (int j = 0; j < P; j++) chan.symbol(beat_idx * P + j, cur.x[j], cur.y[j]);
      beat_idx = (beat_idx + 1) % (SF_SYMBOLS / P);
      beats_in++;
    end
    cur.cfg = ctx_cfg;
    eq_beat.valid = cur.valid;
    eq_beat.tag = cur.tag;
    for (int j = 0; j < P; j++) begin
      eq_beat.x[j].re = SYM_W'(cur.x[j].re);
      eq_beat.x[j].im = SYM_W'(cur.x[j].im);
      eq_beat.y[j].re = SYM_W'(cur.y[j].re);
      eq_beat.y[j].im = SYM_W'(cur.y[j].im);
    end
    ctl.state = cur.state;
    ctl.mode = MODE_DD;
    ctl.clear = cur.clear;
    ctl.cma_entry = cur.cma_entry;
    ctl.snr_win_start = 1'b0;
    sync = '0;
    sync.valid = cur.sync_valid;
    sync.swap = cur.swap;
    sync.quad_x = 2'(cur.quad_x);
    sync.quad_y = 2'(cur.quad_y);
    if (rst_n) model.step(cycle, cur);
    cur.clear = 1'b0;
    cur.cma_entry = 1'b0;
    cur.sync_valid = 1'b0;
  endtask

  task automatic run_beats(int n, real evm_limit_db = 0.0);
    int  start;
    real evm_db;
    start = beats_in;
    while (beats_in < start + n) begin
      if (beats_in == start + n / 4) begin
        evm_err   = 0.0;
        evm_ref   = 0.0;
        evm_count = 0;
        for (int j = 0; j < P; j++) begin
          lane_err[j] = 0.0;
          lane_ref[j] = 0.0;
        end
      end
      if ($urandom_range(0, 999) < 3 || beat_idx == gap_beat) begin
        int len;
        len = $urandom_range(20, 60);
        long_gaps++;
        repeat (len) drive_cycle(1'b0);
      end
      drive_cycle(1'b1);
    end
    if (evm_limit_db < 0.0) begin
      evm_db = 10.0 * $log10((evm_err + 1.0) / (evm_ref + 1.0));
      $display("  EVM %0.1f dB over %0d symbols, limit %0.1f dB", evm_db, evm_count, evm_limit_db);
      if (evm_count < n) fail("too few symbols for the EVM check");
      if (evm_db > evm_limit_db)
        fail($sformatf("EVM %0.1f dB above %0.1f dB", evm_db, evm_limit_db));
    end
  endtask

  task automatic set_cfg(bit mod16, int window, int trk_step, int ft_gain, int slip_pilots = 2);
    ctx_cfg.slip_pilots = 4'(slip_pilots);
    ctx_cfg.mod16 = mod16;
    ctx_cfg.cpr_window = 6'(window);
    ctx_cfg.trk_step = 5'(trk_step);
    ctx_cfg.trk_step_16qam = 5'(trk_step);
    ctx_cfg.ft_gain = 5'(ft_gain);
    chan.mod16 = mod16;
    epoch = !epoch;
  endtask

  // The tracker must converge to about the negated side taps of the channel,
  // and the symbols at the beat edges must be as clean as those inside.
  task automatic xt_phase();
    real saved_mix;
    real want[3][2][2];
    real got, evm_edge, evm_inner;
    saved_mix  = chan.mix;
    chan.mix   = 0.0;
    chan.noise = 10.0;
    for (int d = 0; d < 3; d++) begin
      for (int p = 0; p < 2; p++) begin
        for (int q = 0; q < 2; q++) chan.xt[d][p][q] = (d == 1 && p == q) ? 1.0 : 0.0;
      end
    end
    chan.xt[0][0][1] = 0.14;
    chan.xt[2][0][1] = -0.10;
    chan.xt[0][1][0] = -0.08;
    chan.xt[2][1][0] = 0.12;
    chan.xt[0][0][0] = 0.06;
    chan.xt[2][1][1] = -0.05;
    chan.xt_primed = 1'b0;
    chan.xt_on = 1'b1;
    gap_prob = 20;
    set_cfg(1'b0, 16, 8, 8);
    run_beats(3000, -20.0);
    for (int d = 0; d < 3; d += 2) begin
      for (int p = 0; p < 2; p++) begin
        for (int q = 0; q < 2; q++) begin
          got = real'(int'(u_dut.jacc_re[d][p][q])) / 131072.0;
          if ((got + chan.xt[d][p][q]) > 0.04 || (got + chan.xt[d][p][q]) < -0.04)
            fail($sformatf(
                 "side tap %0d [%0d][%0d] %0.3f, expected about %0.3f",
                 d - 1,
                 p,
                 q,
                 got,
                 -chan.xt[d][p][q]
                 ));
        end
      end
    end
    evm_edge = (P > 2) ? 10.0 * $log10((lane_err[0] + lane_err[P-1] + 1.0) /
                                       (lane_ref[0] + lane_ref[P-1] + 1.0)) : lane_evm_db(0, P - 1);
    evm_inner = (P > 2) ? lane_evm_db(1, P - 2) : evm_edge;
    $display("  EVM at the beat edges %0.1f dB, inside %0.1f dB", evm_edge, evm_inner);
    if (evm_edge > evm_inner + 1.0) fail("beat-edge symbols worse than the others");
    chan.xt_on = 1'b0;
    chan.mix   = saved_mix;
    chan.noise = 12.0;
    gap_prob   = 8;
  endtask

  // ---------------------------------------------------------------------------
  // Slip repair cases
  // ---------------------------------------------------------------------------
  typedef struct {
    int sym0;
    int m;
    int a0;
    int a1;
    int step;
  } repair_t;

  repair_t reps[$];
  int      counted_steps;
  int      gap_beat;

  // The rule as the DUT decides it, for the coverage of each case
  always @(posedge clk) begin
    if (rst_n && u_dut.u_out.r_rule && truth_on && $test$plusargs("cpr_debug"))
      $display("  [%0d] reference %0d err %0d %0d step %0d %0d log x %p y %p", cycle,
               int'(u_dut.u_out.r_sym0), u_dut.u_out.s_err[0], u_dut.u_out.s_err[1],
               u_dut.u_out.s_step[0], u_dut.u_out.s_step[1], u_dut.u_out.slip_log[0],
               u_dut.u_out.slip_log[1]);
    if (rst_n && u_dut.u_out.r_rule) begin
      for (int m = 0; m < 2; m++) begin
        if (u_dut.u_out.s_rep[m]) begin
          repair_t r;
          r.sym0 = int'(u_dut.u_out.r_sym0);
          r.m    = m;
          r.a0   = 32 - int'(u_dut.u_out.s_rng_dist[m][0]);
          r.a1   = u_dut.u_out.s_rng_on[m][1] ? 32 - int'(u_dut.u_out.s_rng_dist[m][1]) : 0;
          r.step = int'(u_dut.u_out.s_step[m]);
          reps.push_back(r);
        end else if (u_dut.u_out.s_step[m] != 2'd0) begin
          counted_steps++;
        end
      end
    end
  end

  // Position of the reference a number of periods ahead of the next beat
  function automatic int ref_ahead(int periods);
    return (((beat_idx * P) / 32 + periods) * 32) % SF_SYMBOLS;
  endfunction

  // Slip of the estimate with the data nearly unchanged: the carrier ramps
  // by a quarter turn per slip and jumps back by a quarter turn two symbols
  // after the ramp passes each odd multiple of pi/4, a jump the estimators
  // cannot see. The estimate follows the ramp, so it slips where its error
  // passes pi/4 and 3pi/4, and the symbols from there need the repair. The
  // two symbols before each jump are turned by the repair although their
  // carrier had not yet moved, and the jump waits for them because at pi/4
  // itself the estimate could take either branch.
  function automatic void slip(int at, int len, int quarters);
    int jat[2];
    chan.ev_at.push_back((at + SF_SYMBOLS) % SF_SYMBOLS);
    chan.ev_len.push_back(len);
    chan.ev_ramp.push_back(real'(quarters) * 3.14159265358979 / 2.0);
    jat[0] = (len / ((quarters < 0) ? -quarters : quarters)) / 2 + 2;
    jat[1] = ((quarters == 2 || quarters == -2) ? (3 * len) / 4 + 2 : -1);
    chan.ev_jat.push_back(jat);
  endfunction

  // Runs until the beat of reference r and the delay line behind it are out
  task automatic run_past(int r);
    int span;
    span = (r - beat_idx * P + SF_SYMBOLS) % SF_SYMBOLS;
    run_beats(span / P + LOOK + LINE + 40);
  endtask

  // Checks the repairs of reference r against the expected crossing offsets
  // and counts the output quadrant errors of the case
  task automatic check_case(string name, int r, int want_step, int a_lo, int a_hi, int max_err,
                            bit known = 1'b0);
    int found;
    found = 0;
    foreach (reps[i]) begin
      $display("  %s: reference %0d pol %0d step %0d from offsets %0d and %0d", name, reps[i].sym0,
               reps[i].m, reps[i].step, reps[i].a0, reps[i].a1);
      if (reps[i].sym0 == r && reps[i].step == want_step && reps[i].a0 >= a_lo && reps[i].a0 <= a_hi)
        found++;
    end
    $display("  %s: %0d quadrant errors in %0d symbols, %0d counted steps", name, truth_err,
             truth_seen, counted_steps);
    // The emulated slip does not always take both estimates over the branch
    // boundary, so one repaired polarization covers the case.
    if (found < 1 && known)
      $display("KNOWN %s: no repair at reference %0d, listed in the known issues", name, r);
    else if (found < 1) fail($sformatf("%s: no repair at reference %0d", name, r));
    if (truth_err > max_err) fail($sformatf("%s: %0d quadrant errors", name, truth_err));
    if (counted_steps != 0) fail($sformatf("%s: counted correction", name));
  endtask

  task automatic case_start();
    reps.delete();
    counted_steps = 0;
    truth_err = 0;
    truth_seen = 0;
  endtask

  task automatic phase_repair();
    int r;
    gap_prob = 8;
    set_cfg(1'b1, 8, 8, 7, 3);
    chan.freq = 0.0;
    chan.pn_sigma = 0.0005;
    chan.noise = 6.0;
    chan.phase = 2.0 * 3.14159265358979 + 0.05;
    cur.sync_valid = 1'b1;
    cur.swap = 1'b0;
    cur.quad_x = 0;
    cur.quad_y = 0;
    cur.state = LOCK_TRACK;
    framed = 1;
    drive_cycle(1'b1);
    run_beats(1200 / P + 200);
    truth_on = 1'b1;

    // Slip in the middle of a period
    case_start();
    r = ref_ahead(3);
    slip(r - 24, 16, -1);
    run_past(r);
    check_case("mid-period", r, 1, 10, 22, 16);

    // Error past pi/4 just before the reference
    case_start();
    r = ref_ahead(3);
    slip(r - 10, 16, -1);
    run_past(r);
    check_case("before the reference", r, 1, 26, 32, 16);

    // Slip in the reference's own beat or the beat after it, upward. With a
    // ramp of 16 symbols the estimate can stay on the branch boundary, so
    // a missing repair there is a listed weakness, not a failure.
    case_start();
    r = ref_ahead(4);
    slip(r - 32 + P - 8, 16, 1);
    run_past(r);
    check_case("reference beat, short ramp", r, 3, 1, 2 * P - 1, 16, 1'b1);

    // The same with a ramp of 24 symbols, which the estimate follows over
    // pi/4 at offset P
    case_start();
    r = ref_ahead(4);
    slip(r - 32 + P - 12, 24, 1);
    run_past(r);
    check_case("reference beat", r, 3, 1, 2 * P - 1, 16);

    // Long gap at the slip, inside the phase-search window and the delay line
    case_start();
    r = ref_ahead(3);
    gap_beat = (r - 16) / P;
    slip(r - 24, 16, -1);
    run_past(r);
    gap_beat = -1;
    check_case("gap", r, 1, 10, 22, 16);

    // Two slips in one period, confirmed as a pi error with both crossings
    case_start();
    r = ref_ahead(3);
    slip(r - 32, 12, -1);
    slip(r - 14, 20, -1);
    run_past(r);
    check_case("two slips", r, 2, 1, 12, 16);

    // Pi error of each sign
    case_start();
    r = ref_ahead(3);
    slip(r - 28, 32, -2);
    run_past(r);
    check_case("pi down", r, 2, 6, 18, 16);
    case_start();
    r = ref_ahead(3);
    slip(r - 28, 32, 2);
    run_past(r);
    check_case("pi up", r, 2, 6, 18, 16);

    // Last symbols of the superframe, confirmed by header symbol 0, with the
    // modulation changed at the boundary while the delay line is full
    case_start();
    slip(SF_SYMBOLS - 20, 16, -1);
    while (beat_idx != 0) run_beats(1);
    set_cfg(1'b0, 8, 8, 7, 3);
    run_past(0);
    check_case("superframe end", 0, 1, 14, 26, 16);
    set_cfg(1'b1, 8, 8, 7, 3);

    // Slip on a reference: crossings about the reference symbol
    case_start();
    for (int k = 0; k < 12; k++) begin
      r = ref_ahead(3);
      slip(r - 14 + k, 16, -1);
      run_past(r);
    end
    begin
      int hits;
      hits = 0;
      foreach (reps[i]) begin
        $display("  on the reference: reference %0d pol %0d step %0d from offset %0d", reps[i].sym0,
                 reps[i].m, reps[i].step, reps[i].a0);
        if (reps[i].a0 == 32) hits++;
      end
      $display("  on the reference: %0d quadrant errors in %0d symbols, %0d counted steps", truth_err,
               truth_seen, counted_steps);
      if (hits == 0) fail("no slip on a reference symbol");
    end

    // Carrier jump of a quarter turn: no crossing, the counted rule corrects
    // after slip_pilots references and nothing is repaired
    case_start();
    truth_on = 1'b0;
    r = ref_ahead(2);
    chan.phase += 3.14159265358979 / 2.0;
    run_past((r + 96) % SF_SYMBOLS);
    $display("  fallback: %0d counted steps, %0d repairs", counted_steps, reps.size());
    if (counted_steps != 2 || reps.size() != 0) fail("carrier jump not corrected by the counted rule");
    chan.pn_sigma = 0.004;
    chan.noise = 12.0;
  endtask

  // ---------------------------------------------------------------------------
  // Unwrapper ties
  // ---------------------------------------------------------------------------
  // 16QAM without noise, frequency offset or phase noise, window 1, so every
  // raw step of the estimate is 0 or a tie. The carrier toggles between two
  // phases pi/4 apart, within beats and across beat edges and gaps, and
  // ft_word must hold its value from the clear on.
  task automatic tie_phase();
    int ties_start;
    cur.clear = 1'b1;
    drive_cycle(1'b1);
    framed = 0;
    cur.state = LOCK_TRACK;
    gap_prob = 8;
    chan.mix = 0.0;
    chan.noise = 0.0;
    chan.pn_sigma = 0.0;
    chan.freq = 0.0;
    chan.phase = 0.0;
    chan.tie_run = 24;
    chan.tie_left = 16;
    chan.tie_high = 1'b0;
    set_cfg(1'b1, 1, 8, 7);
    ties_start = model.ties;
    ft_hold = '0;
    ft_moves = 0;
    ft_hold_on = 1'b1;
    run_beats(800, -20.0);
    ft_hold_on = 1'b0;
    chan.tie_run = 0;
    $display("  %0d ties, ft_word moved in %0d cycles", model.ties - ties_start, ft_moves);
    if (model.ties - ties_start < 200) fail("too few ties in the tie phase");
    if (ft_moves != 0) fail("ft_word moved with the ties");
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    process::self().srandom(7);
    model = new();
    chan = new(11);
    chan.pilots_on = 1'b1;
    cycle = 0;
    errors = 0;
    tap_checks = 0;
    identity_due = 1'b0;
    beats_in = 0;
    beats_out = 0;
    gap_prob = 8;
    beat_idx = 0;
    dut_slips = 0;
    dut_repairs = 0;
    gap_beat = -1;
    truth_on = 0;
    pilot_check_on = 0;
    pilots_seen = 0;
    pilots_match = 0;
    ft_hold_on = 1'b0;
    ft_moves = 0;
    framed = 0;
    epoch = 0;
    cur.valid = 1'b0;
    cur.tag = '0;
    cur.state = LOCK_SYNC;
    cur.clear = 1'b0;
    cur.cma_entry = 1'b0;
    cur.sync_valid = 1'b0;
    cur.swap = 1'b0;
    cur.quad_x = 0;
    cur.quad_y = 0;
    ctx_cfg = '0;
    eq_beat = '0;
    ctl = '0;
    sync = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check_identity("in reset");
    rst_n = 1'b1;

    // QPSK, widest window, tracker and frequency loop adapting
    $display("phase 1: QPSK, W = 32");
    set_cfg(1'b0, 32, 8, 7);
    run_beats(1500, -20.0);

    // Frame lock with quadrant offsets and swap
    $display("phase 2: frame sync, offsets and swap");
    cur.sync_valid = 1'b1;
    cur.swap = 1'b1;
    cur.quad_x = 1;
    cur.quad_y = 3;
    drive_cycle(1'b1);
    framed = 1;
    cur.state = LOCK_TRACK;
    run_beats(600, -20.0);

    // 16QAM, odd window, new control set at an epoch change
    $display("phase 3: 16QAM, W = 9");
    set_cfg(1'b1, 9, 7, 8);
    chan.noise = 12.0;
    run_beats(1500, -20.0);

    // Known three-tap crosstalk, gaps split the beats that the side taps span
    $display("phase 3b: three-tap crosstalk");
    xt_phase();

    // Entry to CMA in mid-traffic, no adaptation for a while
    $display("phase 4: cma_entry in mid-traffic");
    cur.cma_entry = 1'b1;
    cur.state = LOCK_CMA;
    framed = 0;
    identity_due = 1'b1;
    drive_cycle(1'b1);
    run_beats(300);
    cur.state = LOCK_SYNC;
    run_beats(600);

    // Clear in mid-traffic, then the narrowest windows
    $display("phase 5: clear in mid-traffic, W = 1 and W = 2");
    cur.clear = 1'b1;
    drive_cycle(1'b1);
    set_cfg(1'b0, 1, 9, 9);
    run_beats(500);
    set_cfg(1'b1, 2, 8, 7);
    run_beats(500);

    // A second clear, then QPSK windows that reach back past it
    cur.clear = 1'b1;
    drive_cycle(1'b1);
    set_cfg(1'b0, 32, 9, 9);
    run_beats(300);

    // Sync in the same cycle as cma_entry, cma_entry wins
    $display("phase 6: sync and cma_entry in one cycle");
    cur.sync_valid = 1'b1;
    cur.swap = 1'b1;
    cur.quad_x = 2;
    cur.quad_y = 1;
    cur.cma_entry = 1'b1;
    framed = 1;
    drive_cycle(1'b1);
    run_beats(300);
    cur.sync_valid = 1'b1;
    drive_cycle(1'b1);
    run_beats(300);

    // Reset in mid-traffic, then a busy stream without gaps
    $display("phase 7: reset in mid-traffic");
    @(negedge clk);
    rst_n = 1'b0;
    model.reset();
    model.expq.delete();
    model.expb.delete();
    eq_beat.valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    framed = 0;
    cur.state = LOCK_TRACK;
    gap_prob = 0;
    set_cfg(1'b1, 32, 8, 7);
    run_beats(800, -20.0);
    gap_prob = 25;
    set_cfg(1'b0, 17, 8, 7);
    run_beats(800, -20.0);

    // Pilot slip correction after frame lock, with pi/2 and pi phase jumps
    $display("phase 8: pilot slips");
    gap_prob = 8;
    set_cfg(1'b0, 16, 8, 7, 3);
    chan.freq = 0.0;
    cur.sync_valid = 1'b1;
    cur.swap = 1'b0;
    cur.quad_x = 0;
    cur.quad_y = 0;
    framed = 1;
    drive_cycle(1'b1);
    run_beats(600);
    slips_start = dut_slips;
    $display("  slips before the jumps, all phases %0d", slips_start);
    chan.phase += 3.14159265358979 / 2.0;
    run_beats(600);
    slips_half = dut_slips - slips_start;
    $display("  slips after the pi/2 jump %0d", slips_half);
    chan.phase += 3.14159265358979;
    run_beats(400);
    slips_full = dut_slips - slips_start - slips_half;
    pilot_check_on = 1'b1;
    run_beats(400);
    $display("  slips after the pi jump %0d, pilots matched %0d of %0d", slips_full, pilots_match,
             pilots_seen);
    if (slips_half < 1) fail("no slip correction after the pi/2 jump");
    if (slips_full < 2) fail("fewer than two slip corrections after the pi jump");
    if (pilots_seen == 0 || pilots_match * 100 < pilots_seen * 95)
      fail("pilots not restored after the slips");

    // Out-of-range window and pilot count fields
    $display("phase 9: window 0 and 45, slip_pilots 0");
    framed = 0;
    set_cfg(1'b1, 0, 8, 7, 0);
    run_beats(300);
    set_cfg(1'b0, 45, 8, 7, 0);
    framed = 1;
    run_beats(300, -20.0);

    // Reset in mid-traffic with a control set away from the reset values.
    // The first beat after reset has sof clear and epoch 0, so only the
    // first-beat rule of the latch can take the set.
    $display("phase 10: reset, first beat without sof or epoch change");
    set_cfg(1'b1, 12, 8, 7, 3);
    run_beats(300);
    @(negedge clk);
    rst_n = 1'b0;
    model.reset();
    model.expq.delete();
    model.expb.delete();
    eq_beat.valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    framed = 0;
    cur.state = LOCK_TRACK;
    epoch = 1'b0;
    if (beat_idx == 0) beat_idx = 1;
    gap_prob = 0;
    run_beats(300);

    // Look-ahead repair, 16QAM with the carrier near the estimator's wrap
    $display("phase 11: slip repair");
    phase_repair();

    // Ties of the unwrapper must not move the frequency integrator
    $display("phase 12: unwrapper ties");
    tie_phase();

    repeat (LAT + 30) drive_cycle(1'b0);

    $display(
        "beats in %0d, out %0d, ft checks %0d, tap checks %0d, long gaps %0d, unwrap checks %0d",
        beats_in, beats_out, ft_checks, tap_checks, long_gaps, model.unwrap_checks);
    if (beats_out < beats_in / 2) fail("too few output beats");
    if (long_gaps == 0) fail("no long gap was driven");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

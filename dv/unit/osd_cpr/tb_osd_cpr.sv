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
  localparam int WATCHDOG = 400000;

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
    int      slips;
    job_t    jobs            [   $];
    expect_t expq            [   $];
    int      unwrap_checks;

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

    function void reset_slip();
      for (int p = 0; p < 2; p++) begin
        slip_acc[p]  = 0;
        slip_cnt[p]  = 0;
        slip_err[p]  = 0;
        slip_pend[p] = 0;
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

    function void step_unwrap1(inout job_t jb);
      jb.init = init_pending;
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
        end
        psi_last[p] = jb.psi[P-1][p];
      end
      init_pending = 0;
    endfunction

    function void step_unwrap3(inout job_t jb);
      jb.total = jb.dsum[P-1][0] + jb.dsum[P-1][1];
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

    function void step_output(inout job_t jb);
      expect_t e;
      cplx_t   z [P][2];
      int pick0, sym0, turn[2], step[2], need;
      bit pilot;
      e.cycle = jb.t + LAT;
      e.tag   = jb.tag;
      for (int j = 0; j < P; j++) begin
        for (int p = 0; p < 2; p++) z[j][p] = rotate(jb.u[j][p], jb.phi[j][p], 0);
      end

      // Pilot slip rule
      sym0 = int'(jb.tag.beat_idx) * P;
      pilot = jb.tag.framed && (sym0 % 32 == 0) && (sym0 >= 64);
      need = (cfg_slip_pilots == 0) ? 1 : cfg_slip_pilots;
      step[0] = 0;
      step[1] = 0;
      if (pilot) begin
        for (int o = 0; o < 2; o++) begin
          int m, err, cnt;
          cplx_t w;
          logic [1:0] code;
          m = o ^ int'(sync_swap);
          w = quad_rot(z[0][m], (slip_acc[m] + sync_quad[m]) & 3);
          code = (o == 0) ? osd_frame_pkg::PILOT_X[(sym0 - 64) / 32] : osd_frame_pkg::PILOT_Y[(sym0 - 64) / 32];
          err = (code_turn(code_of(w)) - code_turn(int'(code))) & 3;
          if (slip_pend[o]) begin
            step[o] = (err == 1) ? 1 : 0;
            slip_cnt[o] = 0;
            slip_err[o] = 0;
            slip_pend[o] = 0;
          end else if (err == 0) begin
            slip_cnt[o] = 0;
            slip_err[o] = 0;
          end else begin
            cnt = (err == slip_err[o]) ? ((slip_cnt[o] == 15) ? 15 : slip_cnt[o] + 1) : 1;
            if (cnt >= need) begin
              step[o] = (err == 3) ? 3 : 1;
              slip_cnt[o] = 0;
              slip_err[o] = 0;
              slip_pend[o] = (err == 2);
            end else begin
              slip_cnt[o] = cnt;
              slip_err[o] = err;
            end
          end
        end
        slip_acc[0] = (slip_acc[0] + step[int'(sync_swap)]) & 3;
        slip_acc[1] = (slip_acc[1] + step[1-int'(sync_swap)]) & 3;
      end
      e.slip = pilot && (step[0] != 0 || step[1] != 0);
      if (e.slip) slips++;
      for (int p = 0; p < 2; p++) turn[p] = jb.tag.framed ? slip_acc[p] : 0;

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
              x  = jb.pick_s[i][t][q];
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
              jacc_re[t][p][q] = sat(jacc_re[t][p][q] + (gre[t][p][q] >>> trk_step), 24);
              if (t != 1 || p != q)
                jacc_im[t][p][q] = sat(jacc_im[t][p][q] + (gim[t][p][q] >>> trk_step), 24);
            end
          end
        end
      end

      if (in.clear) begin
        reset();
        while (expq.size() > 0 && expq[expq.size()-1].cycle > c) void'(expq.pop_back());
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
      if (pilots_on && n >= 64 && n < SF_SYMBOLS && n % 32 == 0) begin
        logic [1:0] code[2];
        code[0] = osd_frame_pkg::PILOT_X[(n-64)/32];
        code[1] = osd_frame_pkg::PILOT_Y[(n-64)/32];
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

  // Compare the DUT outputs of this cycle with the model
  function automatic void check_outputs();
    if (ft_word !== NCO_W'(model.ft))
      fail($sformatf("ft_word %0d, expected %0d", ft_word, model.ft));
    ft_checks++;
    if (model.expq.size() > 0 && model.expq[0].cycle < cycle)
      fail($sformatf(
           "missing output of beat %0d due in cycle %0d",
           model.expq[0].tag.beat_idx,
           model.expq[0].cycle
           ));
    while (model.expq.size() > 0 && model.expq[0].cycle < cycle) void'(model.expq.pop_front());
    if (cpr_beat.valid !== dd_ref.valid) fail("cpr_beat and dd_ref valids differ");
    if (cpr_beat.valid === 1'b1) begin
      expect_t e;
      if (model.expq.size() == 0 || model.expq[0].cycle != cycle) begin
        fail($sformatf("unexpected output beat %0d", cpr_beat.tag.beat_idx));
        return;
      end
      e = model.expq.pop_front();
      beats_out++;
      for (int j = 0; j < P; j++) begin
        accumulate_evm(int'(cpr_beat.x[j].re), int'(cpr_beat.x[j].im), j);
        accumulate_evm(int'(cpr_beat.y[j].re), int'(cpr_beat.y[j].im), j);
      end
      if (cpr_beat.tag !== e.tag) fail("cpr_beat tag");
      if (dd_ref.tag !== e.tag) fail("dd_ref tag");
      if (cpr_beat.slip !== e.slip)
        fail($sformatf("beat %0d slip %0d, expected %0d", e.tag.beat_idx, cpr_beat.slip, e.slip));
      if (cpr_beat.slip === 1'b1) dut_slips++;
      if (cpr_beat.tag.framed && pilot_check_on) begin
        int sym0;
        sym0 = int'(cpr_beat.tag.beat_idx) * P;
        if (sym0 % 32 == 0 && sym0 >= 64) begin
          pilots_seen += 2;
          if ({cpr_beat.x[0].re[SYM_W-1], cpr_beat.x[0].im[SYM_W-1]} == osd_frame_pkg::PILOT_X[(sym0 - 64) / 32])
            pilots_match++;
          if ({cpr_beat.y[0].re[SYM_W-1], cpr_beat.y[0].im[SYM_W-1]} == osd_frame_pkg::PILOT_Y[(sym0 - 64) / 32])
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
      if ($urandom_range(0, 999) < 3) begin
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
    pilot_check_on = 0;
    pilots_seen = 0;
    pilots_match = 0;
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
    eq_beat.valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    framed = 0;
    cur.state = LOCK_TRACK;
    epoch = 1'b0;
    if (beat_idx == 0) beat_idx = 1;
    gap_prob = 0;
    run_beats(300);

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

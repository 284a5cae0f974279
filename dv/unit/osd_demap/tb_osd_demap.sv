// =============================================================================
// tb_osd_demap.sv : demapper LLR, SNR and framing unit test
// =============================================================================

import osd_pkg::*;

// -----------------------------------------------------------------------------
// Reference arithmetic
// -----------------------------------------------------------------------------
class osd_demap_ref;

  static function int llr_metric(int x, bit mod16, int b, int bound);
    int a;
    a = (x < 0) ? -x : x;
    if (!mod16) return (b < 2) ? 3 * x : 0;
    if (b < 2) begin
      if (x > bound) return 2 * x - bound;
      if (x < -bound) return 2 * x + bound;
      return x;
    end
    return a - bound;
  endfunction

  static function int llr_value(int m, int scale, output bit sat);
    int v;
    int r;
    v = m * scale;
    if (v >= 0) r = (v + 2048) / 4096;
    else r = -((-v + 2048) / 4096);
    if (r == 0 && v > 0) r = 1;
    if (r == 0 && v < 0) r = -1;
    sat = (r > 31) || (r < -31);
    if (r > 31) r = 31;
    if (r < -31) r = -31;
    return r;
  endfunction

  static function int decision(int x, bit mod16);
    int a;
    a = (x < 0) ? -x : x;
    if (!mod16 || a > 256) return (x < 0) ? -384 : 384;
    return (x < 0) ? -128 : 128;
  endfunction

  static function int db(longint unsigned v, int bias);
    int  e;
    int  f;
    real et;
    real mt;
    if (v == 0) v = 1;
    e = 0;
    for (int i = 0; i < 64; i++) if (v[i]) e = i;
    if (e >= 7) f = int'((v >> (e - 7)) & 127);
    else f = int'((v << (7 - e)) & 127);
    et = 256.0 * 10.0 * $log10(2.0) * (e + bias);
    mt = 256.0 * 10.0 * $log10(1.0 + (f + 0.5) / 128.0);
    return $rtoi(et + 0.5) + $rtoi(mt + 0.5);
  endfunction

  // 16QAM boundary 2gD of a gain in Q2.14
  static function int bound(int gain);
    return (gain + 32) >> 6;
  endfunction

  static function int snr(longint unsigned es, longint unsigned ee);
    int d;
    d = db(es, 14) - db(ee, 0);
    d = d & 16'hffff;
    if (d >= 32768) d -= 65536;
    return d;
  endfunction

endclass

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
module tb_osd_demap_bench #(
    parameter osd_cfg_t CFG = '{nsc: 1, p: 4, ntaps: 7, slot_cycles: 16, lead: 4}
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int P = CFG.p;
  localparam int BEATS = 8192 / P;
  localparam int MAXC = 260000;

  `include "osd_types.svh"

  logic                      rst_n;
  osd_ctx_cfg_t              ctx_cfg;
  osd_ctx_ctl_t              ctl;
  osd_ctx_cnt_t              cnt;
  logic                      buf_error;
  logic                      wd_expired;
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

  osd_demap #(
      .CFG       (CFG),
      .cpr_beat_t(osd_cpr_beat_t),
      .llr_axis_t(osd_llr_axis_t),
      .sts_axis_t(osd_sts_axis_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_cfg     (ctx_cfg),
      .ctl         (ctl),
      .cnt         (cnt),
      .buf_error   (buf_error),
      .wd_expired  (wd_expired),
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
  // Model state
  // ---------------------------------------------------------------------------
  typedef logic [P-1:0][1:0][3:0][LLR_W-1:0] llr_data_t;

  typedef struct {
    bit              valid;
    bit              dropped;
    bit              sof;
    bit              start;
    bit              last;
    bit              track;
    bit              framed;
    bit              slip;
    bit              repaired;
    bit              win;
    bit              win_first;
    bit              win_last;
    bit              mod16;
    int              snr_thr;
    int              hdr_thr;
    bit [P-1:0]      payload;
    llr_data_t       data;
    longint unsigned ee;
    longint unsigned es;
    int              hdr;
    bit              sat;
    longint          gain_a;
    longint          gain_b;
  } beat_t;

  typedef struct {
    longint unsigned ee;
    longint unsigned es;
    int              hdr;
    int              slips;
    int              repairs;
    bit              sat;
    bit              framed;
    bit              mod16;
    int              snr_thr;
    int              hdr_thr;
    longint unsigned wee;
    longint unsigned wes;
    int              wthr;
  } acc_t;

  beat_t         arr           [MAXC];
  acc_t          acc_hist      [MAXC];
  bit            exp_llr_v     [MAXC];
  osd_llr_axis_t exp_llr       [MAXC];
  bit            exp_end       [MAXC];
  bit            exp_end_cut   [MAXC];
  bit            exp_end_hmiss [MAXC];
  bit            exp_end_slow  [MAXC];
  int            exp_end_snr   [MAXC];
  acc_t          exp_end_acc   [MAXC];
  bit            exp_win_done  [MAXC];
  bit            exp_win_pass  [MAXC];
  bit            exp_sts_v     [MAXC];
  bit            exp_open      [MAXC];
  osd_status_t   exp_sts       [MAXC];

  // gain register, accumulators and the update in flight
  localparam int GAIN_START = 16384;
  int            m_gain;
  int            m_bound;
  longint        m_gain_a;
  longint        m_gain_b;
  bit            m_upd_on;
  int            m_upd_at;
  longint        m_upd_s;
  int            m_upd_shift;
  int            n_gain_upd;
  int            n_gain_hold;
  int            m_gain_min;

  // stage 0 state
  bit            m_cfg_valid;
  bit            m_epoch;
  bit            m_mod16;
  int            m_scale_qpsk;
  int            m_scale_16qam;
  int            m_snr_thr;
  int            m_hdr_thr;
  bit            m_win_open;
  bit            m_win_fresh;
  int            m_win_count;
  int            m_slip_count;
  int            slip_div = 300;
  int            m_prev_idx;
  int            m_slip_vis    [MAXC];

  // stage 8 state
  bit            m_open;
  bit            m_tail;
  bit            m_open_mod16;
  bit            m_wd_prev;
  int            m_snr_reg;
  int            m_sf_count;
  bit            m_flag_buf;
  bit            m_flag_wd;
  acc_t          m_acc;

  int            n_sent_sf;
  int            n_beats_sent;
  int            n_status;
  int            n_rep_sat;
  int            n_rep_some;
  int            n_cut;
  int            n_win;
  int            n_sat;
  int            n_beats_qpsk;
  int            n_beats_16qam;
  int            n_sof_sent;
  int            n_race;
  int            n_tail;
  int            n_tail_last;

  // ---------------------------------------------------------------------------
  // Model step for cycle k, inputs of cycle k
  // ---------------------------------------------------------------------------
  task automatic model_step(int k);
    beat_t b;
    bit    clr;
    bit    close_evt;
    bit    out_v;
    bit    out_last;
    bit    out_cut;
    bit    out_sent;
    bit    end_d;
    beat_t c7;
    bit    beat7;
    bit    hold;

    clr = ctl.clear;
    hold = clr || ctl.state == LOCK_OFF || ctl.state == LOCK_CMA;

    // status of a superframe ending in this cycle
    if (exp_end[k]) begin
      if (ctl.state != LOCK_OFF) begin
        osd_status_t s;
        m_sf_count     = (m_sf_count + 1) & 16'hffff;
        s              = '0;
        s.sf_count     = 16'(m_sf_count);
        s.state        = ctl.state;
        s.framed       = exp_end_acc[k].framed;
        s.cut          = exp_end_cut[k];
        s.hdr_miss     = exp_end_hmiss[k];
        s.mod16        = exp_end_acc[k].mod16;
        s.hdr_matches  = 8'(exp_end_acc[k].hdr);
        s.snr          = 16'(exp_end_snr[k]);
        s.slip_count   = 16'(m_slip_vis[k]);
        s.slips        = 8'(exp_end_acc[k].slips);
        s.err_flags[0] = m_flag_buf || buf_error;
        s.err_flags[1] = m_flag_wd || wd_expired;
        s.err_flags[2] = exp_end_acc[k].sat;
        s.err_flags[7:3] = 5'(exp_end_acc[k].repairs);
        s.lock_count   = cnt.lock_count;
        s.lol_count    = cnt.lol_count;
        exp_sts_v[k+1] = 1;
        exp_sts[k+1]   = s;
      end
      m_flag_buf = 0;
      m_flag_wd  = 0;
    end else begin
      m_flag_buf = m_flag_buf || buf_error;
      m_flag_wd  = m_flag_wd || wd_expired;
    end
    if (clr || ctl.state == LOCK_OFF) m_sf_count = 0;

    // stage 0
    b = '{default: 0};
    b.valid = cpr_beat.valid && !clr;
    if (b.valid) begin
      if (!m_cfg_valid || cpr_beat.tag.sof || cpr_beat.tag.cfg_epoch != m_epoch) begin
        m_cfg_valid   = 1;
        m_epoch       = cpr_beat.tag.cfg_epoch;
        m_mod16       = ctx_cfg.mod16;
        m_scale_qpsk  = ctx_cfg.llr_scale_qpsk;
        m_scale_16qam = ctx_cfg.llr_scale_16qam;
        m_snr_thr     = int'($signed(ctx_cfg.snr_thresh));
        m_hdr_thr     = ctx_cfg.hdr_thresh;
        m_bound       = osd_demap_ref::bound(m_gain);
      end
      b.sof     = cpr_beat.tag.sof;
      b.start   = cpr_beat.tag.sof || (cpr_beat.tag.beat_idx != 12'(m_prev_idx + 1));
      b.last    = cpr_beat.tag.beat_idx == BEATS - 1;
      b.track   = cpr_beat.tag.track;
      b.framed  = cpr_beat.tag.framed;
      b.slip    = cpr_beat.slip;
      b.repaired = cpr_beat.slip_repaired;
      b.mod16   = m_mod16;
      b.snr_thr = m_snr_thr;
      b.hdr_thr = m_hdr_thr;
      for (int j = 0; j < P; j++) begin
        int n;
        n = cpr_beat.tag.beat_idx * P + j;
        b.payload[j] = (n >= 64) && (n % 32 != 0);
        for (int q = 0; q < 2; q++) begin
          osd_sym_t sy;
          int xi;
          int xq;
          sy = (q == 0) ? cpr_beat.x[j] : cpr_beat.y[j];
          xi = sy.re;
          xq = sy.im;
          for (int l = 0; l < 4; l++) begin
            bit s;
            int x;
            x = (l % 2 == 0) ? xi : xq;
            b.data[j][q][l] =
                6'(osd_demap_ref::llr_value(osd_demap_ref::llr_metric(x, m_mod16, l, m_bound),
                                            m_mod16 ? m_scale_16qam : m_scale_qpsk, s));
            if (s && b.payload[j]) b.sat = 1;
            if (b.payload[j] && l < 2) begin
              int mag;
              int d;
              mag = (x < 0) ? -x : x;
              d = (!m_mod16 || mag > m_bound) ? 3 : 1;
              b.gain_a += longint'(d * mag);
              b.gain_b += longint'(d * d);
            end
          end
          if (b.payload[j]) begin
            int di;
            int dq;
            di = osd_demap_ref::decision(xi, m_mod16);
            dq = osd_demap_ref::decision(xq, m_mod16);
            b.ee += longint'((xi - di) * (xi - di) + (xq - dq) * (xq - dq));
            b.es += longint'((di * di + dq * dq) / 16384);
          end
          if (n < 64) begin
            bit [1:0] code;
            code = {sy.re < 0, sy.im < 0};
            if (code == ((q == 0) ? osd_frame_pkg::HDR_X[n] : osd_frame_pkg::HDR_Y[n])) b.hdr++;
          end
        end
      end
      // window
      if (m_win_open && cpr_beat.tag.framed) begin
        b.win       = 1;
        b.win_first = m_win_fresh;
        m_win_fresh = 0;
        m_win_count += $countones(b.payload);
        if (m_win_count >= 1024) begin
          b.win_last  = 1;
          m_win_open  = 0;
          m_win_count = 0;
        end
      end
    end
    if (cpr_beat.valid) m_prev_idx = cpr_beat.tag.beat_idx;
    if (clr) begin
      m_win_open  = 0;
      m_win_fresh = 0;
      m_win_count = 0;
      m_cfg_valid = 0;
    end else if (!b.win && ctl.snr_win_start && !m_win_open) begin
      m_win_open  = 1;
      m_win_fresh = 1;
      m_win_count = 0;
    end
    arr[k] = b;

    // slip counter, visible next cycle
    if (clr || ctl.state == LOCK_OFF) m_slip_count = 0;
    else if (b.valid && b.slip && m_slip_count < 65535) m_slip_count++;
    m_slip_vis[k+1] = m_slip_count;

    // a clear drops the beats in flight
    if (clr) begin
      for (int t = k - 8; t <= k; t++) if (t >= 0) arr[t].dropped = 1;
    end

    // stage 6 accumulators, visible next cycle
    if (clr) begin
      m_acc.ee = 0;
      m_acc.es = 0;
      m_acc.hdr = 0;
      m_acc.slips = 0;
      m_acc.repairs = 0;
      m_acc.sat = 0;
      m_acc.wee = 0;
      m_acc.wes = 0;
    end else if (k >= 5 && arr[k-5].valid && !arr[k-5].dropped) begin
      beat_t a;
      a = arr[k-5];
      m_acc.framed = a.framed && (a.sof || m_acc.framed);
      m_acc.mod16 = a.mod16;
      m_acc.snr_thr = a.snr_thr;
      m_acc.hdr_thr = a.hdr_thr;
      if (a.sof) begin
        m_acc.ee = a.ee;
        m_acc.es = a.es;
        m_acc.hdr = a.hdr;
        m_acc.slips = a.slip;
        m_acc.repairs = a.repaired;
        m_acc.sat = a.sat;
      end else begin
        m_acc.ee += a.ee;
        m_acc.es += a.es;
        m_acc.hdr = (m_acc.hdr + a.hdr) & 255;
        if (a.slip && m_acc.slips < 255) m_acc.slips++;
        if (a.repaired && m_acc.repairs < 31) m_acc.repairs++;
        m_acc.sat |= a.sat;
      end
      if (a.win) begin
        m_acc.wthr = a.snr_thr;
        if (a.win_first) begin
          m_acc.wee = a.ee;
          m_acc.wes = a.es;
        end else begin
          m_acc.wee += a.ee;
          m_acc.wes += a.es;
        end
      end
    end
    acc_hist[k+1] = m_acc;

    // gain: capture of a last beat in its stage 6 cycle, update in stage 8
    if (k >= 6 && arr[k-6].valid && !arr[k-6].dropped && arr[k-6].last && !hold) begin
      m_upd_on    = 1;
      m_upd_at    = k + 2;
      m_upd_s     = 128 * m_gain_a - longint'(m_gain) * m_gain_b;
      m_upd_shift = arr[k-6].mod16 ? 17 : 18;
    end
    if (hold) begin
      m_upd_on = 0;
      if (m_gain != GAIN_START) n_gain_hold++;
      m_gain = GAIN_START;
    end else if (m_upd_on && m_upd_at == k) begin
      longint g;
      g = longint'(m_gain) + ((m_upd_s + (longint'(1) << (m_upd_shift - 1))) >>> m_upd_shift);
      m_gain   = (g < 0) ? 0 : (g > 65535) ? 65535 : int'(g);
      m_upd_on = 0;
      n_gain_upd++;
      if (m_gain < m_gain_min) m_gain_min = m_gain;
    end
    if (exp_sts_v[k+1]) exp_sts[k+1].gain = 16'(m_gain);

    // gain accumulators, visible next cycle
    if (hold) begin
      m_gain_a = 0;
      m_gain_b = 0;
    end else if (k >= 5 && arr[k-5].valid && !arr[k-5].dropped) begin
      if (arr[k-5].sof) begin
        m_gain_a = arr[k-5].gain_a;
        m_gain_b = arr[k-5].gain_b;
      end else begin
        m_gain_a += arr[k-5].gain_a;
        m_gain_b += arr[k-5].gain_b;
      end
    end

    // stage 8 framing, outputs of cycle k + 1
    close_evt = clr || (wd_expired && !m_wd_prev) || ctl.cma_entry;
    m_wd_prev = wd_expired;
    beat7 = 0;
    if (k >= 7) begin
      c7    = arr[k-7];
      beat7 = c7.valid && !c7.dropped && !clr;
    end
    out_v = 0;
    out_last = 0;
    out_cut = 0;
    out_sent = 0;
    end_d = 0;
    // the rest of a cut superframe ends nothing until a count begins
    if (beat7 && c7.start) m_tail = 0;
    if (m_open && close_evt) begin
      out_v = 1;
      out_last = 1;
      out_cut = 1;
      end_d = 1;
      m_open = 0;
      m_tail = !(beat7 && c7.start);
      n_tail++;
    end else if (beat7) begin
      if (m_open && c7.sof) begin
        out_v = 1;
        out_last = 1;
        out_cut = 1;
        end_d = 1;
        m_open = 0;
      end else if (m_open) begin
        out_v = 1;
        out_sent = 1;
        out_last = c7.last;
        end_d = c7.last;
        m_open = !c7.last;
      end else if (c7.sof && c7.track && c7.framed && !ctl.clear_pending &&
                   ctl.state == LOCK_TRACK && !ctl.lol) begin
        out_v = 1;
        out_sent = 1;
        m_open = 1;
        m_open_mod16 = c7.mod16;
        n_sent_sf++;
      end else begin
        end_d = c7.last && !m_tail;
        if (c7.last && m_tail) n_tail_last++;
      end
    end
    exp_open[k+1] = m_open;
    if (out_v) begin
      osd_llr_axis_t o;
      o = '0;
      o.tvalid = 1;
      o.tlast = out_last;
      o.tuser.cut = out_cut;
      o.tuser.mod16 = out_sent ? c7.mod16 : m_open_mod16;
      if (out_sent) begin
        o.tdata = c7.data;
        o.tuser.sof = c7.sof;
        o.tuser.payload = c7.payload;
        n_beats_sent++;
        if (c7.mod16) n_beats_16qam++;
        else n_beats_qpsk++;
      end
      exp_llr_v[k+1] = 1;
      exp_llr[k+1]   = o;
      if (out_cut) n_cut++;
    end
    if (end_d && k >= 1) begin
      acc_t a;
      a                  = acc_hist[k-1];
      exp_end[k+1]       = 1;
      exp_end_cut[k+1]   = out_cut;
      exp_end_acc[k+1]   = a;
      exp_end_hmiss[k+1] = a.framed && (a.hdr < a.hdr_thr);
      exp_end_snr[k+1]   = osd_demap_ref::snr(a.es, a.ee);
      exp_end_slow[k+1]  = a.framed && (exp_end_snr[k+1] < a.snr_thr);
      m_snr_reg          = exp_end_snr[k+1];
    end
    if (beat7 && c7.win_last && k >= 1) begin
      acc_t a;
      a = acc_hist[k-1];
      exp_win_done[k+1] = 1;
      exp_win_pass[k+1] = !(osd_demap_ref::snr(a.wes, a.wee) < a.wthr);
      n_win++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check of cycle k outputs
  // ---------------------------------------------------------------------------
  task automatic check(int k);
    osd_llr_axis_t e;
    e = exp_llr_v[k] ? exp_llr[k] : '0;
    if (llr.tvalid !== e.tvalid || (e.tvalid && llr !== e)) begin
      errors++;
      if (errors < 12)
        $display(
            "llr mismatch cycle %0d: dut v%b last%b user %h, model v%b last%b user %h, data eq %b",
            k,
            llr.tvalid,
            llr.tlast,
            llr.tuser,
            e.tvalid,
            e.tlast,
            e.tuser,
            llr.tdata == e.tdata
        );
    end
    if (sf_closed !== exp_end[k] ||
        (exp_end[k] && (hdr_miss !== exp_end_hmiss[k] || snr_low !== exp_end_slow[k] ||
                        snr !== 16'(exp_end_snr[k])))) begin
      errors++;
      if (errors < 12)
        $display(
            "end mismatch cycle %0d: dut %b miss %b low %b snr %0d, model %b miss %b low %b snr %0d",
            k,
            sf_closed,
            hdr_miss,
            snr_low,
            snr,
            exp_end[k],
            exp_end_hmiss[k],
            exp_end_slow[k],
            exp_end_snr[k]
        );
    end
    if (snr_win_done !== exp_win_done[k] || (exp_win_done[k] && snr_win_pass !== exp_win_pass[k])) begin
      errors++;
      if (errors < 12)
        $display(
            "window mismatch cycle %0d: dut %b %b model %b %b",
            k,
            snr_win_done,
            snr_win_pass,
            exp_win_done[k],
            exp_win_pass[k]
        );
    end
    if (sts.tvalid !== exp_sts_v[k] || (exp_sts_v[k] && (sts.tdata !== exp_sts[k] || !sts.tlast))) begin
      errors++;
      if (errors < 12)
        $display(
            "status mismatch cycle %0d: dut %b %p\n   model %b %p",
            k,
            sts.tvalid,
            sts.tdata,
            exp_sts_v[k],
            exp_sts[k]
        );
    end
    if (llr_open !== exp_open[k]) begin
      errors++;
      if (errors < 12)
        $display("llr_open mismatch cycle %0d: dut %b model %b", k, llr_open, exp_open[k]);
    end
    if (sts.tvalid) n_status++;
    if (sts.tvalid && sts.tdata.err_flags[7:3] == 5'd31) n_rep_sat++;
    if (sts.tvalid && sts.tdata.err_flags[7:3] != 5'd0 && sts.tdata.err_flags[7:3] != 5'd31) n_rep_some++;
    if (llr.tvalid && llr.tuser.sof) n_sof_sent++;
    if (llr.tvalid && llr.tdata != '0) begin
      for (int j = 0; j < P; j++)
      for (int q = 0; q < 2; q++)
      for (int l = 0; l < 4; l++)
      if ($signed(llr.tdata[j][q][l]) == 31 || $signed(llr.tdata[j][q][l]) == -31) n_sat++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int beat_idx;
  int unframed_at = -1;
  bit sf_track;
  bit sf_framed;
  bit epoch;
  int cyc;

  // output gain of the stimulus, per mille
  int amp;

  function automatic logic signed [SYM_W-1:0] level(bit mod16, int noise);
    int l;
    int v;
    l = mod16 ? ((($urandom_range(0, 1)) ? 384 : 128)) : 384;
    l = (l * amp) / 1000;
    if ($urandom_range(0, 1)) l = -l;
    v = l + $urandom_range(0, 2 * noise) - noise;
    if ($urandom_range(0, 999) == 0) v = $urandom_range(0, 1) ? 2047 : -2048;
    if (v > 2047) v = 2047;
    if (v < -2048) v = -2048;
    return SYM_W'(v);
  endfunction

  task automatic drive_beat(bit valid, int noise);
    cpr_beat = '0;
    if (!valid) return;
    cpr_beat.valid         = 1'b1;
    cpr_beat.tag.beat_idx  = 12'(beat_idx);
    cpr_beat.tag.sof       = beat_idx == 0;
    cpr_beat.tag.cfg_epoch = epoch;
    cpr_beat.tag.framed    = sf_framed && (beat_idx != unframed_at);
    cpr_beat.tag.track     = sf_track;
    cpr_beat.slip          = ($urandom_range(1, slip_div) == 1);
    cpr_beat.slip_repaired = cpr_beat.slip && ($urandom_range(0, 1) == 0);
    for (int j = 0; j < P; j++) begin
      int n;
      n = beat_idx * P + j;
      cpr_beat.x[j].re = level(ctx_cfg.mod16, noise);
      cpr_beat.x[j].im = level(ctx_cfg.mod16, noise);
      cpr_beat.y[j].re = level(ctx_cfg.mod16, noise);
      cpr_beat.y[j].im = level(ctx_cfg.mod16, noise);
      if (n < 64 && $urandom_range(0, 9) != 0) begin
        bit [1:0] hx;
        bit [1:0] hy;
        hx = osd_frame_pkg::HDR_X[n];
        hy = osd_frame_pkg::HDR_Y[n];
        cpr_beat.x[j].re = hx[1] ? -12'sd384 : 12'sd384;
        cpr_beat.x[j].im = hx[0] ? -12'sd384 : 12'sd384;
        cpr_beat.y[j].re = hy[1] ? -12'sd384 : 12'sd384;
        cpr_beat.y[j].im = hy[0] ? -12'sd384 : 12'sd384;
      end
    end
    beat_idx = (beat_idx + 1) % BEATS;
    if (beat_idx == 0) begin
      sf_track  = ($urandom_range(0, 3) != 0);
      sf_framed = ($urandom_range(0, 5) != 0);
      amp       = $urandom_range(900, 1000);
    end
  endtask

  task automatic cycle_end();
    check(cyc);
    model_step(cyc);
    cyc++;
    if (cyc >= MAXC - 20) $fatal(1, "tb_osd_demap: model arrays exhausted");
  endtask

  // A tracked and framed beat in TRACK with no clear, CMA entry, window
  // start or buffer error, driven after the falling edge
  task automatic track_beat();
    ctl.state         = LOCK_TRACK;
    ctl.clear         = 1'b0;
    ctl.cma_entry     = 1'b0;
    ctl.clear_pending = 1'b0;
    ctl.snr_win_start = 1'b0;
    buf_error         = 1'b0;
    sf_track          = 1'b1;
    sf_framed         = 1'b1;
    drive_beat(1'b1, 40);
    #1;
    cycle_end();
  endtask

  int n_off;

  initial begin
    done = 1'b0;
    errors = 0;
    n_off = 0;
    {n_sent_sf, n_beats_sent, n_status, n_cut, n_win, n_sat, n_beats_qpsk, n_beats_16qam} = '0;
    {n_sof_sent, n_race, n_tail, n_tail_last} = '0;
    {m_cfg_valid, m_epoch, m_win_open, m_win_fresh, m_open, m_open_mod16, m_wd_prev, m_flag_buf, m_flag_wd} = '0;
    m_tail = 0;
    {m_mod16, m_scale_qpsk, m_scale_16qam, m_snr_thr, m_hdr_thr, m_win_count, m_slip_count, m_snr_reg, m_sf_count} = '0;
    m_acc = '{default: 0};
    {m_gain_a, m_gain_b, m_upd_s} = '0;
    {m_upd_on, m_upd_at, m_upd_shift, n_gain_upd, n_gain_hold, m_bound} = '0;
    m_gain = GAIN_START;
    m_gain_min = GAIN_START;
    amp = 950;
    rst_n = 1'b0;
    ctx_cfg = '0;
    ctl = '0;
    ctl.state = LOCK_TRACK;
    cnt = '{lock_count: 16'd3, lol_count: 16'd1, attempts: 16'd4, failures: 16'd0};
    buf_error = 1'b0;
    wd_expired = 1'b0;
    cpr_beat = '0;
    beat_idx = 1000 % BEATS;
    sf_track = 1'b1;
    sf_framed = 1'b1;
    epoch = 1'b0;
    ctx_cfg.mod16 = 1'b1;
    ctx_cfg.llr_scale_qpsk = 8'd40;
    ctx_cfg.llr_scale_16qam = 8'd128;
    ctx_cfg.snr_thresh = 16'(14 * 256);
    ctx_cfg.hdr_thresh = 8'd100;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cyc   = 0;

    // random phase: gaps, configuration changes, windows, slips, buffer errors
    for (int t = 0; t < 60000; t++) begin
      if (t > 0) @(negedge clk);
      ctl.clear         = 1'b0;
      ctl.snr_win_start = ($urandom_range(0, 2999) == 0);
      ctl.state         = (t >= 30000 && t < 30000 + 3 * BEATS) ? LOCK_OFF :
                          (t >= 12000 && t < 12000 + BEATS / 2) ? LOCK_CMA : LOCK_TRACK;
      ctl.cma_entry     = (t == 12000);
      if (sf_closed && ctl.state == LOCK_OFF) n_off++;
      buf_error = ($urandom_range(0, 4999) == 0);
      // dense slips for two superframes saturate both slip counts
      slip_div  = (t >= 40000 && t < 40000 + 2 * BEATS) ? 2 : 300;
      if (beat_idx == 0 && $urandom_range(0, 1) == 0) begin
        epoch                   = !epoch;
        ctx_cfg.mod16           = $urandom_range(0, 1);
        ctx_cfg.llr_scale_qpsk  = 8'($urandom_range(8, 255));
        ctx_cfg.llr_scale_16qam = 8'($urandom_range(8, 255));
        ctx_cfg.snr_thresh      = 16'($urandom_range(8 * 256, 24 * 256));
        ctx_cfg.hdr_thresh      = 8'($urandom_range(90, 128));
      end else if ($urandom_range(0, 199) == 0) begin
        // a change without an epoch toggle waits for the next sof beat
        ctx_cfg.llr_scale_qpsk  = 8'($urandom_range(8, 255));
        ctx_cfg.llr_scale_16qam = 8'($urandom_range(8, 255));
      end
      drive_beat($urandom_range(0, 99) < 95, $urandom_range(10, 110));
      #1;
      cycle_end();
    end

    // watchdog cut in mid superframe, then a clear in mid superframe
    for (int phase = 0; phase < 2; phase++) begin
      while (!(llr_open && beat_idx == BEATS / 2)) begin
        @(negedge clk);
        ctl.clear = 1'b0;
        ctl.snr_win_start = 1'b0;
        buf_error = 1'b0;
        drive_beat(1'b1, 40);
        #1;
        cycle_end();
      end
      @(negedge clk);
      drive_beat(1'b0, 0);
      if (phase == 0) wd_expired = 1'b1;
      else ctl.clear = 1'b1;
      #1;
      cycle_end();
      for (int t = 0; t < 20; t++) begin
        @(negedge clk);
        ctl.clear = 1'b0;
        drive_beat(1'b0, 0);
        #1;
        cycle_end();
      end
      beat_idx  = BEATS - 40;
      sf_track  = 1'b1;
      sf_framed = 1'b1;
      // a superframe opened while the watchdog level stays high is not cut
      for (int t = 0; t < 100; t++) begin
        @(negedge clk);
        drive_beat(1'b1, 40);
        #1;
        cycle_end();
      end
      wd_expired = 1'b0;
    end

    // Reset scales, the modulation toggled at every superframe: each beat
    // must take the scale of its own modulation
    ctx_cfg.llr_scale_qpsk  = 8'd32;
    ctx_cfg.llr_scale_16qam = 8'd128;
    for (int t = 0; t < 4 * BEATS + 200; t++) begin
      @(negedge clk);
      ctl.clear = 1'b0;
      if (beat_idx == 0) begin
        epoch         = !epoch;
        ctx_cfg.mod16 = !ctx_cfg.mod16;
      end
      drive_beat(1'b1, 40);
      #1;
      cycle_end();
    end

    // A clear requested near the end of a sent superframe, with the next sof
    // beat right after TLAST or after a gap. clear_pending and clear are
    // driven as osd_ctx drives them. Variant 4 raises clear_pending and never
    // clears, so the next superframe ends unsent with its own status record.
    for (int variant = 0; variant < 5; variant++) begin
      int gap_left;
      bit pend;
      bit clear_next;
      bit pend_once;
      int cut_before;
      int status_before;
      int sof_before;
      int ticks;
      gap_left = (variant == 1) ? 3 : (variant == 3) ? 9 : 0;
      pend_once = (variant == 4);
      while (!(llr_open && beat_idx == BEATS - 4)) begin
        @(negedge clk);
        track_beat();
      end
      cut_before    = n_cut;
      status_before = n_status;
      sof_before    = n_sof_sent;
      pend          = 1'b1;
      clear_next    = 1'b0;
      ticks         = pend_once ? BEATS + 40 : 60;
      for (int t = 0; t < ticks; t++) begin
        @(negedge clk);
        ctl.clear         = clear_next;
        ctl.clear_pending = pend;
        clear_next        = 1'b0;
        if (pend && !llr_open) begin
          if (cyc >= 7 && arr[cyc-7].valid && arr[cyc-7].sof) n_race++;
          clear_next = !pend_once;
          pend       = 1'b0;
        end
        sf_track  = 1'b1;
        sf_framed = 1'b1;
        if (beat_idx == 0 && gap_left > 0) begin
          drive_beat(1'b0, 0);
          gap_left--;
        end else begin
          drive_beat(1'b1, 40);
        end
        #1;
        cycle_end();
      end
      ctl.clear_pending = 1'b0;
      // The sof beat of variant 3 arrives after the clear and opens as usual.
      // Variant 4 runs on into the superframe after the unsent one.
      if (n_cut != cut_before || n_sof_sent != sof_before + ((variant >= 3) ? 1 : 0) ||
          n_status != status_before + (pend_once ? 2 : 1)) begin
        errors++;
        $display("tb_osd_demap p=%0d: clear variant %0d cut %0d sof sent %0d status %0d", P,
                 variant, n_cut - cut_before, n_sof_sent - sof_before, n_status - status_before);
      end
    end

    // Loss of lock in mid superframe: the entry to CMA ends the open
    // superframe with a closing beat at once, and sof beats still tagged
    // track and framed open nothing until the context is back in TRACK.
    // Variant 1 enters CMA one beat before the sof beat reaches stage 8.
    for (int variant = 0; variant < 2; variant++) begin
      int cuts;
      int cut_at;
      int sof_before;
      int open_in_cma;
      int records;
      while (!(llr_open && beat_idx == ((variant == 0) ? BEATS / 2 : 7))) begin
        @(negedge clk);
        track_beat();
      end
      cuts        = 0;
      cut_at      = -1;
      sof_before  = n_sof_sent;
      open_in_cma = 0;
      records     = 0;
      for (int t = 0; t < 2 * BEATS + 40; t++) begin
        @(negedge clk);
        ctl.state     = LOCK_CMA;
        ctl.cma_entry = (t == 0);
        sf_track      = 1'b1;
        sf_framed     = 1'b1;
        drive_beat(1'b1, 40);
        #1;
        cycle_end();
        if (llr_open && t >= 1) open_in_cma++;
        if (sts.tvalid) records++;
        if (llr.tvalid && llr.tuser.cut) begin
          cuts++;
          cut_at = t;
        end
      end
      // the closing beat of variant 0 is on the stream in the cycle after the entry
      // variant 0 ends its cut superframe once, then the whole unsent one
      if (cuts != ((variant == 0) ? 1 : 0) || (variant == 0 && cut_at != 1) ||
          n_sof_sent != sof_before || open_in_cma != 0 || (variant == 0 && records != 2)) begin
        errors++;
        $display(
            "tb_osd_demap p=%0d: CMA entry variant %0d cut %0d at %0d sof sent %0d open cycles %0d status %0d",
            P, variant, cuts, cut_at, n_sof_sent - sof_before, open_in_cma, records);
      end
    end

    // Loss of lock counted in the cycle a sof beat reaches the framing stage,
    // with the state still TRACK: the superframe is not opened, and the entry
    // to CMA in the next cycle has nothing to close
    begin
      int sof_before;
      int cuts;
      while (!(cyc >= 7 && arr[cyc-7].valid && arr[cyc-7].sof && !arr[cyc-7].dropped)) begin
        @(negedge clk);
        track_beat();
      end
      sof_before = n_sof_sent;
      cuts       = 0;
      for (int t = 0; t < 40; t++) begin
        @(negedge clk);
        ctl.lol       = (t == 0);
        ctl.cma_entry = (t == 1);
        ctl.state     = (t == 0) ? LOCK_TRACK : LOCK_CMA;
        drive_beat(1'b1, 40);
        #1;
        cycle_end();
        if (llr.tvalid && llr.tuser.cut) cuts++;
      end
      if (n_sof_sent != sof_before || cuts != 0) begin
        errors++;
        $display("tb_osd_demap p=%0d: loss of lock beside a sof beat, sof sent %0d cut %0d", P,
                 n_sof_sent - sof_before, cuts);
      end
      ctl.lol = 1'b0;
    end

    // A superframe is framed only when all of its beats were framed, and
    // only a framed superframe counts a header miss. The threshold of 200
    // makes every framed superframe a miss. Cases: sof beat unframed (frame
    // lock found within the superframe), one later beat unframed, all framed.
    for (int variant = 0; variant < 3; variant++) begin
      int got;
      bit got_framed;
      bit got_miss;
      bit got_low;
      while (beat_idx != BEATS - 12) begin
        @(negedge clk);
        ctx_cfg.hdr_thresh = 8'd200;
        ctx_cfg.snr_thresh = 16'h7F00;
        track_beat();
      end
      got = 0;
      unframed_at = (variant == 0) ? 0 : (variant == 1) ? BEATS / 3 : -1;
      // the status of the superframe before the case is skipped
      for (int t = 0; t < BEATS + 40; t++) begin
        @(negedge clk);
        sf_track  = 1'b1;
        sf_framed = 1'b1;
        drive_beat(1'b1, 40);
        #1;
        cycle_end();
        if (sf_closed) got_low = snr_low;
        if (sts.tvalid) begin
          got++;
          got_framed = sts.tdata.framed;
          got_miss   = sts.tdata.hdr_miss;
        end
      end
      unframed_at = -1;
      if (got != 2 || got_framed != (variant == 2) || got_miss != (variant == 2) ||
          got_low != (variant == 2)) begin
        errors++;
        $display("tb_osd_demap p=%0d: framed variant %0d status %0d framed %b miss %b snr_low %b", P,
                 variant, got, got_framed, got_miss, got_low);
      end
    end

    // Frame-lock preset with no sof beat after it. A loss of lock cuts a
    // sent superframe, the context reaches SYNC, the free-running LAST beat
    // ends a superframe, and the preset count's LAST beat ends the next one
    // in TRACK. Variant 1 leaves idle cycles before the preset and lands it
    // on LAST, so that one beat begins and ends a superframe.
    // Variant 2 presets inside the tail of the cut superframe, which then
    // ends nothing, while the preset count ends once.
    for (int variant = 0; variant < 3; variant++) begin
      int records;
      int records_track;
      int tail_last_before;
      int sof_before;
      int cuts;
      int lasts;
      bit preset_done;
      int idle;
      while (!(llr_open && beat_idx == ((variant == 2) ? BEATS / 4 : BEATS / 2))) begin
        @(negedge clk);
        track_beat();
      end
      records          = 0;
      records_track    = 0;
      cuts             = 0;
      lasts            = 0;
      idle             = 0;
      preset_done      = 1'b0;
      tail_last_before = n_tail_last;
      sof_before       = n_sof_sent;
      for (int t = 0; t < 3 * BEATS + 100; t++) begin
        bit preset_now;
        @(negedge clk);
        ctl.cma_entry = (t == 0);
        if (t == 0) ctl.state = LOCK_CMA;
        if (t == 40) ctl.state = LOCK_SYNC;
        preset_now = !preset_done && ((variant == 2) ? (t == 60) : (lasts == 2));
        if (preset_now && variant == 1 && idle < 12) begin
          // idle cycles before the preset beat
          idle++;
          drive_beat(1'b0, 0);
        end else begin
          if (preset_now) begin
            beat_idx    = (variant == 1) ? BEATS - 1 : BEATS / 2 + 3;
            preset_done = 1'b1;
          end
          sf_track  = ctl.state == LOCK_TRACK;
          sf_framed = preset_done;
          if (beat_idx == BEATS - 1) lasts++;
          drive_beat(1'b1, 40);
        end
        if (preset_done && (variant == 1 || beat_idx == BEATS - 20)) ctl.state = LOCK_TRACK;
        #1;
        cycle_end();
        if (sts.tvalid) begin
          records++;
          if (sts.tdata.state == LOCK_TRACK) records_track++;
        end
        if (llr.tvalid && llr.tuser.cut) cuts++;
        if (preset_done && llr_open) break;
      end
      if (records != ((variant == 2) ? 2 : 3) || records_track != 1 ||
          cuts != 1 || n_tail_last != tail_last_before + ((variant == 2) ? 0 : 1) ||
          n_sof_sent != sof_before + 1) begin
        errors++;
        $display(
            "tb_osd_demap p=%0d: preset variant %0d status %0d in TRACK %0d cut %0d tail last %0d sof sent %0d",
            P, variant, records, records_track, cuts, n_tail_last - tail_last_before,
            n_sof_sent - sof_before);
      end
    end

    // drain
    for (int t = 0; t < 3000; t++) begin
      @(negedge clk);
      ctx_cfg.hdr_thresh = 8'd100;
      ctx_cfg.snr_thresh = 16'(14 * 256);
      ctl.clear = 1'b0;
      drive_beat(1'b1, 40);
      #1;
      cycle_end();
    end

    $display(
        "tb_osd_demap p=%0d: sent superframes %0d beats %0d status %0d cut %0d windows %0d saturated LLRs %0d off ends %0d errors %0d",
        P, n_sent_sf, n_beats_sent, n_status, n_cut, n_win, n_sat, n_off, errors);
    $display("tb_osd_demap p=%0d: LLR beats sent QPSK %0d 16QAM %0d, sof beats held by a pending clear %0d",
             P, n_beats_qpsk, n_beats_16qam, n_race);
    $display("tb_osd_demap p=%0d: gain updates %0d, restarts %0d, lowest gain %0d", P, n_gain_upd,
             n_gain_hold, m_gain_min);
    $display("tb_osd_demap p=%0d: status records with repairs %0d, with the repair count saturated %0d",
             P, n_rep_some, n_rep_sat);
    $display("tb_osd_demap p=%0d: cut superframes %0d, last beats of a cut superframe %0d", P,
             n_tail, n_tail_last);
    if (n_sent_sf < 3 || n_status < 5 || n_cut < 2 || n_win < 3 || n_sat == 0 || n_off == 0 ||
        n_beats_qpsk == 0 || n_beats_16qam == 0 || n_race < 3 || n_gain_upd < 5 ||
        n_gain_hold < 2 || m_gain_min > 16000 || n_rep_some == 0 || n_rep_sat == 0 ||
        n_tail_last < 2) begin
      errors++;
      $display("tb_osd_demap p=%0d: a case was never exercised", P);
    end
    @(negedge clk);
    cpr_beat = '0;
    done     = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top, one bench per beat width
// -----------------------------------------------------------------------------
module tb_osd_demap;

  localparam osd_cfg_t CFG_2 = '{nsc: 1, p: 2, ntaps: 7, slot_cycles: 16, lead: 4};
  localparam osd_cfg_t CFG_4 = '{nsc: 1, p: 4, ntaps: 7, slot_cycles: 16, lead: 4};
  localparam osd_cfg_t CFG_8 = '{nsc: 1, p: 8, ntaps: 7, slot_cycles: 16, lead: 4};

  logic       clk;
  logic [2:0] done;
  int         errors[3];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_osd_demap_bench #(
      .CFG(CFG_2)
  ) u_p2 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_osd_demap_bench #(
      .CFG(CFG_4)
  ) u_p4 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_osd_demap_bench #(
      .CFG(CFG_8)
  ) u_p8 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    repeat (250000) @(posedge clk);
    $fatal(1, "tb_osd_demap: timeout");
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) $fatal(1, "tb_osd_demap: %0d errors", total);
    $display("TEST PASSED");
    $finish;
  end

endmodule

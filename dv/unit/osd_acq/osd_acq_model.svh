// =============================================================================
// osd_acq_model.svh : cycle model of the acquisition unit
// =============================================================================
// Included in the testbench module body, after osd_types.svh.

class acq_model;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  int                 nsc;
  int                 p;
  int                 points;
  int                 sf_beats;
  int                 miss_beats;
  int                 fill_beats;
  int                 foe_beats;
  int                 foe_tail;
  int                 errors;
  int                 checks;

  // ---------------------------------------------------------------------------
  // Expected outputs per cycle
  // ---------------------------------------------------------------------------
  osd_sync_t          exp_sync[int][longint];
  logic         [1:0] exp_shift[int][longint];
  bit                 exp_miss[int][longint];
  bit                 exp_sing[int][longint];
  bit                 exp_flag[int][longint];
  osd_foe_rsp_t       exp_rsp[longint];

  // ---------------------------------------------------------------------------
  // Header lane state
  // ---------------------------------------------------------------------------
  typedef struct {
    longint     due;
    bit         is_sync;
    osd_sync_t  sync;
    logic [1:0] shift;
  } hdr_item_t;

  int        win       []    [2] [$];
  bit        in_sync   [];
  bit        done      [];
  int        fill      [];
  int        miss      [];
  longint    marks     []    [$];  // due cycles of miss marks in flight
  int        epoch_last[];   // nco_epoch of the previous cycle
  int        sync_thresh[];  // header matches to pass, of 64, per context
  hdr_item_t hq        []    [$];

  // ---------------------------------------------------------------------------
  // Estimator state
  // ---------------------------------------------------------------------------
  bit        pend      [];
  bit        served    [];
  int        order     [$  ];
  int        rr;
  bit        svc_on;
  int        svc_ctx;
  int        age;
  int        beats;
  longint    last_beat;
  int        smp_re    [$  ];
  int        smp_im    [$  ];
  int        tw_re     [256];
  int        tw_im     [256];

  // ---------------------------------------------------------------------------
  // Singularity state
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    bit     flag;
  } sing_item_t;

  sing_item_t sq[][$];

  function new(osd_cfg_t cfg);
    nsc        = cfg.nsc;
    p          = cfg.p;
    points     = 256 / p;
    sf_beats   = 8192 / p;
    miss_beats = sf_beats + 64 / p + 1;
    fill_beats = 64 / p + 2;
    foe_beats  = 2048 / p;
    foe_tail   = 256 / p + 52;
    win        = new[nsc];
    in_sync    = new[nsc];
    done       = new[nsc];
    fill       = new[nsc];
    miss       = new[nsc];
    marks      = new[nsc];
    epoch_last = new[nsc];
    sync_thresh = new[nsc];
    foreach (sync_thresh[c]) sync_thresh[c] = 48;
    hq         = new[nsc];
    pend       = new[nsc];
    served     = new[nsc];
    sq         = new[nsc];
    rr         = 0;
    svc_on     = 0;
    for (int e = 0; e < 256; e++) begin
      tw_re[e] = $rtoi($floor(16384.0 * $cos(6.283185307179586 * e / 256.0) + 0.5));
      tw_im[e] = $rtoi($floor(-16384.0 * $sin(6.283185307179586 * e / 256.0) + 0.5));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Quadrant angle index
  // ---------------------------------------------------------------------------
  function int angle(logic [1:0] q);
    case (q)
      2'd0: return 0;
      2'd2: return 1;
      2'd3: return 2;
      default: return 3;
    endcase
  endfunction

  // Count, rotation and pass of one start
  function void start_count(int c, int out, int pol, int j, output bit pass, output int rot,
                            output int count);
    int n[4];
    n = '{0, 0, 0, 0};
    for (int m = 0; m < 64; m++) begin
      logic [1:0] h;
      h = (pol == 0) ? osd_frame_pkg::HDR_X[m] : osd_frame_pkg::HDR_Y[m];
      n[(win[c][out][j+m]-angle(h)+4)%4]++;
    end
    pass  = 0;
    rot   = 0;
    count = 0;
    for (int r = 0; r < 4; r++) begin
      if (n[r] >= sync_thresh[c]) begin
        pass  = 1;
        rot   = r;
        count = n[r];
      end
    end
  endfunction

  function void evaluate(int c, longint now, logic [BEAT_IDX_W-1:0] beat_idx);
    int best_score;
    int best_k;
    int best_s;
    int best_e;
    int best_rx;
    int best_ry;
    bit found;
    int delays[3];
    delays = '{0, -1, 1};
    found = 0;
    best_score = -1;
    foreach (delays[e]) begin
      for (int k = 0; k < p; k++) begin
        for (int s = 0; s < 2; s++) begin
          bit px;
          bit py;
          int rx;
          int ry;
          int cx;
          int cy;
          start_count(c, s, 0, 1 + k, px, rx, cx);
          start_count(c, 1 - s, 1, 1 + k + delays[e], py, ry, cy);
          if (px && py && cx + cy > best_score) begin
            found      = 1;
            best_score = cx + cy;
            best_k     = k;
            best_s     = s;
            best_e     = delays[e];
            best_rx    = rx;
            best_ry    = ry;
          end
        end
      end
    end
    if (found) begin
      hdr_item_t item;
      item.due   = now + 7;
      item.sync  = '0;
      item.shift = '0;
      if (best_e == 0) begin
        item.is_sync       = 1;
        item.sync.valid    = 1'b1;
        item.sync.beat_idx = (beat_idx - BEAT_IDX_W'(64 / p)) & BEAT_IDX_W'(sf_beats - 1);
        item.sync.offset   = 3'(best_k);
        item.sync.swap     = 1'(best_s);
        item.sync.quad_x   = 2'(best_rx);
        item.sync.quad_y   = 2'(best_ry);
      end else begin
        item.is_sync = 0;
        if (best_e == 1) item.shift = (best_s == 0) ? 2'b01 : 2'b10;
        else item.shift = (best_s == 0) ? 2'b10 : 2'b01;
      end
      hq[c].push_back(item);
    end
  endfunction

  function void hdr_step(int c, longint now, osd_ctx_ctl_t ctl, osd_cpr_beat_t beat, int epoch);
    bit sync_now;
    bit report;
    bit is_sync;
    bit restart;
    bit active;
    bit flush;
    bit accept;
    int miss_next;

    // Emission of this cycle
    report  = 0;
    is_sync = 0;
    if (hq[c].size() > 0 && hq[c][0].due == now) begin
      report  = 1;
      is_sync = hq[c][0].is_sync;
      void'(hq[c].pop_front());
    end
    if (is_sync) done[c] = 1;

    // Only beats of the current epoch, a new epoch restarts an open search,
    // and a search hold stops the search and restarts it when it falls
    restart = (ctl.state == LOCK_SYNC) && !ctl.search_hold &&
              (!in_sync[c] || (!done[c] && epoch != epoch_last[c]));
    active  = (ctl.state == LOCK_SYNC) && !ctl.clear && !ctl.cma_entry && !ctl.search_hold &&
              (restart || !done[c]);
    flush   = !active || restart;
    accept  = active && beat.valid && (int'(beat.tag.nco_epoch) == epoch);

    if (flush) begin
      hq[c].delete();
    end
    if (flush || report) begin
      marks[c].delete();
    end

    // Miss counter, the pulse comes with the last beat's own evaluation
    miss_next = (restart ? 0 : miss[c]) + int'(accept);
    if (report && !restart) begin
      miss[c] = 0;
    end else if (miss_next == miss_beats) begin
      miss[c] = 0;
      marks[c].push_back(now + 7);
    end else begin
      miss[c] = miss_next;
    end

    // Window and evaluation
    if (accept) begin
      bit eval;
      eval = ((restart ? 0 : fill[c]) + 1) >= fill_beats;
      for (int i = 0; i < p; i++) begin
        win[c][0].push_back(angle(beat.quad_x[i]));
        win[c][1].push_back(angle(beat.quad_y[i]));
      end
      while (win[c][0].size() > 65 + p) begin
        void'(win[c][0].pop_front());
        void'(win[c][1].pop_front());
      end
      if (eval) evaluate(c, now, beat.tag.beat_idx);
    end

    if (restart) begin
      fill[c] = int'(accept);
    end else if (accept && fill[c] != fill_beats) begin
      fill[c]++;
    end

    if (!active) begin
      done[c] = done[c] && (ctl.state == LOCK_SYNC) && !ctl.clear && !ctl.cma_entry;
    end else if (restart) begin
      done[c] = 0;
    end
    in_sync[c] = (ctl.state == LOCK_SYNC) && !ctl.clear && !ctl.cma_entry && !ctl.search_hold;
    epoch_last[c] = epoch;

    // An evaluation due next cycle can no longer be dropped
    if (hq[c].size() > 0 && hq[c][0].due == now + 1) begin
      if (hq[c][0].is_sync) exp_sync[c][now+1] = hq[c][0].sync;
      else exp_shift[c][now+1] = hq[c][0].shift;
    end else if (marks[c].size() > 0 && marks[c][0] == now + 1) begin
      exp_miss[c][now+1] = 1;
    end
    if (marks[c].size() > 0 && marks[c][0] == now + 1) begin
      void'(marks[c].pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Estimator arithmetic
  // ---------------------------------------------------------------------------
  function longint sat16(longint v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return v;
  endfunction

  function longint rnd(longint s);
    return (s + 1) >>> 1;
  endfunction

  function void cmul(inout longint re, inout longint im, input int e);
    longint r;
    longint i;
    r  = sat16((re * tw_re[e] - im * tw_im[e] + 8192) >>> 14);
    i  = sat16((re * tw_im[e] + im * tw_re[e] + 8192) >>> 14);
    re = r;
    im = i;
  endfunction

  function int bitrev(int v, int bits);
    int r;
    r = 0;
    for (int b = 0; b < bits; b++) if (v & (1 << b)) r |= 1 << (bits - 1 - b);
    return r;
  endfunction

  function int log2(int v);
    int r;
    r = 0;
    while ((1 << r) < v) r++;
    return r;
  endfunction

  // Radix-2 DIF in place, stride multiplies the twiddle exponent
  function void dif(ref longint re[], ref longint im[], input int n, input int stride);
    int stages;
    stages = log2(n);
    for (int s = 0; s < stages; s++) begin
      int span;
      span = n >> (s + 1);
      for (int b = 0; b < n; b += 2 * span) begin
        for (int m = 0; m < span; m++) begin
          longint ur;
          longint ui;
          longint wr;
          longint wi;
          ur = re[b+m];
          ui = im[b+m];
          wr = re[b+m+span];
          wi = im[b+m+span];
          re[b+m] = rnd(ur + wr);
          im[b+m] = rnd(ui + wi);
          re[b+m+span] = rnd(ur - wr);
          im[b+m+span] = rnd(ui - wi);
          cmul(re[b+m+span], im[b+m+span], ((m << s) * stride) % 256);
        end
      end
    end
  endfunction

  function void fft256(input longint xr[256], input longint xi[256], output longint yr[256],
                       output longint yi[256]);
    longint cr[][];
    longint ci[][];
    cr = new[p];
    ci = new[p];
    for (int i = 0; i < p; i++) begin
      longint vr[];
      longint vi[];
      vr = new[points];
      vi = new[points];
      for (int c = 0; c < points; c++) begin
        vr[c] = xr[c*p+i];
        vi[c] = xi[c*p+i];
      end
      dif(vr, vi, points, p);
      cr[i] = new[points];
      ci[i] = new[points];
      for (int k1 = 0; k1 < points; k1++) begin
        cr[i][k1] = vr[bitrev(k1, log2(points))];
        ci[i][k1] = vi[bitrev(k1, log2(points))];
        cmul(cr[i][k1], ci[i][k1], (i * k1) % 256);
      end
    end
    for (int k1 = 0; k1 < points; k1++) begin
      longint rr_[];
      longint ri_[];
      rr_ = new[p];
      ri_ = new[p];
      for (int i = 0; i < p; i++) begin
        rr_[i] = cr[i][k1];
        ri_[i] = ci[i][k1];
      end
      dif(rr_, ri_, p, points);
      for (int k2 = 0; k2 < p; k2++) begin
        yr[k1+points*k2] = rr_[bitrev(k2, log2(p))];
        yi[k1+points*k2] = ri_[bitrev(k2, log2(p))];
      end
    end
  endfunction

  function osd_foe_rsp_t foe_result(int ctx);
    osd_foe_rsp_t rsp;
    longint       acc   [256];
    longint       total;
    longint       peak;
    int           kp;
    longint       am;
    longint       ap;
    longint       num;
    longint       den;
    longint       q;
    longint       kk;
    longint       word;
    foreach (acc[k]) acc[k] = 0;
    for (int f = 0; f < 8; f++) begin
      longint xr[256];
      longint xi[256];
      longint yr[256];
      longint yi[256];
      for (int n = 0; n < 256; n++) begin
        longint a;
        longint b;
        longint sr;
        longint si;
        a = smp_re[256*f+n];
        b = smp_im[256*f+n];
        sr = sat16((a * a - b * b + 128) >>> 8);
        si = sat16((a * b + 64) >>> 7);
        xr[n] = sat16((sr * sr - si * si + 64) >>> 7);
        xi[n] = sat16((sr * si + 32) >>> 6);
      end
      fft256(xr, xi, yr, yi);
      for (int k = 0; k < 256; k++) acc[k] += (yr[k] * yr[k] + yi[k] * yi[k]) >> 4;
    end
    total = 0;
    peak  = -1;
    kp    = 0;
    for (int k = 0; k < 256; k++) begin
      total += acc[k];
      if (acc[k] > peak) begin
        peak = acc[k];
        kp   = k;
      end
    end
    am          = acc[(kp+255)%256];
    ap          = acc[(kp+1)%256];
    num         = ap - am;
    den         = 2 * peak - am - ap;
    q           = (den > 0) ? ((num < 0 ? -num : num) * 256) / den : 0;
    kk          = (kp < 128) ? kp : kp - 256;
    word        = kk * (1 << 21) + ((num < 0) ? -q : q) * (1 << 12);
    rsp.valid   = 1'b1;
    rsp.ctx     = CTX_W'(ctx);
    rsp.ok      = (peak * 256) >= longint'(glb_thresh) * (total >> 8);
    rsp.at_edge = (kp >= 127 && kp <= 129);
    rsp.freq    = 32'(word);
    return rsp;
  endfunction

  logic [15:0] glb_thresh;

  function void foe_cycle(longint now, osd_glb_cfg_t glb, bit kill[], osd_eq_beat_t beat[]);
    bit lost;
    bit ready;
    bit limit_hit;
    bit svc_end;
    bit free_;
    int grant;
    int limit;
    bit arrive[];
    int arrivals[$];

    glb_thresh = glb.foe_thresh;
    limit = (glb.foe_limit == 0) ? 1 : int'(glb.foe_limit);
    lost = svc_on && kill[svc_ctx];
    ready = svc_on && !lost && beats == foe_beats && now == last_beat + foe_tail - 1;
    limit_hit = svc_on && !lost && !ready && age >= limit;
    svc_end = svc_on && !lost && (ready || limit_hit);
    if (svc_end) begin
      osd_foe_rsp_t rsp;
      if (ready) begin
        rsp = foe_result(svc_ctx);
      end else begin
        rsp = '0;
        rsp.valid = 1'b1;
        rsp.ctx = CTX_W'(svc_ctx);
      end
      exp_rsp[now+1] = rsp;
    end
    free_ = !svc_on || lost || svc_end;

    // Grant the oldest surviving pending context
    grant = -1;
    if (free_) begin
      foreach (order[n]) begin
        if (grant < 0 && pend[order[n]] && !kill[order[n]]) grant = order[n];
      end
    end

    arrive = new[nsc];
    for (int c = 0; c < nsc; c++) begin
      arrive[c] = !kill[c] && !pend[c] && !served[c] && !(svc_on && svc_ctx == c);
    end
    for (int c = 0; c < nsc; c++) begin
      if (kill[c]) served[c] = 0;
      else if (svc_end && svc_ctx == c) served[c] = 1;
      pend[c] = (pend[c] && !kill[c] && grant != c) || arrive[c];
    end

    // Arrival order, same-cycle arrivals from the pointer
    for (int n = order.size() - 1; n >= 0; n--) begin
      if (!pend[order[n]] || arrive[order[n]]) order.delete(n);
    end
    for (int d = 0; d < nsc; d++) begin
      int c;
      c = (rr + d) % nsc;
      if (arrive[c]) order.push_back(c);
    end
    if (grant >= 0) rr = (grant + 1) % nsc;

    // Service
    if (grant >= 0) begin
      svc_on  = 1;
      svc_ctx = grant;
      age     = 1;
      beats   = 0;
      smp_re.delete();
      smp_im.delete();
    end else if (lost || svc_end) begin
      svc_on = 0;
    end else if (svc_on) begin
      if (beats < foe_beats && beat[svc_ctx].valid) begin
        for (int i = 0; i < p; i++) begin
          smp_re.push_back(int'(beat[svc_ctx].x[i].re));
          smp_im.push_back(int'(beat[svc_ctx].x[i].im));
        end
        beats++;
        if (beats == foe_beats) last_beat = now;
      end
      age++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Singularity arithmetic
  // ---------------------------------------------------------------------------
  function bit sing_result(osd_dc_t dc[4], logic [15:0] thresh);
    longint v  [8];
    longint w  [8];
    int     sh;
    longint dr;
    longint di;
    longint nx;
    longint ny;
    for (int f = 0; f < 4; f++) begin
      v[2*f]   = longint'(dc[f].re);
      v[2*f+1] = longint'(dc[f].im);
    end
    sh = 0;
    for (int s = 11; s >= 0; s--) begin
      bit fits;
      fits = 1;
      for (int n = 0; n < 8; n++) if ((v[n] >>> s) < -64 || (v[n] >>> s) > 63) fits = 0;
      if (fits) sh = s;
    end
    for (int n = 0; n < 8; n++) w[n] = v[n] >>> sh;
    dr = w[0] * w[6] - w[1] * w[7] - (w[2] * w[4] - w[3] * w[5]);
    di = w[0] * w[7] + w[1] * w[6] - (w[2] * w[5] + w[3] * w[4]);
    nx = w[0] * w[0] + w[1] * w[1] + w[2] * w[2] + w[3] * w[3];
    ny = w[4] * w[4] + w[5] * w[5] + w[6] * w[6] + w[7] * w[7];
    return ((dr * dr + di * di) << 16) < longint'(thresh) * nx * ny;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of inputs
  // ---------------------------------------------------------------------------
  function void step(longint now, osd_glb_cfg_t glb, osd_ctx_ctl_t [NSC-1:0] ctl_in,
                     logic [NSC-1:0] req_in, osd_eq_beat_t [NSC-1:0] eq_in,
                     osd_cpr_beat_t [NSC-1:0] cpr_in,
                     logic [NSC-1:0][NCO_EPOCH_W-1:0] epoch_in, osd_upd_rpt_t [NSC-1:0] rpt_in,
                     logic [NSC-1:0] check_in);
    bit kill[];
    osd_eq_beat_t beats_in[];
    kill = new[nsc];
    beats_in = new[nsc];
    for (int c = 0; c < nsc; c++) begin
      hdr_step(c, now, ctl_in[c], cpr_in[c], int'(epoch_in[c]));
      kill[c] = ctl_in[c].clear || ctl_in[c].cma_entry || !req_in[c]
                || !(ctl_in[c].state == LOCK_CMA || ctl_in[c].state == LOCK_FOE);
      beats_in[c] = eq_in[c];

      // Singularity checks in flight
      if (ctl_in[c].clear) begin
        for (int n = sq[c].size() - 1; n >= 0; n--) begin
          if (sq[c][n].due <= now + 9) sq[c].delete(n);
        end
      end else if (check_in[c]) begin
        sing_item_t item;
        osd_dc_t dc[4];
        for (int f = 0; f < 4; f++) dc[f] = rpt_in[c].dc[f];
        item.due  = now + 9;
        item.flag = sing_result(dc, glb.sing_thresh);
        sq[c].push_back(item);
      end
      while (sq[c].size() > 0 && sq[c][0].due <= now + 1) begin
        exp_sing[c][sq[c][0].due] = 1;
        exp_flag[c][sq[c][0].due] = sq[c][0].flag;
        void'(sq[c].pop_front());
      end
    end
    foe_cycle(now, glb, kill, beats_in);
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison of the outputs of one cycle
  // ---------------------------------------------------------------------------
  function void check_outputs(longint now, osd_foe_rsp_t rsp, osd_sync_t [NSC-1:0] sync,
                              logic [NSC-1:0][1:0] shift, logic [NSC-1:0] miss_in,
                              logic [NSC-1:0] done_in, logic [NSC-1:0] flag_in);
    osd_foe_rsp_t e_rsp;
    e_rsp = exp_rsp.exists(now) ? exp_rsp[now] : '0;
    if (rsp.valid != e_rsp.valid || (rsp.valid && rsp != e_rsp)) begin
      $display("ERROR: cycle %0d: estimator response %p, expected %p", now, rsp, e_rsp);
      errors++;
    end
    if (e_rsp.valid) checks++;
    for (int c = 0; c < nsc; c++) begin
      osd_sync_t       e_sync;
      logic      [1:0] e_shift;
      bit              e_miss;
      bit              e_done;
      bit              e_flag;
      e_sync  = exp_sync[c].exists(now) ? exp_sync[c][now] : '0;
      e_shift = exp_shift[c].exists(now) ? exp_shift[c][now] : '0;
      e_miss  = exp_miss[c].exists(now);
      e_done  = exp_sing[c].exists(now);
      e_flag  = e_done && exp_flag[c][now];
      if (sync[c].valid != e_sync.valid || (sync[c].valid && sync[c] != e_sync)) begin
        $display("ERROR: cycle %0d ctx %0d: sync %p, expected %p", now, c, sync[c], e_sync);
        errors++;
      end
      if (shift[c] != e_shift) begin
        $display("ERROR: cycle %0d ctx %0d: shift %b, expected %b", now, c, shift[c], e_shift);
        errors++;
      end
      if (miss_in[c] != e_miss) begin
        $display("ERROR: cycle %0d ctx %0d: miss %b, expected %b", now, c, miss_in[c], e_miss);
        errors++;
      end
      if (done_in[c] != e_done || flag_in[c] != e_flag) begin
        $display("ERROR: cycle %0d ctx %0d: sing %b/%b, expected %b/%b", now, c, done_in[c],
                 flag_in[c], e_done, e_flag);
        errors++;
      end
      if (e_sync.valid || e_shift != 0 || e_miss || e_done) checks++;
    end
  endfunction

endclass

// =============================================================================
// tb_osd_tr.sv : osd_tr unit testbench
// =============================================================================

`ifndef TB_P
`define TB_P 4
`endif

// -----------------------------------------------------------------------------
// Stimulus of one cycle
// -----------------------------------------------------------------------------
class tr_stim #(
    int P = 4
);
  bit                        rst;
  bit                        valid;
  int                        smp_re      [2][2*P];
  int                        smp_im      [2][2*P];
  osd_pkg::osd_lock_e        state;
  bit                        clear;
  bit                        cma_entry;
  bit                        parity_flip;
  bit                        nco_wr;
  bit                 [31:0] nco_word;
  bit                 [31:0] ft_word;
  bit                        cent_valid;
  int                        centroid;
  bit                        sync_valid;
  int                        sync_beat;
  int                        sync_offset;
  bit                        cfg_epoch;
  int                        kp;
  int                        ki;
  int                        kp_acq;
  int                        ki_acq;
  int                        cent_kp;
  int                        cent_ki;
  int                        ted_window;
  int                        ted_det_shift;
  int                        wd_limit;
endclass

// -----------------------------------------------------------------------------
// Output beat
// -----------------------------------------------------------------------------
class tr_item #(
    int P = 4
);
  longint due;
  bit     restart;
  int     beat_idx;
  bit     framed;
  int     epoch;
  bit     cfg_epoch;
  bit     track;
  int     smp_re    [  2] [2*P];
  int     smp_im    [  2] [2*P];
  real    pos       [2*P];
endclass

// -----------------------------------------------------------------------------
// Reference model, written from the unit specification
// -----------------------------------------------------------------------------
class tr_model #(
    int P = 4
);
  typedef tr_stim#(P) stim_t;
  typedef tr_item#(P) item_t;

  localparam int NS = 2 * P;
  localparam int NW = NS + 4;
  localparam int N = 8192 / P;
  localparam int DEPTH = 8 * P;
  localparam int LOG_P = $clog2(P);
  localparam int DELTA_MAX = 1 << 15;
  localparam int INT_MAX = 1310720;
  localparam int SEQ_START = 18;
  localparam int KICK_MAX = 1 << 19;

  int            sintab              [256];

  // NCO
  bit     [31:0] acq;
  bit     [ 2:0] epoch;
  bit     [31:0] word;
  bit     [31:0] word_d1;
  bit     [31:0] word_d2;
  bit     [ 2:0] epoch_d1;
  bit     [ 2:0] epoch_d2;
  bit     [ 2:0] epoch_d3;
  bit     [31:0] phase;

  // Derotated beats in flight: due cycle, epoch and samples
  longint        rot_due             [  $];
  int            rot_epoch           [  $];
  int            rot_re              [  $] [2] [2*P];
  int            rot_im              [  $] [2] [2*P];

  // Buffer by absolute position
  int            mem_re[longint]           [2];
  int            mem_im[longint]           [2];
  int            slot_epoch[longint];
  longint        wr;
  longint        fill;

  // Timing and counters
  int            mu;
  int            delta;
  longint        integ;
  int            kick;
  longint        cinc;
  bit            cent_pend;
  int            count;
  bit            framed;
  bit            restart;
  bit            error;

  // Interpolator and output
  item_t         flight              [  $];
  bit            out_valid;
  item_t         out;

  // Loop
  int            prev_re             [  2] [2];
  int            prev_im             [  2] [2];
  longint        sum_due             [  $];
  longint        sum_val             [  $] [9];
  longint        acc                 [  9];
  int            wc;
  int            seq;
  bit            par_last;
  bit            parity;
  bit            turned;
  int            turns;
  int            turns_at_entry;
  int            windows_trace_turned;
  longint        win_take            [  $];
  longint        win_val             [  $] [9];
  int            win_err             [  $];
  bit            win_used            [  $];
  longint        win_prop            [  $];
  longint        win_inc             [  $];
  int            windows;
  int            windows_used;
  int            windows_trace;
  bit            last_trace;

  // Watchdog
  int            wd_count;
  bit            wd_expired;

  longint        cycle;
  int            emits;
  int            overflows;
  int            wd_rises;

  function new();
    for (int a = 0; a < 256; a++) begin
      real v;
      v = 2047.0 * $sin(2.0 * 3.14159265358979323846 * (a + 0.5) / 1024.0);
      sintab[a] = int'($floor(v + 0.5));
    end
    reset();
    cycle     = 0;
    emits     = 0;
    overflows = 0;
    wd_rises  = 0;
  endfunction

  function void reset();
    acq      = 0;
    epoch    = 0;
    word     = 0;
    word_d1  = 0;
    word_d2  = 0;
    epoch_d1 = 0;
    epoch_d2 = 0;
    epoch_d3 = 0;
    phase    = 0;
    rot_due.delete();
    rot_epoch.delete();
    rot_re.delete();
    rot_im.delete();
    mem_re.delete();
    mem_im.delete();
    slot_epoch.delete();
    wr        = 0;
    fill      = 0;
    mu        = 0;
    delta     = 0;
    integ     = 0;
    kick      = 0;
    cinc      = 0;
    cent_pend = 0;
    count     = 0;
    framed    = 0;
    restart   = 1;
    error     = 0;
    flight.delete();
    out_valid = 0;
    for (int pol = 0; pol < 2; pol++) begin
      for (int k = 0; k < 2; k++) begin
        prev_re[pol][k] = 0;
        prev_im[pol][k] = 0;
      end
    end
    drop_loop();
    for (int k = 0; k < 9; k++) acc[k] = 0;
    wc         = 0;
    seq        = 0;
    par_last   = 0;
    parity     = 0;
    turned     = 0;
    wd_count   = 0;
    wd_expired = 0;
  endfunction

  // Centroid less the nearest whole tap, Q5.6
  static function int wrap_centroid(int centroid);
    return ((centroid + 32) & 63) - 32;
  endfunction

  static function int sat(longint value, int bits);
    longint hi;
    hi = (longint'(1) << (bits - 1)) - 1;
    if (value > hi) return int'(hi);
    if (value < -hi - 1) return int'(-hi - 1);
    return int'(value);
  endfunction

  static function longint clamp(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // floor(value / 2^shift)
  static function longint fshift(longint value, int shift);
    return value >>> shift;
  endfunction

  function void trig(bit [31:0] theta, output int s, output int c);
    int q;
    int a;
    q = int'(theta[31:30]);
    a = int'(theta[29:22]);
    case (q)
      0: begin
        s = sintab[a];
        c = sintab[255-a];
      end
      1: begin
        s = sintab[255-a];
        c = -sintab[a];
      end
      2: begin
        s = -sintab[a];
        c = -sintab[255-a];
      end
      default: begin
        s = -sintab[255-a];
        c = sintab[a];
      end
    endcase
  endfunction

  // Horner step: (base + m * h + half) >>> shift
  static function longint horner(longint base, longint h, int m, int shift);
    return (base + longint'(m) * h + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  static function int farrow(int xm1, int x0, int x1, int x2, int m);
    longint c1;
    longint c2;
    longint c3;
    longint h2;
    longint h1;
    c1 = x1 - xm1;
    c2 = 2 * xm1 - 5 * x0 + 4 * x1 - x2;
    c3 = -xm1 + 3 * x0 - 3 * x1 + x2;
    h2 = horner(256 * c2, c3, m, 8);
    h1 = horner(256 * c1, h2, m, 8);
    return sat(horner(512 * longint'(x0), h1, m, 9), 10);
  endfunction

  // Outputs of the current cycle
  function bit [31:0] nco_word_out();
    return word;
  endfunction

  function void drop_loop();
    sum_due.delete();
    sum_val.delete();
    win_take.delete();
    win_val.delete();
    win_err.delete();
    win_used.delete();
    win_prop.delete();
    win_inc.delete();
  endfunction

  // Highest one of a magnitude pattern, plus one
  static function int bit_length(longint value);
    int length;
    length = 0;
    for (int k = 0; k < 63; k++) if (value[k]) length = k + 1;
    return length;
  endfunction

  static function longint ones(longint value);
    return (value < 0) ? ~value : value;
  endfunction

  // Beat sums QX QY GX GY R I TR TI E of section 7.1
  function void beat_sums(item_t it, output longint v[9]);
    for (int k = 0; k < 9; k++) v[k] = 0;
    for (int i = 0; i < NS; i++) begin
      longint xr, xi, yr, yi;
      int sg;
      xr = it.smp_re[0][i];
      xi = it.smp_im[0][i];
      yr = it.smp_re[1][i];
      yi = it.smp_im[1][i];
      sg = (i % 2) ? -1 : 1;
      v[0] += sg * (xr * xr + xi * xi);
      v[1] += sg * (yr * yr + yi * yi);
      v[4] += sg * (xr * yr + xi * yi);
      v[5] += sg * (xi * yr - xr * yi);
      v[8] += xr * xr + xi * xi + yr * yr + yi * yi;
    end
    for (int n = 0; n < P; n++) begin
      longint mr[2], mi[2], dr[2], di[2];
      for (int pol = 0; pol < 2; pol++) begin
        int er, ei;
        if (n == 0) begin
          er      = prev_re[pol][0];
          ei      = prev_im[pol][0];
          mr[pol] = prev_re[pol][1];
          mi[pol] = prev_im[pol][1];
        end else begin
          er      = it.smp_re[pol][2*n-2];
          ei      = it.smp_im[pol][2*n-2];
          mr[pol] = it.smp_re[pol][2*n-1];
          mi[pol] = it.smp_im[pol][2*n-1];
        end
        dr[pol] = er - it.smp_re[pol][2*n];
        di[pol] = ei - it.smp_im[pol][2*n];
      end
      v[2] += mr[0] * dr[0] + mi[0] * di[0];
      v[3] += mr[1] * dr[1] + mi[1] * di[1];
      v[6] += mr[0] * dr[1] + mi[0] * di[1] + dr[0] * mr[1] + di[0] * mi[1];
      v[7] += mi[0] * dr[1] - mr[0] * di[1] + di[0] * mr[1] - dr[0] * mi[1];
    end
  endfunction

  static function longint neg16(longint value);
    return (value == -32768) ? 32767 : -value;
  endfunction

  // Sections 7.3 and 7.4: determinant or trace, threshold and CORDIC
  static function void window_error(longint w[9], int det_shift, bit acquire, bit par,
                                    output bit used, output bit tm, output int err);
    longint vv[9];
    longint a[9];
    longint orv;
    int     sh;
    longint re, im, ee, tt, u, v, m, x0, y0, or2;
    int     sh2;
    longint x, y, z;
    int     atan_tab[12] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};
    orv = 0;
    for (int k = 0; k < 9; k++) begin
      vv[k] = (k == 6 || k == 7) ? w[k] : 2 * w[k];
      orv |= ones(vv[k]);
    end
    sh = bit_length(orv) - 15;
    if (sh < 0) sh = 0;
    for (int k = 0; k < 9; k++) a[k] = vv[k] >>> sh;
    re = a[0] * a[1] - a[2] * a[3] - a[4] * a[4] - a[5] * a[5] + a[6] * a[6] + a[7] * a[7];
    im = 2 * a[4] * a[6] + 2 * a[5] * a[7] - a[0] * a[3] - a[2] * a[1];
    ee = a[8] * a[8];
    u  = (a[0] + a[1]) >>> 1;
    v  = (a[2] + a[3]) >>> 1;
    tt = u * u + v * v;
    m  = (re < 0 ? -re : re) > (im < 0 ? -im : im) ? (re < 0 ? -re : re) : (im < 0 ? -im : im);
    or2 = ones(re) | ones(im);
    sh2 = bit_length(or2) - 15;
    if (sh2 < 0) sh2 = 0;
    used = m > (ee >> det_shift);
    tm   = acquire && (2 * tt >= m);
    if (tm) begin
      x0 = par ? neg16(u) : u;
      y0 = par ? v : neg16(v);
    end else begin
      x0 = re >>> sh2;
      y0 = im >>> sh2;
    end
    if (x0 >= 0) begin
      x = 4 * x0;
      y = 4 * y0;
      z = 0;
    end else begin
      x = -4 * x0;
      y = -4 * y0;
      z = (y0 >= 0) ? 32768 : -32768;
    end
    for (int i = 0; i < 12; i++) begin
      longint xn;
      if (y >= 0) begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + atan_tab[i];
      end else begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - atan_tab[i];
      end
      x = xn;
    end
    err = sat(tm ? -((z + 4) >>> 3) : -((z + 8) >>> 4), 13);
  endfunction

  // One clock cycle: inputs of this cycle, state moves to the next cycle
  function void step(stim_t s);
    bit     active;
    bit     accept;
    bit     write;
    bit     emit;
    bit     slip;
    longint adv;
    int     carry;
    int     consume;
    longint drop;
    longint fill_raw;
    bit     overflow;
    int     kick_next;
    int     delta_next;
    longint integ_next;
    bit     out_valid_next;
    item_t  out_next;
    bit     wd_prev;

    cycle++;
    if (s.rst || s.clear) begin
      reset();
      return;
    end
    active = (s.state != osd_pkg::LOCK_OFF);

    // NCO
    begin
      bit [31:0] freq;
      bit [ 2:0] ep;
      freq   = word_d2;
      ep     = epoch_d3;
      accept = s.valid && active;
      if (accept) begin
        int re[2][2*P];
        int im[2][2*P];
        for (int k = 0; k < NS; k++) begin
          bit [31:0] theta;
          int sn;
          int cs;
          theta = phase + freq * k;
          trig(theta, sn, cs);
          for (int pol = 0; pol < 2; pol++) begin
            longint xr;
            longint xi;
            xr = s.smp_re[pol][k];
            xi = s.smp_im[pol][k];
            re[pol][k] = sat((xr * cs + xi * sn + 1024) >>> 11, 10);
            im[pol][k] = sat((xi * cs - xr * sn + 1024) >>> 11, 10);
          end
        end
        rot_due.push_back(cycle + 4);
        rot_epoch.push_back(ep);
        rot_re.push_back(re);
        rot_im.push_back(im);
        phase = phase + freq * NS;
      end
      word_d2  = word_d1;
      word_d1  = word;
      word     = acq + s.ft_word;
      epoch_d3 = epoch_d2;
      epoch_d2 = epoch_d1;
      epoch_d1 = epoch;
      if (s.nco_wr) begin
        acq   = s.nco_word;
        epoch = epoch + 1;
      end else if (s.cma_entry) begin
        acq = 0;
      end
    end

    // Buffer write
    write = 0;
    if (active && rot_due.size() > 0 && rot_due[0] == cycle) begin
      for (int k = 0; k < NS; k++) begin
        for (int pol = 0; pol < 2; pol++) begin
          mem_re[wr+k][pol] = rot_re[0][pol][k];
          mem_im[wr+k][pol] = rot_im[0][pol][k];
        end
      end
      slot_epoch[wr/NS] = rot_epoch[0];
      write = 1;
    end
    if (rot_due.size() > 0 && rot_due[0] == cycle) begin
      void'(rot_due.pop_front());
      void'(rot_epoch.pop_front());
      void'(rot_re.pop_front());
      void'(rot_im.pop_front());
    end

    // Emission
    emit    = active && (fill >= NW);
    adv     = longint'(mu) + longint'(delta) * NS + kick;
    carry   = int'(adv >>> 21);
    consume = NS + carry;
    if (emit) begin
      item_t  it;
      longint rd;
      it          = new();
      rd          = wr - fill;
      it.due      = cycle + 7;
      it.restart  = restart;
      it.beat_idx = count;
      it.framed   = framed;
      it.epoch    = slot_epoch[rd/NS];
      for (int i = 0; i < NS; i++) begin
        longint pos;
        int     e;
        int     m;
        int     b;
        pos = longint'(mu) + longint'(i) * delta;
        e   = int'(pos >>> 21);
        m   = int'((pos - longint'(e) * (1 << 21)) >>> 13);
        b   = i + e;
        if (e < 0 && i == 0) $fatal(1, "model: negative first step");
        it.pos[i] = real'(rd + b + 1) + real'(m) / 256.0;
        for (int pol = 0; pol < 2; pol++) begin
          it.smp_re[pol][i] = farrow(mem_re[rd+b][pol], mem_re[rd+b+1][pol], mem_re[rd+b+2][pol],
                                     mem_re[rd+b+3][pol], m);
          it.smp_im[pol][i] = farrow(mem_im[rd+b][pol], mem_im[rd+b+1][pol], mem_im[rd+b+2][pol],
                                     mem_im[rd+b+3][pol], m);
        end
      end
      flight.push_back(it);
      emits++;
    end

    // Pointers, frame lock and centroid
    slip     = active && s.sync_valid;
    drop     = 2 * s.sync_offset;
    fill_raw = fill + (write ? NS : 0) - (emit ? consume : 0) - (slip ? drop : 0);
    overflow = active && (fill_raw > DEPTH);
    if (write) wr = wr + NS;
    if (overflow) begin
      fill = 0;
      overflows++;
    end else if (active) begin
      fill = fill_raw;
    end
    error = overflow;
    if (emit) mu = int'(adv - longint'(carry) * (1 << 21));
    kick_next = kick;
    if (active) begin
      if (s.cent_valid) begin
        longint scaled;
        scaled    = (longint'(wrap_centroid(s.centroid)) * (1 << 15)) >>> s.cent_kp;
        kick_next = int'(clamp((emit ? 0 : kick) - scaled, KICK_MAX));
      end else if (emit) begin
        kick_next = 0;
      end
      count = (count + (emit ? 1 : 0) - (slip ? s.sync_beat : 0)) & (N - 1);
      if (emit) restart = 0;
      if (slip) restart = 1;
    end else begin
      restart = 1;
    end
    kick = kick_next;

    // Output register, with the late tag fields of this cycle
    out_valid_next = 0;
    if (flight.size() > 0 && flight[0].due == cycle + 1) begin
      out_next = flight.pop_front();
      if (active) begin
        out_valid_next     = 1;
        out_next.cfg_epoch = s.cfg_epoch;
        out_next.track     = s.state == osd_pkg::LOCK_TRACK;
        out_next.framed    = out_next.framed && framed;
      end
    end

    if (s.cma_entry) framed = 0;
    else if (slip) framed = 1;

    // Loop: window errors, gain shifts and loop registers
    delta_next = delta;
    integ_next = integ;
    if (active) begin
      bit     update;
      longint l_inc;
      int     nb;
      bit     parity_old;
      parity_old = parity;
      update     = 0;
      l_inc      = 0;
      for (int e = 0; e < win_take.size(); e++) begin
        if (win_take[e] + 20 == cycle) begin
          bit used;
          bit tm;
          int err;
          window_error(win_val[e], s.ted_det_shift,
                       s.state == osd_pkg::LOCK_CMA || s.state == osd_pkg::LOCK_FOE, parity,
                       used, tm, err);
          win_err[e]  = err;
          win_used[e] = used;
          last_trace  = tm;
          if (used) windows_used++;
          if (used && tm) windows_trace++;
          if (used && tm && turned) windows_trace_turned++;
        end
        if (win_take[e] + 35 == cycle) begin
          int  gp;
          int  gi;
          bit  narrow;
          narrow      = s.state == osd_pkg::LOCK_SYNC || s.state == osd_pkg::LOCK_TRACK;
          gp          = narrow ? s.kp : s.kp_acq;
          gi          = narrow ? s.ki : s.ki_acq;
          win_prop[e] = win_used[e] ? (longint'(win_err[e]) * 512) >>> gp : 0;
          win_inc[e]  = win_used[e] ? (longint'(win_err[e]) * (longint'(1) << 21)) >>> gi : 0;
        end
        if (win_take[e] + 36 == cycle) begin
          delta_next = int'(clamp(win_prop[e] + (integ >>> 12), DELTA_MAX));
          update     = 1;
          l_inc      = win_inc[e];
        end
      end
      if (update || cent_pend) begin
        integ_next = clamp(integ + l_inc + (cent_pend ? cinc : 0), INT_MAX);
      end
      if (s.cma_entry) begin
        integ_next = 0;
        delta_next = 0;
        parity     = par_last;
        turned     = 0;
        if (s.parity_flip) turns_at_entry++;
      end else if (s.parity_flip) begin
        parity = !parity;
        turned = 1;
        turns++;
      end

      // Window of the beat sums visible in this cycle
      nb = ((s.ted_window == 0) ? 1 : s.ted_window) * 8 / P;
      if (sum_due.size() > 0 && sum_due[0] == cycle) begin
        longint total[9];
        for (int k = 0; k < 9; k++) total[k] = acc[k] + sum_val[0][k];
        if (wc >= nb - 1) begin
          windows++;
          if (seq == 0) begin
            win_take.push_back(cycle);
            win_val.push_back(total);
            win_err.push_back(0);
            win_used.push_back(0);
            win_prop.push_back(0);
            win_inc.push_back(0);
            seq = SEQ_START + 1;
          end
          par_last = (total[0] + total[1]) < 0;
          wc       = 0;
          for (int k = 0; k < 9; k++) acc[k] = 0;
        end else begin
          wc++;
          acc = total;
        end
      end
      if (seq != 0) seq--;
    end else begin
      wc  = 0;
      seq = 0;
      for (int k = 0; k < 9; k++) acc[k] = 0;
    end
    while (sum_due.size() > 0 && sum_due[0] <= cycle) begin
      void'(sum_due.pop_front());
      void'(sum_val.pop_front());
    end
    while (win_take.size() > 0 && win_take[0] + 36 <= cycle) begin
      void'(win_take.pop_front());
      void'(win_val.pop_front());
      void'(win_err.pop_front());
      void'(win_used.pop_front());
      void'(win_prop.pop_front());
      void'(win_inc.pop_front());
    end
    delta = delta_next;
    integ = integ_next;

    // Centroid increment, into the integrator one cycle on, off the nearest tap
    cent_pend = active && s.cent_valid;
    if (cent_pend) cinc = -((longint'(wrap_centroid(s.centroid)) * (1 << 15)) >>> s.cent_ki);

    // Detector sums of the beat visible in this cycle, four cycles on
    if (out_valid) begin
      if (active) begin
        longint v[9];
        beat_sums(out, v);
        sum_due.push_back(cycle + 4);
        sum_val.push_back(v);
      end
      for (int pol = 0; pol < 2; pol++) begin
        prev_re[pol][0] = out.smp_re[pol][NS-2];
        prev_re[pol][1] = out.smp_re[pol][NS-1];
        prev_im[pol][0] = out.smp_im[pol][NS-2];
        prev_im[pol][1] = out.smp_im[pol][NS-1];
      end
    end
    out_valid = out_valid_next;
    if (out_valid_next) out = out_next;

    // Idle cycles lose every beat in flight
    if (!active) begin
      rot_due.delete();
      rot_epoch.delete();
      rot_re.delete();
      rot_im.delete();
      flight.delete();
      drop_loop();
    end

    // Watchdog
    wd_prev = wd_expired;
    if (s.valid || s.state == osd_pkg::LOCK_OFF) begin
      wd_count   = 0;
      wd_expired = 0;
    end else begin
      wd_count   = (wd_count + 1 < s.wd_limit) ? wd_count + 1 : s.wd_limit;
      wd_expired = (wd_count == s.wd_limit);
    end
    if (wd_expired && !wd_prev) wd_rises++;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Raised-cosine QPSK source at two samples per symbol
// -----------------------------------------------------------------------------
class rc_source #(
    int P = 4
);
  localparam int SPAN = 12;
  real    amp;
  real    offset;
  real    ppm;
  real    rate;
  int     sym_re      [2][$];
  int     sym_im      [2][$];
  longint next_sample;

  function new(real offset_samples, real ppm_value);
    offset      = offset_samples;
    ppm         = ppm_value;
    rate        = 1.0 + ppm_value * 1e-6;
    amp         = 64.0;
    next_sample = 0;
  endfunction

  static function real rc(real t);
    real beta;
    real pi;
    real den;
    beta = 0.2;
    pi   = 3.14159265358979323846;
    if (t == 0.0) return 1.0;
    den = 1.0 - (2.0 * beta * t) ** 2;
    if (den < 1e-9 && den > -1e-9) return pi / 4.0 * $sin(pi * t) / (pi * t);
    return $sin(pi * t) / (pi * t) * $cos(pi * beta * t) / den;
  endfunction

  function int symbol_at(int pol, int n, bit im_part);
    while (sym_re[pol].size() <= n) begin
      sym_re[pol].push_back($urandom_range(1) ? 1 : -1);
      sym_im[pol].push_back($urandom_range(1) ? 1 : -1);
    end
    return im_part ? sym_im[pol][n] : sym_re[pol][n];
  endfunction

  // Sample n at time (n * rate + offset) samples, symbols every two samples
  function void sample (int pol, output int re, output int im);
    real t;
    real acc_re;
    real acc_im;
    int  centre;
    t      = (real'(next_sample) * rate + offset) / 2.0 + SPAN;
    centre = int'($floor(t));
    acc_re = 0.0;
    acc_im = 0.0;
    for (int n = centre - SPAN; n <= centre + SPAN; n++) begin
      real w;
      if (n < 0) continue;
      w = rc(t - real'(n));
      acc_re += w * symbol_at(pol, n, 0);
      acc_im += w * symbol_at(pol, n, 1);
    end
    re = int'($floor(amp * acc_re + 0.5));
    im = int'($floor(amp * acc_im + 0.5));
  endfunction

  function void next_beat(ref int smp_re[2][2*P], ref int smp_im[2][2*P]);
    for (int k = 0; k < 2 * P; k++) begin
      for (int pol = 0; pol < 2; pol++) begin
        sample (pol, smp_re[pol][k], smp_im[pol][k]);
      end
      next_sample++;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------
module tb_osd_tr;
  import osd_pkg::*;

  localparam int P = `TB_P;
  localparam osd_cfg_t CFG = '{nsc: 1, p: P, ntaps: 7, slot_cycles: 16, lead: 4};
  localparam int NS = 2 * P;
  localparam longint MAX_CYCLES = 800000;

  `include "osd_types.svh"

  typedef tr_stim#(P) stim_t;
  typedef tr_item#(P) item_t;
  typedef tr_model#(P) model_t;
  typedef rc_source#(P) source_t;

  logic                     clk;
  logic                     rst_n;
  osd_ctx_cfg_t             ctx_cfg;
  logic                     cfg_epoch;
  osd_glb_cfg_t             glb_cfg;
  osd_ctx_ctl_t             ctl;
  osd_tr_ctl_t              tr_ctl;
  logic signed  [NCO_W-1:0] ft_word;
  osd_sync_t                sync;
  osd_in_beat_t             in_beat;
  osd_tr_beat_t             tr_beat;
  logic                     sf_boundary;
  logic                     buf_error;
  logic                     wd_expired;
  logic                     framed;
  logic         [NCO_W-1:0] nco_word;
  logic                     ted_parity;

  osd_tr #(
      .CFG      (CFG),
      .in_beat_t(osd_in_beat_t),
      .tr_beat_t(osd_tr_beat_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_cfg    (ctx_cfg),
      .cfg_epoch  (cfg_epoch),
      .glb_cfg    (glb_cfg),
      .ctl        (ctl),
      .tr_ctl     (tr_ctl),
      .ft_word    (ft_word),
      .sync       (sync),
      .in_beat    (in_beat),
      .tr_beat    (tr_beat),
      .sf_boundary(sf_boundary),
      .buf_error  (buf_error),
      .wd_expired (wd_expired),
      .framed     (framed),
      .nco_word   (nco_word),
      .ted_parity (ted_parity)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  model_t model;
  stim_t  stim;
  longint cycle;
  int     errors;
  int     beats_seen;
  int     boundaries;
  int     framed_beats;
  int     buf_errors;

  // Tone measurement
  bit     tone_check;
  real    tone_amp;
  real    tone_freq;
  real    tone_err;
  real    tone_worst;
  int     tone_count;

  // Directed slip
  bit     slip_armed;
  int     slip_beat;
  int     slip_offset;
  bit     slip_seen;
  int     last_idx;
  real    last_pos;

  // Closed-loop measurement
  bit     measure;
  real    evm_err;
  real    evm_ref;

  // Centroid loop measurement
  int     both_updates;
  bit     cent_track;
  real    track_ppm;
  longint track_beats;
  real    track_x0;
  real    track_err;

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic drive(stim_t s);
    rst_n         = !s.rst;
    in_beat.valid = s.valid;
    for (int k = 0; k < NS; k++) begin
      in_beat.x[k].re = IN_W'(s.smp_re[0][k]);
      in_beat.x[k].im = IN_W'(s.smp_im[0][k]);
      in_beat.y[k].re = IN_W'(s.smp_re[1][k]);
      in_beat.y[k].im = IN_W'(s.smp_im[1][k]);
    end
    ctl                    = '0;
    ctl.state              = s.state;
    ctl.clear              = s.clear;
    ctl.cma_entry          = s.cma_entry;
    ctl.parity_flip        = s.parity_flip;
    tr_ctl                 = '0;
    tr_ctl.nco_wr          = s.nco_wr;
    tr_ctl.nco_word        = s.nco_word;
    tr_ctl.cent_valid      = s.cent_valid;
    tr_ctl.centroid        = CENT_W'(s.centroid);
    ft_word                = s.ft_word;
    sync                   = '0;
    sync.valid             = s.sync_valid;
    sync.beat_idx          = BEAT_IDX_W'(s.sync_beat);
    sync.offset            = 3'(s.sync_offset);
    cfg_epoch              = s.cfg_epoch;
    ctx_cfg                = '0;
    ctx_cfg.tr_kp          = 5'(s.kp);
    ctx_cfg.tr_ki          = 5'(s.ki);
    ctx_cfg.tr_kp_acq      = 5'(s.kp_acq);
    ctx_cfg.tr_ki_acq      = 5'(s.ki_acq);
    ctx_cfg.cent_kp        = 5'(s.cent_kp);
    ctx_cfg.cent_ki        = 5'(s.cent_ki);
    ctx_cfg.ted_window     = 6'(s.ted_window);
    ctx_cfg.ted_det_shift  = 5'(s.ted_det_shift);
    glb_cfg                = '0;
    glb_cfg.watchdog_limit = 16'(s.wd_limit);
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard, outputs of the current cycle
  // ---------------------------------------------------------------------------
  function automatic void check(string what, longint got, longint exp);
    if (got != exp) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR cycle %0d: %s got %0d expected %0d", cycle, what, got, exp);
      end
    end
  endfunction

  task automatic compare();
    check("tr_beat.valid", tr_beat.valid, model.out_valid);
    check("buf_error", buf_error, model.error);
    check("wd_expired", wd_expired, model.wd_expired);
    check("framed", framed, model.framed);
    check("nco_word", nco_word, model.word);
    check("sf_boundary", sf_boundary, model.out_valid && model.out.beat_idx == 0);
    check("MU", dut.u_buf.mu_q, model.mu);
    check("KICK", dut.u_buf.kick_q, model.kick);
    check("DELTA", dut.u_loop.delta_q, model.delta);
    check("INTEG", dut.u_loop.integ_q, model.integ);
    check("ted_parity", ted_parity, model.parity);
    if (buf_error) buf_errors++;
    if (dut.u_loop.update && dut.u_loop.cent_pend_q && dut.u_loop.inc_q != 0) both_updates++;
    if (tr_beat.valid && model.out_valid) begin
      item_t it;
      it = model.out;
      beats_seen++;
      if (sf_boundary) boundaries++;
      if (tr_beat.tag.framed) framed_beats++;
      check("beat_idx", tr_beat.tag.beat_idx, it.beat_idx);
      check("sof", tr_beat.tag.sof, it.beat_idx == 0);
      check("cfg_epoch", tr_beat.tag.cfg_epoch, it.cfg_epoch);
      check("nco_epoch", tr_beat.tag.nco_epoch, it.epoch);
      check("tag framed", tr_beat.tag.framed, it.framed);
      check("track", tr_beat.tag.track, it.track);
      check("bank", tr_beat.tag.bank, 0);
      for (int k = 0; k < NS; k++) begin
        check($sformatf("x[%0d].re", k), tr_beat.x[k].re, it.smp_re[0][k]);
        check($sformatf("x[%0d].im", k), tr_beat.x[k].im, it.smp_im[0][k]);
        check($sformatf("y[%0d].re", k), tr_beat.y[k].re, it.smp_re[1][k]);
        check($sformatf("y[%0d].im", k), tr_beat.y[k].im, it.smp_im[1][k]);
      end
      if (slip_armed && tr_beat.tag.framed && !slip_seen) begin
        int expected;
        expected  = (last_idx + 1 - slip_beat) & (8192 / P - 1);
        slip_seen = 1;
        $display("  slip: beat_idx %0d after %0d (expected %0d), start moved %.3f samples",
                 tr_beat.tag.beat_idx, last_idx, expected, it.pos[0] - last_pos);
        check("beat_idx after slip", tr_beat.tag.beat_idx, expected);
        if (it.pos[0] - last_pos < real'(NS + 2 * slip_offset) - 0.5 ||
            it.pos[0] - last_pos > real'(NS + 2 * slip_offset) + 0.5) begin
          $fatal(1, "slip moved the stream by the wrong number of samples");
        end
      end
      last_idx = tr_beat.tag.beat_idx;
      last_pos = it.pos[0];
      if (cent_track) begin
        real ideal;
        if (track_beats == 0) track_x0 = it.pos[0];
        ideal     = track_x0 + real'(track_beats * NS) / (1.0 + track_ppm * 1e-6);
        track_err = it.pos[0] - ideal;
        track_beats++;
      end
      if (tone_check) begin
        for (int k = 0; k < NS; k++) begin
          real frac;
          real base;
          real weight[4];
          real wr;
          real wi;
          real er;
          real ei;
          // Cubic convolution kernel, a = -1/2, applied to the analytic tone
          base      = $floor(it.pos[k]);
          frac      = it.pos[k] - base;
          weight[0] = (-frac ** 3 + 2.0 * frac ** 2 - frac) / 2.0;
          weight[1] = (3.0 * frac ** 3 - 5.0 * frac ** 2 + 2.0) / 2.0;
          weight[2] = (-3.0 * frac ** 3 + 4.0 * frac ** 2 + frac) / 2.0;
          weight[3] = (frac ** 3 - frac ** 2) / 2.0;
          wr        = 0.0;
          wi        = 0.0;
          for (int t = 0; t < 4; t++) begin
            real angle;
            angle = 2.0 * 3.14159265358979323846 * tone_freq * (base + t - 1);
            wr += weight[t] * tone_amp * $cos(angle);
            wi += weight[t] * tone_amp * $sin(angle);
          end
          er = real'(tr_beat.x[k].re) - wr;
          ei = real'(tr_beat.x[k].im) - wi;
          tone_err += er * er + ei * ei;
          if (er * er + ei * ei > tone_worst) tone_worst = er * er + ei * ei;
          er = real'(tr_beat.y[k].re) + wi;
          ei = real'(tr_beat.y[k].im) - wr;
          tone_err += er * er + ei * ei;
          if (er * er + ei * ei > tone_worst) tone_worst = er * er + ei * ei;
          tone_count += 2;
        end
      end
      if (measure) begin
        for (int k = 0; k < NS; k += 2) begin
          real lv;
          lv = 64.0;
          evm_err += (real'(tr_beat.x[k].re) - ((tr_beat.x[k].re > 0) ? lv : -lv)) ** 2;
          evm_err += (real'(tr_beat.x[k].im) - ((tr_beat.x[k].im > 0) ? lv : -lv)) ** 2;
          evm_ref += 2.0 * lv * lv;
        end
      end
    end
    if (errors >= 20) $fatal(1, "too many mismatches");
  endtask

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  task automatic run_cycle(stim_t s);
    @(negedge clk);
    cycle++;
    compare();
    drive(s);
    model.step(s);
    if (cycle > MAX_CYCLES) $fatal(1, "cycle watchdog expired");
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic stim_t base_stim(osd_lock_e state);
    stim_t s;
    s          = new();
    s.state         = state;
    s.kp            = 12;
    s.ki            = 17;
    s.kp_acq        = 11;
    s.ki_acq        = 16;
    s.cent_kp       = 4;
    s.cent_ki       = 9;
    s.ted_window    = 32;
    s.ted_det_shift = 12;
    s.wd_limit      = 4096;
    return s;
  endfunction

  function automatic void random_samples(stim_t s, int range);
    for (int pol = 0; pol < 2; pol++) begin
      for (int k = 0; k < NS; k++) begin
        s.smp_re[pol][k] = int'($urandom_range(2 * range - 1)) - range;
        s.smp_im[pol][k] = int'($urandom_range(2 * range - 1)) - range;
      end
    end
  endfunction

  // Random traffic with control events; rates in per mille
  task automatic random_phase(int cycles, int valid_pm, int event_pm, int sync_pm, int clear_pm,
                              int off_pm, int rst_pm, int wd_limit, int cent_pm, int centroid_lo,
                              int centroid_hi, int cent_kp);
    osd_lock_e        state;
    bit        [31:0] ft;
    int               long_gap;
    int               off_left;
    int               rst_left;
    int               ted_window;
    int               ted_det_shift;
    ted_window    = 3;
    ted_det_shift = 12;
    state    = LOCK_SYNC;
    ft       = $urandom();
    long_gap = 0;
    off_left = 0;
    rst_left = 0;
    for (int c = 0; c < cycles; c++) begin
      stim_t s;
      s = base_stim(state);
      if ($urandom_range(999) < 5) state = osd_lock_e'($urandom_range(1, 5));
      if ($urandom_range(999) < 2) ted_window = $urandom_range(0, 12);
      if ($urandom_range(999) < 2) ted_det_shift = $urandom_range(0, 31);
      if (off_left > 0) begin
        s.state = LOCK_OFF;
        off_left--;
      end else if ($urandom_range(999) < off_pm) begin
        off_left = $urandom_range(1, 40);
      end
      if (long_gap > 0) begin
        long_gap--;
      end else if (wd_limit < 1000 && $urandom_range(9999) < 5) begin
        long_gap = $urandom_range(wd_limit - 3, wd_limit + 20);
      end
      s.valid = (long_gap == 0) && ($urandom_range(999) < valid_pm);
      random_samples(s, ($urandom_range(9) == 0) ? 256 : 200);
      if ($urandom_range(999) < event_pm) ft = $urandom();
      s.ft_word     = ft;
      s.nco_wr      = $urandom_range(999) < event_pm;
      s.nco_word    = $urandom();
      s.cma_entry   = $urandom_range(999) < event_pm / 2;
      s.parity_flip = $urandom_range(999) < event_pm;
      if (s.parity_flip && $urandom_range(9) == 0) s.cma_entry = 1;
      s.cent_valid  = $urandom_range(999) < cent_pm;
      s.centroid    = centroid_lo + int'($urandom_range(centroid_hi - centroid_lo));
      s.cent_kp     = cent_kp;
      s.cent_ki     = $urandom_range(0, 16);
      s.sync_valid  = $urandom_range(999) < sync_pm;
      s.sync_beat   = $urandom_range(8192 / P - 1);
      s.sync_offset = $urandom_range(P - 1);
      s.cfg_epoch   = $urandom_range(99) < 50;
      s.clear       = $urandom_range(999) < clear_pm;
      s.wd_limit    = wd_limit;
      s.kp_acq      = $urandom_range(0, 14);
      s.ki_acq      = $urandom_range(0, 20);
      s.kp          = 12;
      s.ki          = 17;
      s.ted_window    = ted_window;
      s.ted_det_shift = ted_det_shift;
      if (rst_left > 0) begin
        s.rst = 1;
        rst_left--;
      end else if ($urandom_range(9999) < rst_pm) begin
        rst_left = $urandom_range(1, 4);
        s.rst    = 1;
      end
      run_cycle(s);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Closed loop on a raised-cosine signal with a timing offset
  // ---------------------------------------------------------------------------
  task automatic closed_loop(real offset, real ppm, int beats, output real evm_start,
                             output real evm_end);
    source_t source;
    int      sent;
    int      measured;
    source    = new(offset, ppm);
    sent      = 0;
    evm_start = 0.0;
    evm_end   = 0.0;
    begin
      stim_t s;
      s     = base_stim(LOCK_OFF);
      s.rst = 1;
      run_cycle(s);
    end
    while (sent < beats) begin
      stim_t s;
      s = base_stim((sent < beats / 2) ? LOCK_CMA : LOCK_TRACK);
      s.valid = $urandom_range(999) < 960;
      if (s.valid) begin
        source.next_beat(s.smp_re, s.smp_im);
        sent++;
      end
      if (sent == 4) begin
        measure = 1;
        evm_err = 0.0;
        evm_ref = 0.0;
      end
      if (sent == 104) begin
        evm_start = evm_err / evm_ref;
        measure   = 0;
      end
      if (sent == beats - 400) begin
        measure = 1;
        evm_err = 0.0;
        evm_ref = 0.0;
      end
      run_cycle(s);
    end
    evm_end = evm_err / evm_ref;
    measure = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Fixed delay: a derotated tone against its analytic value
  // ---------------------------------------------------------------------------
  // The loop gains are 2^-31, so DELTA stays within a few units, and one
  // centroid report sets the delay to a quarter sample.
  task automatic fixed_delay(real in_freq, real nco_freq, int beats, int sync_after);
    longint        n;
    int            sent;
    bit     [31:0] word;
    word = 32'(longint'($floor(nco_freq * 4294967296.0 + 0.5)));
    begin
      stim_t s;
      s     = base_stim(LOCK_OFF);
      s.rst = 1;
      run_cycle(s);
    end
    begin
      stim_t s;
      s            = base_stim(LOCK_CMA);
      s.kp         = 31;
      s.ki         = 31;
      s.kp_acq     = 31;
      s.ki_acq     = 31;
      s.nco_wr     = 1;
      s.nco_word   = word;
      s.cent_valid = 1;
      s.centroid   = -16;
      s.cent_kp    = 0;
      s.cent_ki    = 31;
      run_cycle(s);
    end
    repeat (6) run_cycle(base_stim(LOCK_CMA));
    n          = 0;
    sent       = 0;
    tone_amp   = 200.0;
    tone_freq  = in_freq - real'(word) / 4294967296.0;
    tone_err   = 0.0;
    tone_worst = 0.0;
    tone_count = 0;
    tone_check = 0;
    while (sent < beats) begin
      stim_t s;
      s        = base_stim(LOCK_CMA);
      s.kp     = 31;
      s.ki     = 31;
      s.kp_acq = 31;
      s.ki_acq = 31;
      s.valid  = ($urandom_range(99) < 90);
      for (int k = 0; k < NS; k++) begin
        real angle;
        angle = 2.0 * 3.14159265358979323846 * in_freq * real'(n + k);
        s.smp_re[0][k] = int'($floor(tone_amp * $cos(angle) + 0.5));
        s.smp_im[0][k] = int'($floor(tone_amp * $sin(angle) + 0.5));
        s.smp_re[1][k] = int'($floor(-tone_amp * $sin(angle) + 0.5));
        s.smp_im[1][k] = int'($floor(tone_amp * $cos(angle) + 0.5));
      end
      if (s.valid) begin
        n += NS;
        sent++;
      end
      tone_check = (sent > 2);
      if (sent == sync_after && s.valid) begin
        s.sync_valid  = 1;
        s.sync_beat   = slip_beat;
        s.sync_offset = slip_offset;
      end
      run_cycle(s);
    end
    repeat (20) run_cycle(base_stim(LOCK_CMA));
    tone_check = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Centroid paths on a flat input
  // ---------------------------------------------------------------------------
  // Constant samples give a Gardner error of exactly zero, because the
  // previous and the next centre of every symbol are equal.
  function automatic stim_t flat_stim(osd_lock_e state, bit valid);
    stim_t s;
    s       = base_stim(state);
    s.valid = valid;
    for (int k = 0; k < NS; k++) begin
      s.smp_re[0][k] = 100;
      s.smp_im[0][k] = 50;
      s.smp_re[1][k] = -70;
      s.smp_im[1][k] = 20;
    end
    return s;
  endfunction

  function automatic stim_t report_stim(osd_lock_e state, int centroid, int cent_kp, int cent_ki);
    stim_t s;
    s            = flat_stim(state, 0);
    s.cent_valid = 1;
    s.centroid   = centroid;
    s.cent_kp    = cent_kp;
    s.cent_ki    = cent_ki;
    return s;
  endfunction

  // Values computed from the centroid equations, not from the model
  task automatic expect_loop(string what, longint integ, longint kick, longint delta);
    $display("  %s: INTEG %0d KICK %0d DELTA %0d", what, dut.u_loop.integ_q, dut.u_buf.kick_q,
             dut.u_loop.delta_q);
    check({what, " INTEG"}, dut.u_loop.integ_q, integ);
    check({what, " KICK"}, dut.u_buf.kick_q, kick);
    check({what, " DELTA"}, dut.u_loop.delta_q, delta);
  endtask

  // A report in cycle r, then two quiet cycles so that INTEG shows it
  task automatic report_and_wait(stim_t s, osd_lock_e after);
    run_cycle(s);
    run_cycle(flat_stim(after, 0));
    run_cycle(flat_stim(LOCK_CMA, 0));
  endtask

  // Input stops in TRACK and WATCHDOG is lowered below the running count
  // after `quiet` cycles. The expiry must show in the cycle after the write.
  task automatic watchdog_lowered(int old_limit, int new_limit, int quiet);
    stim_t s;
    int    seen_at;
    for (int c = 0; c < 50; c++) begin
      s = flat_stim(LOCK_TRACK, 1'b1);
      s.wd_limit = old_limit;
      run_cycle(s);
    end
    for (int c = 0; c < quiet; c++) begin
      s = flat_stim(LOCK_TRACK, 1'b0);
      s.wd_limit = old_limit;
      run_cycle(s);
    end
    if (wd_expired) $fatal(1, "watchdog expired before the limit was lowered");
    seen_at = -1;
    for (int c = 0; c < 3000 && seen_at < 0; c++) begin
      s = flat_stim(LOCK_TRACK, 1'b0);
      s.wd_limit = new_limit;
      run_cycle(s);
      if (wd_expired) seen_at = c;
    end
    $display("  limit %0d to %0d after %0d quiet cycles: expiry %0d cycles after the write",
             old_limit, new_limit, quiet, seen_at);
    if (seen_at != 1) begin
      errors++;
      $display("ERROR cycle %0d: lowered watchdog limit expired after %0d cycles, expected 1", cycle,
               seen_at);
    end
    for (int c = 0; c < 20; c++) begin
      s = flat_stim(LOCK_TRACK, 1'b1);
      s.wd_limit = new_limit;
      run_cycle(s);
    end
  endtask

  task automatic centroid_directed();
    stim_t s;
    s     = base_stim(LOCK_OFF);
    s.rst = 1;
    run_cycle(s);
    repeat (4) run_cycle(flat_stim(LOCK_CMA, 0));

    // Half a tap at zero shifts, both clamps
    report_and_wait(report_stim(LOCK_CMA, -32, 0, 0), LOCK_CMA);
    expect_loop("half a tap", 1 << 20, 1 << 19, 0);
    report_and_wait(report_stim(LOCK_CMA, -32, 0, 0), LOCK_CMA);
    expect_loop("to the clamp", 1310720, 1 << 19, 0);
    report_and_wait(report_stim(LOCK_CMA, -2080, 0, 0), LOCK_CMA);
    expect_loop("held at the clamp, 32.5 taps", 1310720, 1 << 19, 0);

    // Opposite sign, separate shifts, floor rounding, whole taps dropped
    report_and_wait(report_stim(LOCK_CMA, 31, 3, 5), LOCK_CMA);
    expect_loop("opposite sign", 1310720 - 31744, (1 << 19) - 126976, 0);
    report_and_wait(report_stim(LOCK_CMA, -1, 31, 31), LOCK_CMA);
    expect_loop("floor of -1", 1310720 - 31743, (1 << 19) - 126975, 0);
    report_and_wait(report_stim(LOCK_CMA, -640, 0, 0), LOCK_CMA);
    expect_loop("ten whole taps", 1310720 - 31743, (1 << 19) - 126975, 0);

    // A CMA entry after TRACK restarts the integrator from zero, whatever
    // TRACK held, and the report lands after it
    repeat (2) run_cycle(flat_stim(LOCK_TRACK, 0));
    expect_loop("held in TRACK", 1310720 - 31743, (1 << 19) - 126975, 0);
    s           = report_stim(LOCK_CMA, 5, 20, 10);
    s.cma_entry = 1;
    report_and_wait(s, LOCK_CMA);
    expect_loop("with cma_entry after TRACK", -160, (1 << 19) - 126975, 0);

    // An idle cycle after the report loses the increment, not the kick
    report_and_wait(report_stim(LOCK_CMA, -20, 31, 0), LOCK_OFF);
    expect_loop("idle after report", -160, (1 << 19) - 126974, 0);

    // A report in an idle cycle is ignored
    report_and_wait(report_stim(LOCK_OFF, 10, 0, 0), LOCK_CMA);
    expect_loop("report while off", -160, (1 << 19) - 126974, 0);

    // A clear wins over a report
    s       = report_stim(LOCK_CMA, 100, 0, 0);
    s.clear = 1;
    report_and_wait(s, LOCK_CMA);
    expect_loop("report with clear", 0, 0, 0);

    // A quarter-sample kick and one unit of DELTA, then beats. Flat samples
    // give a zero determinant, so the window is not used and DELTA takes
    // the integrator alone at the first loop update.
    report_and_wait(report_stim(LOCK_CMA, -16, 0, 7), LOCK_CMA);
    expect_loop("quarter tap early", 4096, 1 << 19, 0);
    for (int c = 0; c < 40 && dut.u_buf.mu_q == 0; c++) run_cycle(flat_stim(LOCK_CMA, 1));
    check("MU after the kick", dut.u_buf.mu_q, 1 << 19);
    check("KICK taken", dut.u_buf.kick_q, 0);
    for (int c = 0; c < 400 && dut.u_loop.delta_q == 0; c++) run_cycle(flat_stim(LOCK_CMA, 1));
    check("DELTA from the integrator", dut.u_loop.delta_q, 1);
    repeat (40) run_cycle(flat_stim(LOCK_CMA, 1));
    expect_loop("after beats", 4096, 0, 1);
  endtask

  // Reports alone, one every 128 cycles, each the timing error 96 cycles old
  task automatic centroid_learning(real ppm);
    real    history[$];
    real    worst_late;
    real    worst;
    real    held;
    real    expected;
    longint cycles;
    stim_t  s;
    s     = base_stim(LOCK_OFF);
    s.rst = 1;
    run_cycle(s);
    cycles      = 240000 / P;
    cent_track  = 1;
    track_ppm   = ppm;
    track_beats = 0;
    track_err   = 0.0;
    worst       = 0.0;
    worst_late  = 0.0;
    for (longint c = 0; c < cycles; c++) begin
      s = flat_stim(LOCK_TRACK, $urandom_range(999) < 960);
      if (history.size() > 96) begin
        real value;
        value = history.pop_front();
        if (c % 128 == 0) begin
          int centroid;
          centroid     = int'($floor(value * 64.0 + 0.5));
          centroid     = (centroid > 1023) ? 1023 : ((centroid < -1023) ? -1023 : centroid);
          s.cent_valid = 1;
          s.centroid   = centroid;
        end
      end
      run_cycle(s);
      history.push_back(track_err);
      if (track_err > worst || -track_err > worst) worst = (track_err > 0) ? track_err : -track_err;
      // The centroid counts only the part off the nearest whole tap
      if (c > 3 * cycles / 4) begin
        real off;
        off = track_err - $floor(track_err + 0.5);
        if (off > worst_late || -off > worst_late) worst_late = (off > 0) ? off : -off;
      end
    end
    cent_track = 0;
    held       = real'(dut.u_loop.integ_q);
    expected   = (1.0 / (1.0 + ppm * 1e-6) - 1.0) * 8589934592.0;
    $display("  integrator %.0f (offset needs %.0f), worst error %.2f, last quarter %.3f samples",
             held, expected, worst, worst_late);
    if ((held - expected) / expected > 0.05 || (expected - held) / expected > 0.05) begin
      $fatal(1, "centroid reports did not teach the integrator the clock offset");
    end
    if (worst_late > 0.25) $fatal(1, "timing error off a whole sample after convergence");
  endtask

  // The integrator must hold the clock offset, -ppm * 2^21 / 10^6 per sample
  task automatic report_loop(real ppm, real evm_start, real evm_end);
    real held;
    real expected;
    held     = real'(model.integ) / 4096.0;
    expected = -ppm * 2097152.0 / 1.0e6;
    $display("  EVM at start %.1f dB, at end %.1f dB, integrator %.1f (offset needs %.1f)",
             10.0 * $log10(evm_start), 10.0 * $log10(evm_end), held, expected);
    if (10.0 * $log10(evm_end) > -25.0) $fatal(1, "timing loop did not converge");
    if (held - expected > 40.0 || expected - held > 40.0) begin
      $fatal(1, "integrator does not hold the clock offset");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    real evm_start;
    real evm_end;
    void'($urandom(1));
    model        = new();
    cycle        = 0;
    errors       = 0;
    beats_seen   = 0;
    boundaries   = 0;
    framed_beats = 0;
    buf_errors   = 0;
    measure      = 0;
    tone_check   = 0;
    slip_armed   = 0;
    slip_seen    = 0;
    last_idx     = 0;
    last_pos     = 0.0;
    both_updates = 0;
    cent_track   = 0;
    track_err    = 0.0;

    begin
      stim_t s;
      s     = base_stim(LOCK_OFF);
      s.rst = 1;
      drive(s);
      repeat (3) run_cycle(s);
    end

    // Random traffic: derotation, interpolation, tags, slips, gaps
    $display("phase 1: random traffic");
    random_phase(20000, 900, 3, 2, 1, 2, 0, 60, 12, -300, 300, 8);
    $display("  beats %0d, model emits %0d, framed beats %0d, wd rises %0d", beats_seen,
             model.emits, framed_beats, model.wd_rises);
    if (framed_beats == 0) $fatal(1, "no framed beat in phase 1");
    if (model.wd_rises == 0) $fatal(1, "watchdog never expired in phase 1");
    $display("  windows %0d, used %0d, trace mode %0d, loop and centroid increments in one cycle %0d",
             model.windows, model.windows_used, model.windows_trace, both_updates);
    if (both_updates == 0) $fatal(1, "no cycle with both integrator increments in phase 1");
    $display("  parity turns %0d, turns meeting a CMA entry %0d, trace windows after a turn %0d",
             model.turns, model.turns_at_entry, model.windows_trace_turned);
    if (model.turns < 10 || model.turns_at_entry == 0 || model.windows_trace_turned == 0)
      $fatal(1, "parity turn cases not exercised in phase 1");

    // Clear and reset in mid-traffic
    $display("phase 2: clear and reset under traffic");
    random_phase(20000, 950, 3, 2, 4, 3, 6, 200, 12, -300, 300, 8);

    // Long runs of P symbols without gaps and large centroid reports
    $display("phase 3: overflow");
    random_phase(6000, 1000, 0, 0, 0, 0, 0, 4096, 1000, 16, 31, 0);
    $display("  overflows %0d, buf_error pulses %0d", model.overflows, buf_errors);
    if (buf_errors == 0) $fatal(1, "no buffer overflow in phase 3");

    // Superframe wrap
    $display("phase 4: superframe sequencing");
    begin
      int first_count;
      first_count = boundaries;
      random_phase(3 * 8192 / P, 970, 0, 0, 0, 0, 0, 4096, 0, 0, 0, 8);
      $display("  boundaries %0d", boundaries - first_count);
      if (boundaries - first_count < 2) $fatal(1, "superframe boundaries missing");
    end

    // Closed loop
    $display("phase 5: closed loop, half-sample offset, +100 ppm");
    closed_loop(0.5, 100.0, 32000 / P, evm_start, evm_end);
    report_loop(100.0, evm_start, evm_end);
    if (evm_start < 4.0 * evm_end) $fatal(1, "start was already converged");

    $display("phase 6: closed loop, -0.4 sample offset, -100 ppm");
    closed_loop(-0.4, -100.0, 32000 / P, evm_start, evm_end);
    report_loop(-100.0, evm_start, evm_end);

    $display("phase 7: fixed quarter-sample delay on a derotated tone");
    slip_armed  = 1;
    slip_seen   = 0;
    slip_beat   = 1234 % (8192 / P);
    slip_offset = P - 1;
    fixed_delay(0.03, 0.01, 600, 300);
    if (!slip_seen) $fatal(1, "no framed beat after the sync");
    slip_armed = 0;
    $display("  samples %0d, rms error %.2f, worst %.2f LSB, MU %0d", tone_count,
             $sqrt(tone_err / tone_count), $sqrt(tone_worst), dut.u_buf.mu_q);
    if (tone_count < 1000) $fatal(1, "tone check saw too few samples");
    if ($sqrt(tone_err / tone_count) > 1.0 || $sqrt(tone_worst) > 3.0) begin
      $fatal(1, "derotated and interpolated tone off its analytic value");
    end
    fixed_delay(-0.05, 0.07, 600, -1);
    $display("  samples %0d, rms error %.2f, worst %.2f LSB, MU %0d", tone_count,
             $sqrt(tone_err / tone_count), $sqrt(tone_worst), dut.u_buf.mu_q);
    if ($sqrt(tone_err / tone_count) > 1.0 || $sqrt(tone_worst) > 3.0) begin
      $fatal(1, "derotated and interpolated tone off its analytic value");
    end

    $display("phase 8: centroid paths, directed");
    centroid_directed();

    // The centroid counts only the part off the nearest whole tap, so alone
    // it pulls in an offset whose lag stays below half a tap, and the
    // detector learns the specified 100 ppm (phases 5 and 6).
    $display("phase 9: clock offset learned from centroid reports alone, +20 ppm");
    centroid_learning(20.0);
    $display("phase 9: clock offset learned from centroid reports alone, -20 ppm");
    centroid_learning(-20.0);

    $display("phase 10: watchdog limit lowered below the running count");
    watchdog_lowered(400, 50, 80);
    watchdog_lowered(1000, 100, 300);

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("cycles %0d, beats compared %0d", cycle, beats_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule

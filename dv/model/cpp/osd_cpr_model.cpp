// =============================================================================
// osd_cpr_model.cpp : cycle model of osd_cpr
// =============================================================================

#include "osd_cpr_model.h"

#include <cmath>

namespace osd_model {

namespace {

// -----------------------------------------------------------------------------
// Constant tables
// -----------------------------------------------------------------------------
const int BPS_C[16] = {1024, 1019, 1004, 980, 946, 903, 851, 792, 724, 650, 569, 483, 392, 297, 200, 100};
const int BPS_S[16] = {0, 100, 200, 297, 392, 483, 569, 650, 724, 792, 851, 903, 946, 980, 1004, 1019};
const int CORDIC_A[10] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20};

const std::array<int, 1024>& cos_table() {
  static std::array<int, 1024> table = [] {
    std::array<int, 1024> t{};
    for (int i = 0; i < 1024; i++) t[i] = static_cast<int>(std::lround(1024.0 * std::cos(2.0 * M_PI * (i + 0.5) / 1024.0)));
    return t;
  }();
  return table;
}

int64_t asr(int64_t v, int s) { return v >> s; }

uint32_t dist(int64_t a) {
  int64_t e;
  if (a >= 256) e = a - 384;
  else if (a >= 0) e = a - 128;
  else if (a >= -256) e = a + 128;
  else e = a + 384;
  if (e < 0) e = -e;
  return static_cast<uint32_t>(e > 127 ? 127 : e);
}

int64_t level(int64_t a, bool mod16) {
  if (!mod16) return a >= 0 ? 384 : -384;
  if (a >= 256) return 384;
  if (a >= 0) return 128;
  if (a >= -256) return -128;
  return -384;
}

int64_t neg_sat(int64_t v) { return v == -2048 ? 2047 : -v; }

Cplx quadrant(const Cplx& z, int q) {
  switch (q & 3) {
    case 1: return Cplx(z.im, neg_sat(z.re));
    case 2: return Cplx(neg_sat(z.re), neg_sat(z.im));
    case 3: return Cplx(neg_sat(z.im), z.re);
    default: return z;
  }
}

int octant(int32_t phi, int32_t ref) {
  return static_cast<int>(sext(static_cast<uint64_t>(phi - ref) & 0xffff, 16) >> 13);
}

const int INDEX_OF_CODE[4] = {0, 3, 1, 2};
const int CODE_OF_INDEX[4] = {0, 2, 3, 1};

uint8_t turn_code(uint8_t code, int q) { return static_cast<uint8_t>(CODE_OF_INDEX[(INDEX_OF_CODE[code & 3] - q) & 3]); }

enum { UP1, UP3, DN1, DN3 };

int log2i(int v) {
  int r = 0;
  while ((1 << r) < v) r++;
  return r;
}

}  // namespace

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
Cpr::Cpr(int p) : p_(p), l_((15 + p - 1) / p), d_(PILOT_SPACING / p + 1) { reset(); }

void Cpr::reset() {
  uint64_t keep = cycle_;
  syms_.clear();
  sym_base_ = 0;
  beats_.clear();
  entered_ = 0;
  have_cfg_ = false;
  epoch_ = false;
  cfg_ = CprCfg();
  identity();
  for (int d = 0; d < 3; d++)
    for (int a = 0; a < 2; a++)
      for (int b = 0; b < 2; b++)
        for (int k = 0; k < 2; k++) j16_[d][a][b][k] = j16_next_[d][a][b][k];
  init_ = true;
  psi_last_[0] = psi_last_[1] = 0;
  phi_last_[0] = phi_last_[1] = 0;
  swap_ = false;
  quad_[0] = quad_[1] = 0;
  clear_slip();
  line_.clear();
  out_cycle_ = ~0ull;
  ft_word_ = 0;
  cycle_ = keep;
}

// Jacc and the next J16 at identity
void Cpr::identity() {
  for (int d = 0; d < 3; d++)
    for (int a = 0; a < 2; a++)
      for (int b = 0; b < 2; b++)
        for (int k = 0; k < 2; k++) {
          bool one = d == 1 && a == b && k == 0;
          jacc_[d][a][b][k] = one ? (1 << 17) : 0;
          j16_next_[d][a][b][k] = one ? (1 << 14) : 0;
        }
}

void Cpr::clear_slip() {
  clear_rule();
  for (int m = 0; m < 2; m++) {
    turn_[m] = 0;
    phi_ref_[m] = 0;
  }
}

// a beat without framed keeps the turns and the reference phases
void Cpr::clear_rule() {
  for (int m = 0; m < 2; m++) {
    ref_ok_[m] = false;
    for (int k = 0; k < 4; k++) log_[m][k] = 0;
    cnt_[m] = 0;
    last_[m] = 0;
    pend_[m] = false;
    pdir_[m] = 0;
  }
}

// -----------------------------------------------------------------------------
// Entry: tracker output and per-symbol terms
// -----------------------------------------------------------------------------
// Tracker output and per-symbol terms of symbol n, from the J16 of this
// cycle. Symbols before the clear are zero.
void Cpr::form(Sym& s, uint64_t n) const {
  for (int p = 0; p < 2; p++) {
    int64_t tre = 0, tim = 0;
    for (int d = -1; d <= 1; d++) {
      int64_t m = static_cast<int64_t>(n) + d;
      if (m < 0 || static_cast<uint64_t>(m) >= sym_base_ + syms_.size()) continue;
      const Sym& in = static_cast<uint64_t>(m) == n ? s : sym(static_cast<uint64_t>(m));
      const int64_t(&j)[2][2][2] = j16_[d + 1];
      for (int q = 0; q < 2; q++) {
        tre += j[p][q][0] * in.s[q].re - j[p][q][1] * in.s[q].im;
        tim += j[p][q][0] * in.s[q].im + j[p][q][1] * in.s[q].re;
      }
    }
    s.u[p] = Cplx(sat(asr(tre + (1 << 13), 14), 12), sat(asr(tim + (1 << 13), 14), 12));
    Cplx v(sat(asr(tre + (1 << 16), 17), 8), sat(asr(tim + (1 << 16), 17), 8));
    for (int k = 0; k < 16; k++) {
      int64_t a = asr(s.u[p].re * BPS_C[k] + s.u[p].im * BPS_S[k] + 512, 10);
      int64_t bb = asr(s.u[p].im * BPS_C[k] - s.u[p].re * BPS_S[k] + 512, 10);
      s.m[p][k] = dist(a) + dist(bb);
    }
    int64_t wre = asr(v.re * v.re - v.im * v.im + 32, 6);
    int64_t wim = asr(2 * v.re * v.im + 32, 6);
    s.g[p] = Cplx(asr(wre * wre - wim * wim + 8, 4), asr(2 * wre * wim + 8, 4));
  }
}

void Cpr::enter(const EqBeat& in, uint64_t c) {
  Beat b;
  b.in = in;
  b.cfg = cfg_;
  b.first_sym = sym_base_ + syms_.size();
  uint32_t w = cfg_.cpr_window == 0 ? 1 : (cfg_.cpr_window > 32 ? 32 : cfg_.cpr_window);
  for (int j = 0; j < p_; j++) {
    Sym s{};
    s.s[0] = in.x[j];
    s.s[1] = in.y[j];
    s.window = w;
    syms_.push_back(s);
  }

  // the tracker runs one symbol behind the beat
  uint64_t first = b.first_sym;
  if (first > 0) form(syms_[first - 1 - sym_base_], first - 1);
  for (int j = 0; j < p_ - 1; j++) form(syms_[first + j - sym_base_], first + j);
  beats_.push_back(b);
  entered_++;

  // beat b leaves once beat b + L has entered
  if (entered_ > static_cast<uint64_t>(l_)) {
    uint64_t index = entered_ - 1 - l_;
    for (Beat& x : beats_) {
      if (!x.ready && x.first_sym == index * p_) {
        x.ready = true;
        x.t_ready = c;
      }
    }
  }
}

// -----------------------------------------------------------------------------
// Window estimate and unwrap
// -----------------------------------------------------------------------------
int32_t Cpr::raw_estimate(uint64_t n, int pol, bool mod16) const {
  uint32_t w = sym(n).window;
  int64_t lo = w >> 1;
  int64_t hi = (w - 1) >> 1;
  int64_t first = static_cast<int64_t>(n) - lo;
  int64_t last = static_cast<int64_t>(n) + hi;
  if (mod16) {
    uint64_t best = ~0ull;
    int k_best = 0;
    for (int k = 0; k < 16; k++) {
      uint64_t sum = 0;
      for (int64_t i = first; i <= last; i++)
        if (i >= 0) sum += sym(i).m[pol][k];
      if (sum < best) {
        best = sum;
        k_best = k;
      }
    }
    return 1024 * k_best;
  }
  int64_t sre = 0, sim = 0;
  for (int64_t i = first; i <= last; i++)
    if (i >= 0) {
      sre += sym(i).g[pol].re;
      sim += sym(i).g[pol].im;
    }
  int64_t x, y;
  int64_t z;
  if (sre > 0) {
    x = sre;
    y = sim;
    z = 1 << 15;
  } else {
    x = -sre;
    y = -sim;
    z = 0;
  }
  for (int i = 0; i < 10; i++) {
    int64_t nx, ny;
    if (y >= 0) {
      nx = x + asr(y, i);
      ny = y - asr(x, i);
      z += CORDIC_A[i];
    } else {
      nx = x - asr(y, i);
      ny = y + asr(x, i);
      z -= CORDIC_A[i];
    }
    x = sext(static_cast<uint64_t>(nx), 24);
    y = sext(static_cast<uint64_t>(ny), 24);
    z &= 0xffff;
  }
  return static_cast<int32_t>(z >> 2);
}

void Cpr::unwrap(Beat& b) {
  bool mod16 = b.cfg.mod16;
  const auto& cos = cos_table();
  for (int pol = 0; pol < 2; pol++) {
    int32_t psi_prev = psi_last_[pol];
    int32_t phi_prev = phi_last_[pol];
    int32_t advance = 0;
    for (int j = 0; j < p_; j++) {
      int32_t psi = raw_estimate(b.first_sym + j, pol, mod16);
      int32_t delta;
      bool tie = false;
      if (init_ && j == 0) {
        delta = 0;
        phi_prev = psi;
      } else {
        uint32_t raw = static_cast<uint32_t>(psi - psi_prev) & 0x3fff;
        tie = raw == 0x2000;
        delta = static_cast<int32_t>(sext(raw, 14));
      }
      int32_t phi = (phi_prev + delta) & 0xffff;

      // a tie steps the phase by -pi/4 but stays out of T
      if (!tie) advance += delta;
      b.phi[pol][j] = phi;
      psi_prev = psi;
      phi_prev = phi;
    }
    psi_last_[pol] = psi_prev;
    phi_last_[pol] = phi_prev;
    b.advance += advance;
  }
  b.advance = static_cast<int32_t>(sext(static_cast<uint64_t>(static_cast<uint32_t>(b.advance)), 17));
  b.init = init_;
  init_ = false;

  // derotation
  for (int pol = 0; pol < 2; pol++) {
    for (int j = 0; j < p_; j++) {
      const Sym& s = sym(b.first_sym + j);
      int i = b.phi[pol][j] >> 6;
      int64_t c = cos[i];
      int64_t sn = cos[(i - 256 + 1024) % 1024];
      b.z[pol][j] = Cplx(sat(asr(s.u[pol].re * c + s.u[pol].im * sn + 512, 10), 12),
                         sat(asr(s.u[pol].im * c - s.u[pol].re * sn + 512, 10), 12));
    }
  }
  b.ref.tag = b.in.tag;
  b.out.tag = b.in.tag;
  b.unwrapped = true;
}

// crossing log of one symbol of MIMO polarization m
void Cpr::log_symbol(int m, int32_t phi, int offset) {
  if (ref_ok_[m]) {
    int before = octant(phi_prev_[m], phi_ref_[m]);
    int now = octant(phi, phi_ref_[m]);
    if (before == 0 && now == 1) log_[m][UP1] = offset;
    if (before == 2 && now == 3) log_[m][UP3] = offset;
    if (before == -1 && now == -2) log_[m][DN1] = offset;
    if (before == -3 && now == -4) log_[m][DN3] = offset;
  }
  phi_prev_[m] = phi;
}

// reference rule of MIMO polarization m at lane 0 of b, symbol n; returns the step
int Cpr::rule(Beat& b, int m, int n, int limit) {
  int o = m ^ (swap_ ? 1 : 0);
  Cplx w = quadrant(b.z[m][0], (turn_[m] + quad_[m]) & 3);
  int code = ((w.re < 0) << 1) | (w.im < 0);
  int known;
  if (n < HDR_SYMBOLS) known = o == 0 ? HDR_X[n] : HDR_Y[n];
  else known = o == 0 ? PILOT_X[(n - HDR_SYMBOLS) / PILOT_SPACING] : PILOT_Y[(n - HDR_SYMBOLS) / PILOT_SPACING];
  int err = (INDEX_OF_CODE[code] - INDEX_OF_CODE[known]) & 3;
  int32_t e_r = static_cast<int32_t>(sext(static_cast<uint64_t>(b.phi[m][0] - phi_ref_[m]) & 0xffff, 16));
  int dir = (e_r < 0 || !ref_ok_[m]) ? 1 : 3;
  const int* log = log_[m];

  int step = 0;
  int ranges[2] = {0, 0};
  int turn = 0;
  if (pend_[m]) {
    step = err == pdir_[m] ? pdir_[m] : 0;
    cnt_[m] = last_[m] = 0;
    pend_[m] = false;
    pdir_[m] = 0;
  } else if (err == 0) {
    cnt_[m] = last_[m] = 0;
  } else if (err == 1 && log[DN1]) {
    step = 1;
    ranges[0] = log[DN1];
    turn = 1;
  } else if (err == 3 && log[UP1]) {
    step = 3;
    ranges[0] = log[UP1];
    turn = 3;
  } else if (err == 2 && dir == 1 && log[DN1] && log[DN3]) {
    step = 2;
    ranges[0] = log[DN1];
    ranges[1] = log[DN3];
    turn = 1;
  } else if (err == 2 && dir == 3 && log[UP1] && log[UP3]) {
    step = 2;
    ranges[0] = log[UP1];
    ranges[1] = log[UP3];
    turn = 3;
  } else {
    int count = err == last_[m] ? (cnt_[m] + 1 > 15 ? 15 : cnt_[m] + 1) : 1;
    if (count >= limit) {
      step = err == 2 ? dir : err;
      cnt_[m] = last_[m] = 0;
      pend_[m] = err == 2;
      pdir_[m] = err == 2 ? dir : 0;
    } else {
      cnt_[m] = count;
      last_[m] = err;
    }
  }
  if (ranges[0]) {
    cnt_[m] = last_[m] = 0;
    pend_[m] = false;
    pdir_[m] = 0;
  }
  for (int k = 0; k < 2; k++)
    if (ranges[k]) b.repair[b.repairs++] = Repair{m, b.first_sym - PILOT_SPACING + ranges[k], turn};

  if (((err - step) & 3) == 0) {
    phi_ref_[m] = b.phi[m][0];
    ref_ok_[m] = true;
  }
  for (int k = 0; k < 4; k++) log_[m][k] = 0;
  return step;
}

// crossing log, reference rule, decisions, references, quadrant offsets and swap, T + 21
void Cpr::finish(Beat& b) {
  const auto& cos = cos_table();
  bool framed = b.in.tag.framed;
  bool mod16 = b.cfg.mod16;

  // the rule runs before the beat's output is formed, and its steps take
  // effect from the next beat
  int steps[2] = {0, 0};
  b.repairs = 0;
  bool active = framed && !b.init;
  if (!active) clear_rule();
  int limit = cfg_.slip_pilots == 0 ? 1 : static_cast<int>(cfg_.slip_pilots);
  for (int j = 0; j < p_; j++) {
    int n = b.in.tag.beat_idx * p_ + j;
    int offset = (n + PILOT_SPACING - 1) % PILOT_SPACING + 1;
    for (int m = 0; m < 2; m++) log_symbol(m, b.phi[m][j], offset);
    if (active && n % PILOT_SPACING == 0)
      for (int m = 0; m < 2; m++) steps[m] = rule(b, m, n, limit);
  }

  int j0 = b.in.tag.beat_idx % (p_ / 2);
  for (int pol = 0; pol < 2; pol++) {
    int turn = framed ? turn_[pol] : 0;
    for (int j = 0; j < p_; j++) {
      Cplx zt = quadrant(b.z[pol][j], turn);
      uint8_t code = static_cast<uint8_t>(((zt.re < 0) << 1) | (zt.im < 0));
      if (pol == 0) b.out.quad_x[j] = code;
      else b.out.quad_y[j] = code;
      int pick = (j == j0) ? 0 : (j == j0 + p_ / 2 ? 1 : -1);
      if (pick >= 0) {
        int i = b.phi[pol][j] >> 6;
        int64_t c = cos[i];
        int64_t sn = cos[(i - 256 + 1024) % 1024];
        Cplx d(level(zt.re, mod16), level(zt.im, mod16));
        Cplx db = quadrant(d, (4 - turn) & 3);
        b.ref.ref[pick][pol] = Cplx(sat(asr(db.re * c - db.im * sn + 512, 10), 12),
                                    sat(asr(db.im * c + db.re * sn + 512, 10), 12));
      }
    }
  }
  for (int j = 0; j < p_; j++) {
    Cplx zx = b.z[0][j];
    Cplx zy = b.z[1][j];
    if (framed) {
      zx = quadrant(zx, (turn_[0] + quad_[0]) & 3);
      zy = quadrant(zy, (turn_[1] + quad_[1]) & 3);
      if (swap_) std::swap(zx, zy);
    }
    b.out.x[j] = zx;
    b.out.y[j] = zy;
  }
  b.swap = swap_;
  b.out.slip = steps[0] != 0 || steps[1] != 0;
  b.out.slip_repaired = b.repairs != 0;
  for (int m = 0; m < 2; m++) turn_[m] = (turn_[m] + steps[m]) & 3;
}

// entry into the delay line with the repairs of the entering beat, T + 24
void Cpr::hold(const Beat& b, uint64_t c) {
  line_.push_back(Held{b.out, b.first_sym, b.in.tag.framed, b.swap});
  for (Held& h : line_) {
    if (!h.framed) continue;
    for (int j = 0; j < p_; j++) {
      for (int m = 0; m < 2; m++) {
        int q = 0;
        for (int k = 0; k < b.repairs; k++)
          if (b.repair[k].pol == m && h.first_sym + j >= b.repair[k].first) q += b.repair[k].turn;
        q &= 3;
        if (q == 0) continue;
        Cplx& x = (m ^ (h.swap ? 1 : 0)) == 0 ? h.out.x[j] : h.out.y[j];
        x = quadrant(x, q);
        uint8_t& code = m == 0 ? h.out.quad_x[j] : h.out.quad_y[j];
        code = turn_code(code, q);
      }
    }
  }
  if (line_.size() > static_cast<size_t>(d_)) {
    out_reg_ = line_.front().out;
    out_cycle_ = c + 1;
    line_.pop_front();
  }
}

// polarization tracker update, T + 27
void Cpr::track(Beat& b) {
  int j0 = b.in.tag.beat_idx % (p_ / 2);
  int picks[2] = {j0, j0 + p_ / 2};
  for (int d = -1; d <= 1; d++)
    for (int p = 0; p < 2; p++)
      for (int q = 0; q < 2; q++) {
        int64_t gre = 0, gim = 0;
        for (int i = 0; i < 2; i++) {
          uint64_t n = b.first_sym + picks[i];
          const Sym& s = sym(n);
          int64_t m = static_cast<int64_t>(n) + d;
          Cplx x = m < 0 ? Cplx() : sym(static_cast<uint64_t>(m)).s[q];
          // The centre diagonal correlates with the reference, which gives an unbiased row gain.
          if (d == 0 && p == q) x = b.ref.ref[i][p];
          int64_t ere = b.ref.ref[i][p].re - s.u[p].re;
          int64_t eim = b.ref.ref[i][p].im - s.u[p].im;
          gre += ere * x.re + eim * x.im;
          gim += eim * x.re - ere * x.im;
        }
        int64_t(&j)[2][2][2] = jacc_[d + 1];
        j[p][q][0] = sat(j[p][q][0] + asr(gre, static_cast<int>(cfg_.trk_step)), 19);
        // the centre diagonal stays real
        if (p != q || d != 0) j[p][q][1] = sat(j[p][q][1] + asr(gim, static_cast<int>(cfg_.trk_step)), 19);
      }
}

// -----------------------------------------------------------------------------
// One cycle
// -----------------------------------------------------------------------------
CprOut Cpr::step(const CprIn& in) {
  CprOut out = begin();
  advance(in);
  return out;
}

// Every output is a register or a result computed in an earlier cycle, so
// the outputs of the cycle are read without changing the state.
CprOut Cpr::begin() const {
  CprOut out;
  out.ft_word = ft_word_;
  for (const Beat& b : beats_)
    if (b.ready && cycle_ == b.t_ready + 24) {
      out.ref_valid = true;
      out.ref = b.ref;
    }
  if (cycle_ == out_cycle_) {
    out.valid = true;
    out.beat = out_reg_;
  }
  return out;
}

void Cpr::advance(const CprIn& in) {
  uint64_t c = cycle_;
  bool tracking = in.state == 3 || in.state == 4;
  bool wipe = in.clear || in.cma_entry;

  // J16 follows the Jacc held in this cycle
  int64_t jacc_held[3][2][2][2];
  for (int d = 0; d < 3; d++)
    for (int a = 0; a < 2; a++)
      for (int q = 0; q < 2; q++)
        for (int k = 0; k < 2; k++) jacc_held[d][a][q][k] = jacc_[d][a][q][k];

  // scheduled steps of beats whose window is complete
  for (Beat& b : beats_) {
    if (!b.ready) continue;
    uint64_t t = b.t_ready;
    if (c == t + 16) unwrap(b);
    if (c == t + 19 && tracking && !wipe) {
      int64_t term = asr(static_cast<int64_t>(b.advance) << (14 - log2i(p_)), static_cast<int>(cfg_.ft_gain));
      ft_word_ = sat(ft_word_ + term, 32);
    }
    if (c == t + 21) finish(b);
    if (c == t + 24) hold(b, c);
    if (c == t + 27 && tracking && !wipe) track(b);
  }
  while (!beats_.empty() && beats_.front().ready && c >= beats_.front().t_ready + 27) beats_.pop_front();

  // symbol history older than every window still needed
  uint64_t keep_from = beats_.empty() ? sym_base_ + syms_.size() : beats_.front().first_sym;
  while (!syms_.empty() && sym_base_ + 64 < keep_from) {
    syms_.pop_front();
    sym_base_++;
  }

  // J16 register
  for (int d = 0; d < 3; d++)
    for (int a = 0; a < 2; a++)
      for (int q = 0; q < 2; q++)
        for (int k = 0; k < 2; k++) j16_next_[d][a][q][k] = sat(asr(jacc_held[d][a][q][k] + 4, 3), 16);

  // inputs of this cycle
  if (in.clear) {
    reset();
    cycle_ = c + 1;
    return;
  }
  if (in.valid) {
    if (!have_cfg_ || in.beat.tag.sof || in.beat.tag.cfg_epoch != epoch_) {
      cfg_ = in.cfg;
      if (in.cfg.mod16) cfg_.trk_step = in.cfg.trk_step_16qam;
    }
    have_cfg_ = true;
    epoch_ = in.beat.tag.cfg_epoch;
    enter(in.beat, c);
  }
  if (in.cma_entry) {
    identity();
    init_ = true;
    ft_word_ = 0;
    swap_ = false;
    quad_[0] = quad_[1] = 0;
    clear_slip();
  } else if (in.sync.valid) {
    swap_ = in.sync.swap;
    quad_[0] = in.sync.quad_x;
    quad_[1] = in.sync.quad_y;
  }
  for (int d = 0; d < 3; d++)
    for (int a = 0; a < 2; a++)
      for (int q = 0; q < 2; q++)
        for (int k = 0; k < 2; k++) j16_[d][a][q][k] = j16_next_[d][a][q][k];
  cycle_ = c + 1;
}

}  // namespace osd_model

// =============================================================================
// osd_tr_model.cpp : cycle model of osd_tr
// =============================================================================

#include "osd_tr_model.h"

#include <algorithm>
#include <cmath>

#include "osd_ctx_model.h"

namespace osd_model {

namespace {

const std::array<int, 256>& sin_table() {
  static std::array<int, 256> table = [] {
    std::array<int, 256> t{};
    for (int a = 0; a < 256; a++) t[a] = static_cast<int>(std::lround(2047.0 * std::sin(2.0 * M_PI * (a + 0.5) / 1024.0)));
    return t;
  }();
  return table;
}

void sincos(uint32_t theta, int64_t& s, int64_t& c) {
  const auto& tab = sin_table();
  uint32_t u = theta >> 22;
  uint32_t q = (u >> 8) & 3;
  uint32_t a = u & 0xff;
  uint32_t na = 255 - a;
  switch (q) {
    case 0: s = tab[a]; c = tab[na]; break;
    case 1: s = tab[na]; c = -tab[a]; break;
    case 2: s = -tab[a]; c = -tab[na]; break;
    default: s = -tab[na]; c = tab[a]; break;
  }
}

int64_t clamp(int64_t v, int64_t limit) { return v > limit ? limit : (v < -limit ? -limit : v); }

// index of the highest one plus one, 0 for 0
int bit_length(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

// centroid bits 5:0 sign-extended, -32 to 31 sixty-fourths of a tap
int64_t fine_centroid(int32_t centroid) { return ((static_cast<int64_t>(centroid) & 63) ^ 32) - 32; }

// magnitude bits of a signed value, v xor its sign
uint64_t magnitude_bits(int64_t v) { return static_cast<uint64_t>(v ^ (v >> 63)); }

constexpr int64_t INT_MAX_TR = 1310720;
constexpr int SEQ_LOAD = 18;
constexpr int ATAN_TURN[12] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};

enum SumIndex : int { S_QX, S_QY, S_GX, S_GY, S_R, S_I, S_TR, S_TI, S_E };

}  // namespace

Tr::Tr(int p) : p_(p), n_(SF_SYMBOLS / p), d_(8 * p) { store_.assign(static_cast<size_t>(d_), {}); }

void Tr::reset() {
  uint64_t keep = cycle_;
  int64_t keep_idle = last_idle_;
  std::vector<std::array<Cplx, 2>> keep_store = store_;
  *this = Tr(p_, 0);
  // the sample storage is not reset
  store_ = keep_store.empty() ? std::vector<std::array<Cplx, 2>>(d_) : keep_store;
  cycle_ = keep;
  last_idle_ = keep_idle;
}

Cplx Tr::farrow(const Cplx& xm1, const Cplx& x0, const Cplx& x1, const Cplx& x2, int64_t m) const {
  auto one = [m](int64_t a, int64_t b, int64_t c1, int64_t d) {
    int64_t C1 = c1 - a;
    int64_t C2 = 2 * a - 5 * b + 4 * c1 - d;
    int64_t C3 = -a + 3 * b - 3 * c1 + d;
    int64_t H2 = (256 * C2 + m * C3 + 128) >> 8;
    int64_t H1 = (256 * C1 + m * H2 + 128) >> 8;
    return sat((512 * b + m * H1 + 256) >> 9, 10);
  };
  return Cplx(one(xm1.re, x0.re, x1.re, x2.re), one(xm1.im, x0.im, x1.im, x2.im));
}

// -----------------------------------------------------------------------------
// Clock-tone detector
// -----------------------------------------------------------------------------
Tr::Sums Tr::beat_sums(const TrBeat& beat) const {
  Sums v{};
  for (int i = 0; i < 2 * p_; i++) {
    const Cplx& x = beat.x[i];
    const Cplx& y = beat.y[i];
    int64_t sign = (i % 2 == 0) ? 1 : -1;
    int64_t px = x.re * x.re + x.im * x.im;
    int64_t py = y.re * y.re + y.im * y.im;
    v[S_QX] += sign * px;
    v[S_QY] += sign * py;
    v[S_E] += px + py;
    v[S_R] += sign * (x.re * y.re + x.im * y.im);
    v[S_I] += sign * (x.im * y.re - x.re * y.im);
  }
  for (int n = 0; n < p_; n++) {
    const Cplx& cx = beat.x[2 * n];
    const Cplx& cy = beat.y[2 * n];
    const Cplx& mx = n == 0 ? q1_[0] : beat.x[2 * n - 1];
    const Cplx& my = n == 0 ? q1_[1] : beat.y[2 * n - 1];
    const Cplx& bx = n == 0 ? q0_[0] : beat.x[2 * n - 2];
    const Cplx& by = n == 0 ? q0_[1] : beat.y[2 * n - 2];
    Cplx dx(bx.re - cx.re, bx.im - cx.im);
    Cplx dy(by.re - cy.re, by.im - cy.im);
    v[S_GX] += mx.re * dx.re + mx.im * dx.im;
    v[S_GY] += my.re * dy.re + my.im * dy.im;
    v[S_TR] += mx.re * dy.re + mx.im * dy.im + dx.re * my.re + dx.im * my.im;
    v[S_TI] += mx.im * dy.re - mx.re * dy.im + dx.im * my.re - dx.re * my.im;
  }
  return v;
}

// Alignment, determinant and trace, threshold and CORDIC of one taken
// window. Before SYNC a strong trace, turned by the parity, takes the place
// of the determinant.
void Tr::determinant(Window& w, uint32_t det_shift, bool acquiring, bool parity) {
  // exponent alignment to 16 bits
  const std::array<int, 9> order = {S_QX, S_QY, S_GX, S_GY, S_R, S_I, S_TR, S_TI, S_E};
  std::array<int64_t, 9> doubled{};
  uint64_t orv = 0;
  for (int k = 0; k < 9; k++) {
    int index = order[static_cast<size_t>(k)];
    doubled[static_cast<size_t>(k)] = (index == S_TR || index == S_TI) ? w.values[static_cast<size_t>(index)]
                                                                  : 2 * w.values[static_cast<size_t>(index)];
    orv |= magnitude_bits(doubled[static_cast<size_t>(k)]);
  }
  int shift = std::max(bit_length(orv) - 15, 0);
  std::array<int64_t, 9> a{};
  for (int k = 0; k < 9; k++) a[static_cast<size_t>(k)] = doubled[static_cast<size_t>(k)] >> shift;
  const int64_t a1 = a[0], a2 = a[1], b1 = a[2], b2 = a[3], r = a[4], i = a[5], t1 = a[6], t2 = a[7], e = a[8];

  // one multiplier, thirteen products
  const int64_t u = (a1 + a2) >> 1;
  const int64_t v = (b1 + b2) >> 1;
  int64_t re = a1 * a2 - b1 * b2 - r * r - i * i + t1 * t1 + t2 * t2;
  int64_t im = 2 * (r * t1) + 2 * (i * t2) - a1 * b2 - b1 * a2;
  int64_t ee = e * e;
  int64_t tt = u * u + v * v;

  // threshold
  int64_t mag = std::max(re < 0 ? -re : re, im < 0 ? -im : im);
  int shift2 = std::max(bit_length(magnitude_bits(re) | magnitude_bits(im)) - 15, 0);
  w.used = mag > (ee >> det_shift);
  bool trace = acquiring && 2 * tt >= mag;
  int64_t x0 = trace ? (parity ? sat(-u, 16) : u) : re >> shift2;
  int64_t y0 = trace ? (parity ? v : sat(-v, 16)) : im >> shift2;

  // CORDIC in vectoring mode
  int64_t x, y, z;
  if (x0 >= 0) {
    x = 4 * x0;
    y = 4 * y0;
    z = 0;
  } else {
    x = -4 * x0;
    y = -4 * y0;
    z = y0 >= 0 ? (1 << 15) : -(1 << 15);
  }
  for (int k = 0; k < 12; k++) {
    int64_t xs = x >> k;
    int64_t ys = y >> k;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += ATAN_TURN[k];
    } else {
      x -= ys;
      y += xs;
      z -= ATAN_TURN[k];
    }
  }
  w.err = trace ? sat(-((z + 4) >> 3), 13) : sat(-((z + 8) >> 4), 13);
}

TrOut Tr::step(const TrIn& in) {
  TrOut out = begin();
  advance(in);
  return out;
}

TrOut Tr::begin() {
  TrOut out;
  uint64_t c = cycle_;
  auto alive = [this](uint64_t start) { return last_idle_ < static_cast<int64_t>(start); };

  // registered outputs of this cycle
  out.buf_error = buf_error_;
  out.wd_expired = wd_expired_;
  out.framed = framed_;
  out.nco_word = nco_reg_;
  out.nco_epoch = epoch_;
  out.ted_parity = parity_;
  for (const Emitted& e : emitted_) {
    if (e.start + 7 == c && alive(e.start)) {
      out.valid = true;
      out.beat = e.beat;
      out.beat.tag.cfg_epoch = prev_cfg_epoch_;
      out.beat.tag.framed = e.framed && prev_framed_;
      out.beat.tag.track = prev_state_ == 4;
      out.sf_boundary = out.beat.tag.sof;

      // clock-tone sums of the output beat, visible four cycles later
      Detect d;
      d.start = e.start;
      d.sums = beat_sums(out.beat);
      d.visible = c + 4;
      detect_.push_back(d);
      for (int pol = 0; pol < 2; pol++) {
        const auto& y = pol == 0 ? out.beat.x : out.beat.y;
        q0_[pol] = y[2 * p_ - 2];
        q1_[pol] = y[2 * p_ - 1];
      }
    }
  }
  while (!emitted_.empty() && emitted_.front().start + 7 <= c) emitted_.pop_front();
  held_ = out;
  return out;
}

void Tr::advance(const TrIn& in) {
  const TrOut& out = held_;
  uint64_t c = cycle_;
  bool active = in.state != 0 && !in.clear;
  auto alive = [this](uint64_t start) { return last_idle_ < static_cast<int64_t>(start); };

  // emission
  bool emit = false;
  int64_t consumed = 0;
  if (active && fill_ >= 2 * p_ + 4) {
    emit = true;
    Emitted e;
    e.start = c;
    int64_t adv = mu_ + 2 * p_ * delta_ + kick_;
    int64_t step = adv >> 21;
    consumed = 2 * p_ + step;
    for (int i = 0; i < 2 * p_; i++) {
      int64_t s = mu_ + i * delta_;
      int64_t ei = s >> 21;
      int64_t m = (s - ei * (1 << 21)) >> 13;
      int64_t b = i + ei;
      auto at = [this](int64_t pos, int pol) { return store_[static_cast<size_t>(((pos % d_) + d_) % d_)][pol]; };
      for (int pol = 0; pol < 2; pol++) {
        int64_t base = rd_ + b;
        Cplx y = farrow(at(base, pol), at(base + 1, pol), at(base + 2, pol), at(base + 3, pol), m);
        if (pol == 0) e.beat.x[i] = y;
        else e.beat.y[i] = y;
      }
    }
    e.beat.tag.beat_idx = static_cast<int>(cnt_);
    e.beat.tag.sof = cnt_ == 0;
    e.beat.tag.nco_epoch = static_cast<int>(slot_epoch_[static_cast<size_t>(((rd_ / (2 * p_)) % 4 + 4) % 4)]);
    e.beat.tag.bank = false;
    e.framed = framed_;
    emitted_.push_back(e);
    mu_ = adv - step * (1 << 21);
  }

  // A taken window lives while the unit stays active from the cycle it
  // was taken; an idle cycle abandons it with the sequencer.
  auto live = [this, active](const Window& w) { return active && last_idle_ < static_cast<int64_t>(w.taken); };

  if (active) {
    const bool parity_now = parity_;

    // loop registers from the gain shifts registered last cycle
    bool update = false;
    int64_t inc = 0;
    for (const Window& w : windows_) {
      if (w.taken + 36 == c && live(w)) {
        update = !in.cma_entry;
        if (update) {
          delta_ = clamp(w.prop + (integ_ >> 12), 1 << 15);
          inc = w.inc;
        }
      }
    }
    bool cent = cv_ && !in.cma_entry;
    if (in.cma_entry) {
      integ_ = 0;
      delta_ = 0;
      parity_ = par_last_;
    } else if (update || cent) {
      integ_ = clamp(integ_ + (update ? inc : 0) + (cent ? cinc_ : 0), INT_MAX_TR);
    }
    if (in.parity_flip && !in.cma_entry) parity_ = !parity_;

    // threshold and angle, then gain shifts, of the windows in flight
    for (Window& w : windows_) {
      if (w.taken + 20 == c && live(w))
        determinant(w, in.cfg.ted_det_shift, in.state == LOCK_CMA || in.state == LOCK_FOE, parity_now);
      if (w.taken + 35 == c && live(w)) {
        bool track = in.state == LOCK_SYNC || in.state == LOCK_TRACK;
        int kp = static_cast<int>(track ? in.cfg.tr_kp : in.cfg.tr_kp_acq);
        int ki = static_cast<int>(track ? in.cfg.tr_ki : in.cfg.tr_ki_acq);
        w.prop = w.used ? (w.err * 512) >> kp : 0;
        w.inc = w.used ? (w.err * (int64_t{1} << 21)) >> ki : 0;
      }
    }

    // window accumulation of the beat sums visible now
    int seq_now = seq_;
    seq_ = seq_now > 0 ? seq_now - 1 : 0;
    for (const Detect& d : detect_) {
      if (d.visible != c || !alive(d.start)) continue;
      uint32_t beats = std::max(in.cfg.ted_window, 1u) * 8u / static_cast<uint32_t>(p_);
      if (wc_ + 1 >= beats) {
        Window w;
        w.taken = c;
        for (size_t k = 0; k < acc_.size(); k++) w.values[k] = acc_[k] + d.sums[k];
        par_last_ = w.values[S_QX] + w.values[S_QY] < 0;
        wc_ = 0;
        acc_ = Sums{};
        if (seq_now == 0) {
          windows_.push_back(w);
          seq_ = SEQ_LOAD;
        }
      } else {
        for (size_t k = 0; k < acc_.size(); k++) acc_[k] += d.sums[k];
        wc_++;
      }
    }
  } else {
    wc_ = 0;
    acc_ = Sums{};
    seq_ = 0;
  }
  while (!detect_.empty() && detect_.front().visible <= c) detect_.pop_front();
  while (!windows_.empty() && windows_.front().taken + 36 <= c) windows_.pop_front();

  // buffer write of the beat derotated four cycles ago
  bool write = false;
  for (const Derot& dr : derot_) {
    if (dr.start + 4 == c && active && alive(dr.start)) {
      write = true;
      for (int i = 0; i < 2 * p_; i++) {
        size_t index = static_cast<size_t>((wr_ + i) % d_);
        store_[index][0] = dr.x[i];
        store_[index][1] = dr.y[i];
      }
      slot_epoch_[static_cast<size_t>((wr_ / (2 * p_)) % 4)] = dr.epoch;
    }
  }
  while (!derot_.empty() && derot_.front().start + 4 <= c) derot_.pop_front();

  // frame sync, lost to a CMA entry or a clear in the same cycle
  bool sync = active && in.sync_valid && !in.cma_entry;

  bool overflow = false;
  if (active) {
    int64_t slip = sync ? 2 * static_cast<int64_t>(in.sync_offset) : 0;
    int64_t wr_next = wr_ + (write ? 2 * p_ : 0);
    int64_t fill_next = fill_ + (write ? 2 * p_ : 0) - (emit ? consumed : 0) - slip;
    if (fill_next > d_) {
      overflow = true;
      fill_next = 0;
    }
    wr_ = wr_next;
    fill_ = fill_next;
    rd_ = wr_ - fill_;

    // centroid kick, from the part off the nearest whole tap
    if (in.cent_valid) {
      int64_t kick = -((fine_centroid(in.centroid) * (1 << 15)) >> in.cfg.cent_kp);
      kick_ = clamp((emit ? 0 : kick_) + kick, 1 << 19);
    } else if (emit) {
      kick_ = 0;
    }
  }

  // centroid increment, reloaded in every cycle
  cv_ = active && in.cent_valid;
  if (cv_) cinc_ = -((fine_centroid(in.centroid) * (1 << 15)) >> in.cfg.cent_ki);

  if (active) {
    // counter and frame lock
    if (sync) {
      cnt_ = static_cast<uint32_t>(((static_cast<int64_t>(cnt_) + (emit ? 1 : 0) - in.sync_beat_idx) % n_ + n_) % n_);
      framed_ = true;
    } else if (emit) {
      cnt_ = (cnt_ + 1) % n_;
    }
  }
  if (in.cma_entry) framed_ = false;
  buf_error_ = overflow;

  // derotation of the beat accepted now
  uint32_t f = f_d2_;
  if (active && in.valid) {
    Derot dr;
    dr.start = c;
    dr.epoch = e_d3_;
    for (int k = 0; k < 2 * p_; k++) {
      uint32_t theta = phi_ + static_cast<uint32_t>(k) * f;
      int64_t sn, cs;
      sincos(theta, sn, cs);
      for (int pol = 0; pol < 2; pol++) {
        const Cplx& x = pol == 0 ? in.x[k] : in.y[k];
        Cplx r(sat((x.re * cs + x.im * sn + 1024) >> 11, 10), sat((x.im * cs - x.re * sn + 1024) >> 11, 10));
        if (pol == 0) dr.x[k] = r;
        else dr.y[k] = r;
      }
    }
    derot_.push_back(dr);
    phi_ += static_cast<uint32_t>(2 * p_) * f;
  }

  // NCO registers
  uint32_t nco_next = a_ + static_cast<uint32_t>(in.ft_word);
  e_d3_ = e_d2_;
  e_d2_ = e_d1_;
  e_d1_ = epoch_;
  f_d2_ = f_d1_;
  f_d1_ = nco_reg_;
  nco_reg_ = nco_next;
  if (in.nco_wr) {
    a_ = in.nco_word;
    epoch_ = (epoch_ + 1) & 7;
  } else if (in.cma_entry) {
    a_ = 0;
  }

  // input watchdog
  if (in.valid || in.state == 0 || in.clear) {
    wd_ = 0;
    wd_expired_ = false;
  } else {
    wd_ = wd_ + 1 > in.watchdog_limit ? in.watchdog_limit : wd_ + 1;
    wd_expired_ = wd_expired_ || wd_ == in.watchdog_limit;
  }

  prev_cfg_epoch_ = in.cfg_epoch;
  prev_state_ = in.state;
  prev_framed_ = out.framed;
  if (!active) last_idle_ = static_cast<int64_t>(c);
  if (in.clear) {
    bool keep_epoch = prev_cfg_epoch_;
    uint32_t keep_state = prev_state_;
    bool keep_framed = prev_framed_;
    reset();
    prev_cfg_epoch_ = keep_epoch;
    prev_state_ = keep_state;
    prev_framed_ = keep_framed;
  }
  cycle_ = c + 1;
}

}  // namespace osd_model

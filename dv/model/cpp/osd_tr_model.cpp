// =============================================================================
// osd_tr_model.cpp : cycle model of osd_tr
// =============================================================================

#include "osd_tr_model.h"

#include <cmath>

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
  for (const Emitted& e : emitted_) {
    if (e.start + 7 == c && alive(e.start)) {
      out.valid = true;
      out.beat = e.beat;
      out.beat.tag.cfg_epoch = prev_cfg_epoch_;
      out.beat.tag.framed = e.framed && prev_framed_;
      out.beat.tag.track = prev_state_ == 4;
      out.sf_boundary = out.beat.tag.sof;

      // detector on the output beat, G visible four cycles later
      int64_t g = 0;
      for (int pol = 0; pol < 2; pol++) {
        const auto& y = pol == 0 ? out.beat.x : out.beat.y;
        for (int n = 0; n < p_; n++) {
          const Cplx& a = y[2 * n];
          const Cplx& b = n == 0 ? q0_[pol] : y[2 * n - 2];
          const Cplx& h = n == 0 ? q1_[pol] : y[2 * n - 1];
          g += (b.re - a.re) * h.re + (b.im - a.im) * h.im;
        }
        q0_[pol] = y[2 * p_ - 2];
        q1_[pol] = y[2 * p_ - 1];
      }
      Detect d;
      d.start = e.start;
      d.gn = g * (8 / p_);
      d.visible = c + 4;
      detect_.push_back(d);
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

  if (active) {
    // loop registers: DELTA and INTEG from the step registered last cycle
    bool gardner = false;
    int64_t inc = 0;
    for (const LoopStep& l : loop_) {
      if (l.apply == c && alive(l.start)) {
        int64_t old_integ = integ_;
        delta_ = clamp(l.prop + (old_integ >> 12), 1 << 15);
        gardner = true;
        inc = l.inc;
      }
    }
    if (gardner || cv_) integ_ = clamp(integ_ + (gardner ? inc : 0) + (cv_ ? cinc_ : 0), 1 << 27);
    // gain shifts on the detector output visible now
    for (const Detect& d : detect_) {
      if (d.visible == c && alive(d.start)) {
        bool track = in.state == 4;
        int kp = static_cast<int>(track ? in.cfg.tr_kp : in.cfg.tr_kp_acq);
        int ki = static_cast<int>(track ? in.cfg.tr_ki : in.cfg.tr_ki_acq);
        LoopStep l;
        l.start = d.start;
        l.prop = d.gn >> kp;
        l.inc = (d.gn * 512) >> ki;
        l.apply = c + 1;
        loop_.push_back(l);
      }
    }
  }
  while (!detect_.empty() && detect_.front().visible <= c) detect_.pop_front();
  while (!loop_.empty() && loop_.front().apply < c) loop_.pop_front();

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

    // centroid kick
    if (in.cent_valid) {
      int64_t kick = -((static_cast<int64_t>(in.centroid) * (1 << 15)) >> in.cfg.cent_kp);
      kick_ = clamp((emit ? 0 : kick_) + kick, 1 << 19);
    } else if (emit) {
      kick_ = 0;
    }
  }

  // centroid increment, reloaded in every cycle
  cv_ = active && in.cent_valid;
  if (cv_) cinc_ = -((static_cast<int64_t>(in.centroid) * (1 << 15)) >> in.cfg.cent_ki);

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
    wd_expired_ = wd_ == in.watchdog_limit;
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

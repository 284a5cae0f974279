// =============================================================================
// osd_demap_model.cpp : cycle model of osd_demap
// =============================================================================

#include "osd_demap_model.h"

#include <cmath>

namespace osd_model {

// -----------------------------------------------------------------------------
// Arithmetic
// -----------------------------------------------------------------------------
int Demap::metric(int64_t x, bool mod16, int b, int64_t boundary) {
  if (!mod16) return b < 2 ? static_cast<int>(3 * x) : 0;
  if (b < 2) {
    if (x > boundary) return static_cast<int>(2 * x - boundary);
    if (x < -boundary) return static_cast<int>(2 * x + boundary);
    return static_cast<int>(x);
  }
  return static_cast<int>((x < 0 ? -x : x) - boundary);
}

// a non-zero product never rounds to a zero LLR
int Demap::llr_value(int64_t m, uint32_t scale, bool* saturated) {
  int64_t v = m * static_cast<int64_t>(scale);
  int64_t shifted = (v + 2048 - (v < 0 ? 1 : 0)) >> 12;
  if (saturated) *saturated = shifted > 31 || shifted < -31;
  if (shifted == 0) return v > 0 ? 1 : (v < 0 ? -1 : 0);
  return static_cast<int>(sat_sym(shifted, 31));
}

uint32_t Demap::gain_update(uint32_t gain, uint32_t a, uint32_t b, bool mod16) {
  int64_t s = 128 * static_cast<int64_t>(static_cast<int32_t>(a)) - static_cast<int64_t>(gain) * b;
  int k = mod16 ? 17 : 18;
  int64_t g = static_cast<int64_t>(gain) + ((s + (int64_t(1) << (k - 1))) >> k);
  return static_cast<uint32_t>(g < 0 ? 0 : (g > 65535 ? 65535 : g));
}

namespace {

int etab(int e) { return static_cast<int>(std::lround(256.0 * 10.0 * std::log10(2.0) * e)); }

int mtab(int f) { return static_cast<int>(std::lround(256.0 * 10.0 * std::log10(1.0 + (f + 0.5) / 128.0))); }

void log_parts(uint64_t v, int& e, int& f) {
  if (v == 0) v = 1;
  e = 63 - __builtin_clzll(v);
  f = e >= 7 ? static_cast<int>((v >> (e - 7)) & 0x7f) : static_cast<int>((v << (7 - e)) & 0x7f);
}

int64_t decision(int64_t x, bool mod16) {
  int64_t sign = x >= 0 ? 1 : -1;
  if (!mod16) return sign * 384;
  return sign * (((x < 0 ? -x : x) > 256) ? 384 : 128);
}

}  // namespace

int32_t Demap::snr_db(uint64_t ee, uint64_t es) {
  int e_s, f_s, e_e, f_e;
  log_parts(es, e_s, f_s);
  log_parts(ee, e_e, f_e);
  int v = etab(e_s + 14) + mtab(f_s) - etab(e_e) - mtab(f_e);
  return static_cast<int32_t>(sext(static_cast<uint64_t>(v) & 0xffff, 16));
}

// -----------------------------------------------------------------------------
// Beats
// -----------------------------------------------------------------------------
Demap::Demap(int p) : p_(p), last_(SF_SYMBOLS / p - 1) {}

void Demap::reset() { *this = Demap(p_); }

void Demap::accumulate(const Entry& e, Acc& acc, bool count_frame) const {
  const CprBeat& in = e.beat;
  bool mod16 = e.cfg.mod16;
  for (int j = 0; j < p_; j++) {
    int n = in.tag.beat_idx * p_ + j;
    for (int q = 0; q < 2; q++) {
      const Cplx& s = q == 0 ? in.x[j] : in.y[j];
      if (is_payload(n)) {
        int64_t di = decision(s.re, mod16);
        int64_t dq = decision(s.im, mod16);
        acc.ee += static_cast<uint64_t>((s.re - di) * (s.re - di) + (s.im - dq) * (s.im - dq));
        acc.es += static_cast<uint64_t>((di * di + dq * dq) >> 14);
        for (int b = 0; b < 4; b++) {
          bool saturated = false;
          llr_value(metric(b % 2 == 0 ? s.re : s.im, mod16, b, e.cfg.boundary), e.cfg.scale(), &saturated);
          acc.sat = acc.sat || saturated;
        }
      }
      if (count_frame && is_header(n)) {
        uint8_t code = static_cast<uint8_t>(((s.re < 0) << 1) | (s.im < 0));
        if (code == (q == 0 ? HDR_X[n] : HDR_Y[n])) acc.hdr++;
      }
    }
  }
  acc.ee &= (1ull << 40) - 1;
  acc.es &= (1ull << 20) - 1;
  if (count_frame && in.slip && acc.slips < 255) acc.slips++;
  if (count_frame && in.slip_repaired && acc.repaired < 31) acc.repaired++;
  acc.framed = (in.tag.sof || acc.framed) && in.tag.framed;
  acc.mod16 = mod16;
  acc.hdr_thresh = e.cfg.hdr_thresh;
  acc.snr_thresh = e.cfg.snr_thresh;
}

// level d = 1 or 3 with the sign of x, terms d*x and d*d of every payload dimension
void Demap::gain_terms(const Entry& e, int64_t& a, uint32_t& b) const {
  a = 0;
  b = 0;
  for (int j = 0; j < p_; j++) {
    if (!is_payload(e.beat.tag.beat_idx * p_ + j)) continue;
    for (int q = 0; q < 2; q++) {
      const Cplx& s = q == 0 ? e.beat.x[j] : e.beat.y[j];
      for (int64_t x : {static_cast<int64_t>(s.re), static_cast<int64_t>(s.im)}) {
        int64_t mag = x < 0 ? -x : x;
        int64_t d = (e.cfg.mod16 && mag <= static_cast<int64_t>(e.cfg.boundary)) ? 1 : 3;
        if (x < 0) d = -d;
        a += d * x;
        b += static_cast<uint32_t>(d * d);
      }
    }
  }
}

LlrBeat Demap::llrs(const Entry& e) const {
  LlrBeat out;
  for (int j = 0; j < p_; j++) {
    int n = e.beat.tag.beat_idx * p_ + j;
    if (is_payload(n)) out.payload |= 1u << j;
    for (int q = 0; q < 2; q++) {
      const Cplx& s = q == 0 ? e.beat.x[j] : e.beat.y[j];
      for (int b = 0; b < 4; b++)
        out.llr[j][q][b] =
            llr_value(metric(b % 2 == 0 ? s.re : s.im, e.cfg.mod16, b, e.cfg.boundary), e.cfg.scale(), nullptr);
    }
  }
  out.mod16 = e.cfg.mod16;
  out.sof = e.beat.tag.sof;
  out.last = e.beat.tag.beat_idx == last_;
  return out;
}

StatusRecord Demap::status(bool cut, const Acc& snap, const DemapIn& in) {
  StatusRecord r;
  sf_count_ = (sf_count_ + 1) & 0xffff;
  r.sf_count = sf_count_;
  r.state = in.state;
  r.framed = snap.framed;
  r.cut = cut;
  r.hdr_matches = snap.hdr;
  r.hdr_miss = snap.framed && snap.hdr < snap.hdr_thresh;
  r.mod16 = snap.mod16;
  r.snr = snr_db(snap.ee, snap.es);
  r.slip_count = slip_count_;
  r.slips = snap.slips;
  r.err_flags = uint32_t(err_buf_) | (uint32_t(err_wd_) << 1) | (uint32_t(snap.sat) << 2) | (snap.repaired << 3);
  r.lock_count = in.lock_count;
  r.lol_count = in.lol_count;
  return r;
}

// -----------------------------------------------------------------------------
// One cycle
// -----------------------------------------------------------------------------
DemapOut Demap::step(const DemapIn& in) {
  DemapOut out;
  uint64_t c = cycle_;

  // status of the superframe that ended in the previous cycle
  if (sts_pending_) {
    out.sts_valid = true;
    out.sts = sts_next_;
    sts_pending_ = false;
  }
  err_buf_ = err_buf_ || in.buf_error;
  err_wd_ = err_wd_ || in.wd_expired;

  // gain: update formed in cycle t + 6 of a LAST beat, accumulators at the end of t + 5
  uint32_t gain_a = gain_a_;
  uint32_t gain_b = gain_b_;
  for (const Entry& e : pipe_) {
    if (e.cycle + 6 == c && e.beat.tag.beat_idx == last_) {
      gain_due_ = true;
      gain_due_cycle_ = c + 2;
      gain_due_value_ = gain_update(gain_, gain_a_, gain_b_, e.cfg.mod16);
    }
    if (e.cycle + 5 == c) {
      int64_t ab;
      uint32_t bb;
      gain_terms(e, ab, bb);
      if (e.beat.tag.sof) {
        gain_a = 0;
        gain_b = 0;
      }
      gain_a = static_cast<uint32_t>(static_cast<int64_t>(gain_a) + ab);
      gain_b = (gain_b + bb) & ((1u << 21) - 1);
    }
  }

  // stage 5: counts and energies
  for (const Entry& e : pipe_) {
    if (e.cycle + 5 != c) continue;
    if (e.beat.tag.sof) acc_ = Acc();
    accumulate(e, acc_, true);
  }
  hist_[c % 8] = acc_;

  // stage 8: framing, or a closing beat ordered in the previous cycle
  bool ended = false;
  bool ended_cut = false;
  bool closing = close_next_;
  if (close_next_) {
    out.llr_valid = true;
    out.llr = LlrBeat();
    out.llr.mod16 = open_mod16_;
    out.llr.cut = true;
    out.llr.last = true;
    close_next_ = false;
    ended = true;
    ended_cut = true;
  }
  while (!pipe_.empty() && pipe_.front().cycle + 8 <= c) {
    Entry e = pipe_.front();
    pipe_.pop_front();
    const Tag& t = e.beat.tag;
    if (e.start) tail_ = false;
    if (t.sof && closing) sof_closing++;
    if (t.sof && open_) {
      out.llr_valid = true;
      out.llr = LlrBeat();
      out.llr.mod16 = open_mod16_;
      out.llr.cut = true;
      out.llr.last = true;
      open_ = false;
      ended = true;
      ended_cut = true;
    } else if (t.sof && t.track && t.framed && !open_ && !closing && !pending_prev_ && !lol_prev_ &&
               state_prev_ == STATE_TRACK) {
      open_ = true;
      open_mod16_ = e.cfg.mod16;
      out.llr_valid = true;
      out.llr = llrs(e);
    } else if (open_) {
      out.llr_valid = true;
      out.llr = llrs(e);
    }
    if (t.beat_idx == last_ && !tail_) {
      open_ = false;
      ended = true;
    }
    if (win_open_ && e.window == win_seq_) {
      accumulate(e, win_, false);
      for (int j = 0; j < p_; j++)
        if (is_payload(t.beat_idx * p_ + j)) win_count_++;
      if (win_count_ >= 1024) {
        out.win_done = true;
        out.win_pass = snr_db(win_.ee, win_.es) >= e.cfg.snr_thresh;
        win_open_ = false;
      }
    }
  }
  out.llr_open = open_;
  if (ended) {
    const Acc& snap = hist_[(c + 5) % 8];
    snr_ = snr_db(snap.ee, snap.es);
    out.sf_closed = true;
    out.hdr_miss = snap.framed && snap.hdr < snap.hdr_thresh;
    out.snr_low = snap.framed && snr_ < snap.snr_thresh;
    if (in.state != 0) {
      sts_pending_ = true;
      sts_next_ = status(ended_cut, hist_[(c + 5) % 8], in);
    }
    err_buf_ = false;
    err_wd_ = false;
  }

  out.snr = snr_;

  // inputs of this cycle
  bool wd_rise = in.wd_expired && !wd_prev_;
  wd_prev_ = in.wd_expired;
  pending_prev_ = in.clear_pending;
  state_prev_ = static_cast<int>(in.state);
  lol_prev_ = in.lol;
  const bool start = in.valid && (in.beat.tag.sof || in.beat.tag.beat_idx != prev_idx_ + 1);
  if (in.valid) prev_idx_ = in.beat.tag.beat_idx;
  if (in.clear) {
    if (open_) {
      close_next_ = true;
      tail_ = true;
    }
    open_ = false;
    pipe_.clear();
    acc_ = Acc();
    have_cfg_ = false;
    sf_count_ = 0;
    slip_count_ = 0;
    win_open_ = false;
  } else {
    if ((wd_rise || in.cma_entry) && open_) {
      close_next_ = true;
      open_ = false;
      tail_ = true;
    }
    if (in.valid) {
      if (!have_cfg_ || in.beat.tag.sof || in.beat.tag.cfg_epoch != epoch_) {
        cfg_ = in.cfg;
        cfg_.boundary = boundary_of(gain_);
      }
      have_cfg_ = true;
      epoch_ = in.beat.tag.cfg_epoch;
      Entry e;
      e.cycle = c;
      e.beat = in.beat;
      e.cfg = cfg_;
      e.window = (win_open_ && in.beat.tag.framed) ? win_seq_ : 0;
      e.start = start;
      pipe_.push_back(e);
    }

    // slip counter, counted as the beat arrives and seen from the next cycle
    if (in.valid && in.beat.slip && slip_count_ < 65535) slip_count_++;
    if (in.state == 0) slip_count_ = 0;

    if (in.snr_win_start && !win_open_) {
      win_open_ = true;
      win_seq_++;
      win_count_ = 0;
      win_ = Acc();
    }
  }

  // gain registers at the end of the cycle; a hold wins and cancels a due update
  if (in.clear || in.state == 0 || in.state == 1) {
    gain_ = GAIN_START;
    gain_a_ = 0;
    gain_b_ = 0;
    gain_due_ = false;
  } else {
    gain_a_ = gain_a;
    gain_b_ = gain_b;
    if (gain_due_ && gain_due_cycle_ == c) {
      gain_ = gain_due_value_;
      gain_due_ = false;
    }
  }
  if (ended && sts_pending_) sts_next_.gain = gain_;
  cycle_++;
  return out;
}

}  // namespace osd_model

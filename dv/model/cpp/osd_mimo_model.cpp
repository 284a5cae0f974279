// =============================================================================
// osd_mimo_model.cpp : cycle model of osd_mimo
// =============================================================================

#include "osd_mimo_model.h"

namespace osd_model {

Mimo::Mimo(int p, int ntaps) : p_(p), ntaps_(ntaps) { reset(); }

void Mimo::reset() {
  for (auto& bank : bank_)
    for (auto& filter : bank)
      for (auto& tap : filter) tap = Cplx();
  active_ = false;
  swap_pending_ = false;
  load_record_ = false;
  read_stage_valid_ = false;
  for (auto& h : history_)
    for (auto& v : h) v = Cplx();
  pipe_.clear();
}

MimoOut Mimo::step(const MimoIn& in) {
  MimoOut out = begin();
  advance(in);
  return out;
}

MimoOut Mimo::begin() {
  MimoOut out;
  uint64_t c = cycle_;
  int h = ntaps_ - 1;

  // bank response, from the registers at the start of the cycle
  out.active = active_;
  out.swap_pending = swap_pending_;
  out.load_ok = !swap_pending_ && !(read_stage_valid_ && read_stage_bank_ == !active_);

  // tap-reading stage and outputs
  for (Entry& e : pipe_) {
    if (e.cycle + 1 == c) {
      const auto& bank = bank_[e.tag.bank ? 1 : 0];
      for (int j = 0; j < p_; j++) {
        int64_t acc[2][2] = {{0, 0}, {0, 0}};
        for (int k = 0; k < ntaps_; k++) {
          const Cplx& xs = e.ext[0][h + 2 * j - k];
          const Cplx& ys = e.ext[1][h + 2 * j - k];
          for (int o = 0; o < 2; o++) {
            const Cplx& hx = bank[2 * o][k];
            const Cplx& hy = bank[2 * o + 1][k];
            acc[o][0] += hx.re * xs.re - hx.im * xs.im + hy.re * ys.re - hy.im * ys.im;
            acc[o][1] += hx.re * xs.im + hx.im * xs.re + hy.re * ys.im + hy.im * ys.re;
          }
        }
        auto scale = [](int64_t a) { return sat((a + 128) >> 8, 12); };
        e.eq.x[j] = Cplx(scale(acc[0][0]), scale(acc[0][1]));
        e.eq.y[j] = Cplx(scale(acc[1][0]), scale(acc[1][1]));
      }
      e.eq.tag = e.tag;
      e.computed = true;

      int j0 = e.tag.beat_idx % (p_ / 2);
      out.win_valid = true;
      out.win.tag = e.tag;
      for (int pick = 0; pick < 2; pick++) {
        int j = pick == 0 ? j0 : j0 + p_ / 2;
        for (int pol = 0; pol < 2; pol++)
          for (int k = 0; k < ntaps_; k++) out.win.win[pick][pol][k] = e.ext[pol][h + 2 * j - k];
      }
    }
    if (e.cycle + 8 == c) {
      out.eq_valid = true;
      out.eq = e.eq;
    }
  }
  while (!pipe_.empty() && pipe_.front().cycle + 8 <= c) pipe_.pop_front();
  held_ = out;
  return out;
}

void Mimo::advance(const MimoIn& in) {
  const MimoOut& out = held_;
  uint64_t c = cycle_;
  int h = ntaps_ - 1;
  if (in.clear) {
    reset();
    cycle_ = c + 1;
    return;
  }

  // bank requests, evaluated from the registers at the start of the cycle
  bool load_taken = in.load && out.load_ok;
  bool swap_taken = in.swap && (load_record_ || load_taken) && !swap_pending_;
  bool accepted = in.valid;

  // accepted beat: window from the history and the beat
  bool next_read_valid = false;
  bool next_read_bank = false;
  if (accepted) {
    Entry e;
    e.cycle = c;
    e.tag = in.beat.tag;
    e.tag.bank = active_;
    for (int pol = 0; pol < 2; pol++) {
      const auto& beat = pol == 0 ? in.beat.x : in.beat.y;
      for (int i = 0; i < h; i++) e.ext[pol][i] = history_[pol][i];
      for (int i = 0; i < 2 * p_; i++) e.ext[pol][h + i] = beat[i];
      for (int i = 0; i < h; i++) history_[pol][i] = e.ext[pol][2 * p_ + i];
    }
    pipe_.push_back(e);
    next_read_valid = true;
    next_read_bank = active_;
  }

  // end of cycle register updates
  if (load_taken) {
    for (int f = 0; f < 4; f++)
      for (int k = 0; k < ntaps_; k++) bank_[active_ ? 0 : 1][f][k] = in.taps[f][k];
    load_record_ = true;
  }
  if (swap_taken) {
    active_ = !active_;
    swap_pending_ = true;
    load_record_ = false;
  } else if (swap_pending_ && accepted) {
    swap_pending_ = false;
  }
  read_stage_valid_ = next_read_valid;
  read_stage_bank_ = next_read_bank;
  cycle_ = c + 1;
}

}  // namespace osd_model

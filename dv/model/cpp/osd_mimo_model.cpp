// =============================================================================
// osd_mimo_model.cpp : cycle model of osd_mimo
// =============================================================================

#include "osd_mimo_model.h"

namespace osd_model {

namespace {

constexpr int ROT_FRAC = 12;
constexpr int ACC_FRAC = 20;
constexpr int ROT_LAT = 2;
constexpr int CPR_LAT = 24;

bool same_beat(const Tag& a, const Tag& b) {
  return a.beat_idx == b.beat_idx && a.framed == b.framed && a.nco_epoch == b.nco_epoch;
}

}  // namespace

Mimo::Mimo(int p, int ntaps) : p_(p), ntaps_(ntaps), centre_(2 * (ntaps / 4)) {
  int lookahead = (15 + p - 1) / p;
  depth_ = 1;
  while (depth_ < lookahead + CPR_LAT + 1) depth_ *= 2;
  reset();
}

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
  rot_reset();
}

// -----------------------------------------------------------------------------
// Input rotator state
// -----------------------------------------------------------------------------
void Mimo::rot_identity() {
  for (int q = 0; q < 2; q++)
    for (int p = 0; p < 2; p++) {
      rot_[q][p] = Cplx(q == p ? int64_t(1) << ROT_FRAC : 0, 0);
      acc_[q][p] = Cplx(q == p ? int64_t(1) << ACC_FRAC : 0, 0);
    }
}

void Mimo::rot_reset() {
  rot_identity();
  copy_ = MimoCfg();
  copy_next_ = MimoCfg();
  copy_taken_ = false;
  last_epoch_ = false;
  for (auto& h : raw_history_)
    for (auto& v : h) v = Cplx();
  rot_pipe_.clear();
  for (Pair& e : pairs_) e = Pair();
  updates_.clear();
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
  for (int q = 0; q < 2; q++)
    for (int p = 0; p < 2; p++) out.rot[q][p] = rot_[q][p];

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
      for (int i = 0; i < 2; i++)
        for (int a = 0; a < ROT_TAPS; a++)
          for (int pol = 0; pol < 2; pol++) eq_raw_[i][a][pol] = e.raw[i][a][pol];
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

  // rotator update stages and the pairing buffer, from the registers at the start of the cycle
  rot_advance(in, out, c);

  // bank requests, evaluated from the registers at the start of the cycle
  bool load_taken = in.load && out.load_ok;
  bool swap_taken = in.swap && (load_record_ || load_taken) && !swap_pending_;

  // accepted beat: rotated samples, raw picks and the control set copy
  if (in.valid) {
    RotBeat rb;
    rb.cycle = c;
    rb.tag = in.beat.tag;
    int j0 = rb.tag.beat_idx % (p_ / 2);
    for (int i = 0; i < 2 * p_; i++) {
      const Cplx x[2] = {in.beat.x[i], in.beat.y[i]};
      for (int q = 0; q < 2; q++) {
        int64_t re = 0;
        int64_t im = 0;
        for (int pol = 0; pol < 2; pol++) {
          re += rot_[q][pol].re * x[pol].re - rot_[q][pol].im * x[pol].im;
          im += rot_[q][pol].re * x[pol].im + rot_[q][pol].im * x[pol].re;
        }
        auto scale = [](int64_t a) { return sat((a + 2048) >> ROT_FRAC, 10); };
        rb.s[q][i] = Cplx(scale(re), scale(im));
      }
    }
    // raw history of C + ROT_SPAN samples, so sample 2j - (C - ROT_SPAN + a) is
    // ext[2j + 2 ROT_SPAN - a]
    int depth = centre_ + ROT_SPAN;
    for (int pol = 0; pol < 2; pol++) {
      const auto& beat = pol == 0 ? in.beat.x : in.beat.y;
      std::array<Cplx, 2 * MAX_P + MAX_NTAPS> ext{};
      for (int i = 0; i < depth; i++) ext[i] = raw_history_[pol][i];
      for (int i = 0; i < 2 * p_; i++) ext[depth + i] = beat[i];
      for (int pick = 0; pick < 2; pick++)
        for (int a = 0; a < ROT_TAPS; a++) rb.raw[pick][a][pol] = ext[2 * (j0 + pick * p_ / 2) + 2 * ROT_SPAN - a];
      for (int i = 0; i < depth; i++) raw_history_[pol][i] = ext[2 * p_ + i];
    }
    if (rb.tag.sof || !copy_taken_ || rb.tag.cfg_epoch != last_epoch_) copy_next_ = in.cfg;
    copy_taken_ = true;
    last_epoch_ = rb.tag.cfg_epoch;
    rot_pipe_.push_back(rb);
  }

  // beat entering the butterfly: window and history from the rotated samples
  bool entered = false;
  bool next_read_valid = false;
  bool next_read_bank = false;
  if (!rot_pipe_.empty() && rot_pipe_.front().cycle + ROT_LAT == c) {
    const RotBeat& rb = rot_pipe_.front();
    Entry e;
    e.cycle = c;
    e.tag = rb.tag;
    e.tag.bank = active_;
    for (int pol = 0; pol < 2; pol++) {
      for (int i = 0; i < h; i++) e.ext[pol][i] = history_[pol][i];
      for (int i = 0; i < 2 * p_; i++) e.ext[pol][h + i] = rb.s[pol][i];
      for (int i = 0; i < h; i++) history_[pol][i] = e.ext[pol][2 * p_ + i];
      for (int pick = 0; pick < 2; pick++)
        for (int a = 0; a < ROT_TAPS; a++) e.raw[pick][a][pol] = rb.raw[pick][a][pol];
    }
    pipe_.push_back(e);
    rot_pipe_.pop_front();
    entered = true;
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
  } else if (swap_pending_ && entered) {
    swap_pending_ = false;
  }
  read_stage_valid_ = next_read_valid;
  read_stage_bank_ = next_read_bank;
  copy_ = copy_next_;
  for (int q = 0; q < 2; q++)
    for (int p = 0; p < 2; p++) rot_[q][p] = rot_next_[q][p];
  if (in.cma_entry) rot_identity();
  cycle_ = c + 1;
}

// -----------------------------------------------------------------------------
// Pairing, error, back-projection, gradient and accumulators
// -----------------------------------------------------------------------------
void Mimo::rot_advance(const MimoIn& in, const MimoOut& out, uint64_t c) {
  // pairing read, before this cycle's write
  if (in.ref_valid) {
    const Pair& e = pairs_[in.ref_tag.beat_idx % depth_];
    bool written = out.eq_valid && out.eq.tag.beat_idx % depth_ == in.ref_tag.beat_idx % depth_;
    if (e.valid && same_beat(e.tag, in.ref_tag) && !written) {
      Update u;
      u.cycle = c;
      for (int i = 0; i < 2; i++)
        for (int o = 0; o < 2; o++) {
          u.err[i][o] = Cplx(in.ref[i][o].re - e.y[i][o].re, in.ref[i][o].im - e.y[i][o].im);
          for (int a = 0; a < ROT_TAPS; a++) u.u[i][a][o] = e.u[i][a][o];
        }
      updates_.push_back(u);
    }
  }

  // pairing write
  if (out.eq_valid) {
    Pair& e = pairs_[out.eq.tag.beat_idx % depth_];
    e.valid = true;
    e.tag = out.eq.tag;
    int j0 = e.tag.beat_idx % (p_ / 2);
    for (int i = 0; i < 2; i++) {
      int j = j0 + i * p_ / 2;
      e.y[i][0] = out.eq.x[j];
      e.y[i][1] = out.eq.y[j];
      for (int a = 0; a < ROT_TAPS; a++)
        for (int pol = 0; pol < 2; pol++) e.u[i][a][pol] = eq_raw_[i][a][pol];
    }
  }

  // R follows the accumulators of the cycle
  for (int q = 0; q < 2; q++)
    for (int p = 0; p < 2; p++)
      rot_next_[q][p] = Cplx(sat((acc_[q][p].re + 128) >> 8, 14), sat((acc_[q][p].im + 128) >> 8, 14));

  // update stages
  bool tracking = in.state == 3 || in.state == 4;
  for (Update& u : updates_) {
    if (u.cycle + 2 == c) {
      // back-projection through taps C - ROT_SPAN to C + ROT_SPAN, then the gradient summed over them
      Cplx eps[ROT_TAPS][2][2];
      const auto& bank = bank_[active_ ? 1 : 0];
      for (int a = 0; a < ROT_TAPS; a++)
        for (int i = 0; i < 2; i++)
          for (int q = 0; q < 2; q++) {
            int64_t re = 0;
            int64_t im = 0;
            for (int o = 0; o < 2; o++) {
              const Cplx& g = bank[2 * o + q][centre_ - ROT_SPAN + a];
              re += g.re * u.err[i][o].re + g.im * u.err[i][o].im;
              im += g.re * u.err[i][o].im - g.im * u.err[i][o].re;
            }
            eps[a][i][q] = Cplx(sat((re + 128) >> 8, 16), sat((im + 128) >> 8, 16));
          }
      for (int q = 0; q < 2; q++)
        for (int p = 0; p < 2; p++) {
          int64_t re = 0;
          int64_t im = 0;
          for (int a = 0; a < ROT_TAPS; a++)
            for (int i = 0; i < 2; i++) {
              re += eps[a][i][q].re * u.u[i][a][p].re + eps[a][i][q].im * u.u[i][a][p].im;
              im += eps[a][i][q].im * u.u[i][a][p].re - eps[a][i][q].re * u.u[i][a][p].im;
            }
          u.grad[q][p] = Cplx(re, im);
        }
    }
    if (u.cycle + 8 == c) u.step = copy_.rot_step;
    if (u.cycle + 9 == c && u.step != 0 && tracking) {
      int k = static_cast<int>(copy_.rot_leak);
      int s = static_cast<int>(u.step);
      for (int q = 0; q < 2; q++)
        for (int p = 0; p < 2; p++) {
          int64_t ident = q == p ? int64_t(1) << ACC_FRAC : 0;
          Cplx& a = acc_[q][p];
          int64_t leak_re = k == 0 ? 0 : (a.re - ident) >> k;
          int64_t leak_im = k == 0 ? 0 : a.im >> k;
          a = Cplx(sat(a.re + (u.grad[q][p].re >> s) - leak_re, 22),
                   sat(a.im + (u.grad[q][p].im >> s) - leak_im, 22));
        }
    }
  }
  while (!updates_.empty() && updates_.front().cycle + 9 <= c) updates_.pop_front();
}

}  // namespace osd_model

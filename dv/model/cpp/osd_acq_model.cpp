// =============================================================================
// osd_acq_model.cpp : header search, estimator and singularity check model
// =============================================================================

#include "osd_acq_model.h"

#include <algorithm>
#include <cmath>

namespace osd_model {

namespace {

constexpr int HDR_LAT = 7;
constexpr int SYNC_THRESH_DELAY = 3;
constexpr int SING_LAT = 9;

int angle(int q) { return ((q & 1) << 1) | (((q >> 1) ^ q) & 1); }

int bitrev(int v, int bits) {
  int r = 0;
  for (int i = 0; i < bits; i++) r |= ((v >> i) & 1) << (bits - 1 - i);
  return r;
}

int log2i(int v) {
  int r = 0;
  while ((1 << r) < v) r++;
  return r;
}

int64_t tw_re(int e) { return static_cast<int64_t>(std::floor(16384.0 * std::cos(2.0 * M_PI * e / 256.0) + 0.5)); }
int64_t tw_im(int e) { return static_cast<int64_t>(std::floor(-16384.0 * std::sin(2.0 * M_PI * e / 256.0) + 0.5)); }

Cplx rnd_add(const Cplx& u, const Cplx& v) { return Cplx((u.re + v.re + 1) >> 1, (u.im + v.im + 1) >> 1); }
Cplx rnd_sub(const Cplx& u, const Cplx& v) { return Cplx((u.re - v.re + 1) >> 1, (u.im - v.im + 1) >> 1); }

Cplx twiddle(const Cplx& u, int e) {
  int64_t tr = tw_re(e & 255), ti = tw_im(e & 255);
  return Cplx(sat((u.re * tr - u.im * ti + (1 << 13)) >> 14, 16), sat((u.re * ti + u.im * tr + (1 << 13)) >> 14, 16));
}

// radix-2 decimation in frequency, in place; tw_scale is the twiddle step
// of stage 0 per m in units of 2 pi / 256
void dif(std::vector<Cplx>& a, int tw_scale) {
  int n = static_cast<int>(a.size());
  int stages = log2i(n);
  for (int s = 0; s < stages; s++) {
    int l = n >> (s + 1);
    for (int blk = 0; blk < n; blk += 2 * l)
      for (int m = 0; m < l; m++) {
        Cplx u = a[blk + m], v = a[blk + m + l];
        a[blk + m] = rnd_add(u, v);
        a[blk + m + l] = twiddle(rnd_sub(u, v), ((m << s) * tw_scale) % 256);
      }
  }
}

std::vector<Cplx> fft256(const std::vector<Cplx>& x, int p) {
  int n1 = 256 / p;
  std::vector<std::vector<Cplx>> col(p, std::vector<Cplx>(n1));
  for (int c = 0; c < n1; c++)
    for (int i = 0; i < p; i++) col[i][c] = x[c * p + i];
  // columns, then the twiddle between column and row transforms
  std::vector<std::vector<Cplx>> bins(p, std::vector<Cplx>(n1));
  for (int i = 0; i < p; i++) {
    dif(col[i], p);
    for (int o = 0; o < n1; o++) {
      int k1 = bitrev(o, log2i(n1));
      bins[i][k1] = twiddle(col[i][o], (i * k1) % 256);
    }
  }
  // rows
  std::vector<Cplx> out(256);
  for (int k1 = 0; k1 < n1; k1++) {
    std::vector<Cplx> row(p);
    for (int i = 0; i < p; i++) row[i] = bins[i][k1];
    dif(row, n1);
    for (int i = 0; i < p; i++) out[k1 + n1 * bitrev(i, log2i(p))] = row[i];
  }
  return out;
}

}  // namespace

// -----------------------------------------------------------------------------
// Estimator arithmetic
// -----------------------------------------------------------------------------
FoeResult foe_estimate(const std::vector<Cplx>& symbols, int p, uint32_t foe_thresh) {
  std::vector<Cplx> x4(symbols.size());
  for (size_t n = 0; n < symbols.size(); n++) {
    int64_t a = symbols[n].re, b = symbols[n].im;
    int64_t sr = sat((a * a - b * b + (1 << 7)) >> 8, 16);
    int64_t si = sat((a * b + (1 << 6)) >> 7, 16);
    x4[n] = Cplx(sat((sr * sr - si * si + (1 << 6)) >> 7, 16), sat((sr * si + (1 << 5)) >> 6, 16));
  }
  std::array<int64_t, 256> acc{};
  for (int f = 0; f < 8; f++) {
    std::vector<Cplx> block(x4.begin() + 256 * f, x4.begin() + 256 * f + 256);
    std::vector<Cplx> bins = fft256(block, p);
    for (int k = 0; k < 256; k++) acc[k] += (bins[k].re * bins[k].re + bins[k].im * bins[k].im) >> 4;
  }
  int64_t sum = 0;
  int kp = 0;
  for (int k = 0; k < 256; k++) {
    sum += acc[k];
    if (acc[k] > acc[kp]) kp = k;
  }
  FoeResult r;
  r.ok = acc[kp] * 256 >= int64_t(foe_thresh) * (sum / 256);
  int64_t am = acc[(kp + 255) % 256], ap = acc[(kp + 1) % 256];
  int64_t num = ap - am;
  int64_t den = 2 * acc[kp] - am - ap;
  int64_t q = den > 0 ? (std::llabs(num) * 256) / den : 0;
  int64_t kk = kp < 128 ? kp : kp - 256;
  int64_t sign = num > 0 ? 1 : (num < 0 ? -1 : 0);
  r.freq = static_cast<uint32_t>(static_cast<uint64_t>(kk * (int64_t(1) << 21) + sign * q * (int64_t(1) << 12)));
  r.at_edge = kp >= 127 && kp <= 129;
  return r;
}

// -----------------------------------------------------------------------------
// Singularity check arithmetic
// -----------------------------------------------------------------------------
bool sing_test(const std::array<Cplx, 4>& dc, uint32_t sing_thresh) {
  int sh = 0;
  for (; sh < 11; sh++) {
    bool fits = true;
    for (const Cplx& v : dc) {
      int64_t r = v.re >> sh, i = v.im >> sh;
      if (r < -64 || r > 63 || i < -64 || i > 63) fits = false;
    }
    if (fits) break;
  }
  Cplx v[4];
  for (int f = 0; f < 4; f++) v[f] = Cplx(dc[f].re >> sh, dc[f].im >> sh);
  const Cplx &xx = v[0], &xy = v[1], &yx = v[2], &yy = v[3];
  int64_t det_re = (xx.re * yy.re - xx.im * yy.im) - (xy.re * yx.re - xy.im * yx.im);
  int64_t det_im = (xx.re * yy.im + xx.im * yy.re) - (xy.re * yx.im + xy.im * yx.re);
  int64_t nx = xx.re * xx.re + xx.im * xx.im + xy.re * xy.re + xy.im * xy.im;
  int64_t ny = yx.re * yx.re + yx.im * yx.im + yy.re * yy.re + yy.im * yy.im;
  __int128 lhs = static_cast<__int128>(det_re * det_re + det_im * det_im) << 16;
  __int128 rhs = static_cast<__int128>(sing_thresh) * nx * ny;
  return lhs < rhs;
}

Acq::Acq(int nsc, int p) : nsc_(nsc), p_(p) { reset(); }

void Acq::reset() {
  cycle_ = 0;
  hdr_.fill(Hdr{});
  checks_.clear();
  pending_.fill(false);
  marked_.fill(false);
  queue_.clear();
  ptr_ = 0;
  busy_ = false;
  have_rsp_ = false;
  samples_.clear();
  syncs = shifts = misses = services = responses = checks = 0;
  marks_reported = marks_flushed = hold_drops = 0;
}

// -----------------------------------------------------------------------------
// Header search evaluation of the window, false when no hypothesis holds
// -----------------------------------------------------------------------------
bool Acq::evaluate(int c, int beat_idx, int thresh, Eval& ev) {
  Hdr& h = hdr_[c];
  // pass[o][H][j] = rotation or -1, score[o][H][j]
  int rot[2][2][MAX_P + 2];
  int score[2][2][MAX_P + 2];
  for (int o = 0; o < 2; o++)
    for (int hh = 0; hh < 2; hh++)
      for (int j = 0; j <= p_ + 1; j++) {
        int n[4] = {0, 0, 0, 0};
        const uint8_t* hdr = hh == 0 ? HDR_X : HDR_Y;
        for (int m = 0; m < 64; m++) n[(h.win[o][j + m] - angle(hdr[m]) + 4) & 3]++;
        rot[o][hh][j] = -1;
        score[o][hh][j] = 0;
        for (int r = 0; r < 4; r++)
          if (n[r] >= thresh) {
            rot[o][hh][j] = r;
            score[o][hh][j] = n[r];
          }
      }
  const int es[3] = {0, -1, 1};
  int best = -1, bk = 0, bs = 0, be = 0;
  for (int ei = 0; ei < 3; ei++)
    for (int k = 0; k < p_; k++)
      for (int s = 0; s < 2; s++) {
        int e = es[ei];
        int jx = 1 + k, jy = 1 + k + e;
        if (rot[s][0][jx] < 0 || rot[1 - s][1][jy] < 0) continue;
        int sc = score[s][0][jx] + score[1 - s][1][jy];
        if (sc > best) {
          best = sc;
          bk = k;
          bs = s;
          be = e;
        }
      }
  if (best < 0) return false;
  int beats = SF_SYMBOLS / p_;
  if (be == 0) {
    ev.sync = true;
    ev.sync_out.valid = true;
    ev.sync_out.beat_idx = ((beat_idx - 64 / p_) % beats + beats) % beats;
    ev.sync_out.offset = bk;
    ev.sync_out.swap = bs != 0;
    ev.sync_out.quad_x = rot[bs][0][1 + bk];
    ev.sync_out.quad_y = rot[1 - bs][1][1 + bk];
  } else {
    ev.sync = false;
    ev.shift = be > 0 ? (1 << bs) : (1 << (1 - bs));
  }
  return true;
}

// -----------------------------------------------------------------------------
// Header search lane of one context
// -----------------------------------------------------------------------------
void Acq::hdr_step(int c, const AcqCtxIn& in, AcqOut& out) {
  Hdr& h = hdr_[c];
  const uint64_t t = cycle_;
  const int miss_period = SF_SYMBOLS / p_ + 64 / p_ + 1;
  const size_t wl = 65 + p_;
  bool kill = in.ctl.clear || in.ctl.cma_entry;
  bool hold = in.ctl.search_hold;
  bool restart = in.ctl.state == LOCK_SYNC && (h.prev_state != LOCK_SYNC || h.prev_kill || (h.prev_hold && !hold));
  h.prev_state = in.ctl.state;
  h.prev_kill = kill;
  h.prev_hold = hold;

  // registered outputs
  bool reported = false;
  while (!h.evals.empty() && h.evals.front().out_cycle <= t) {
    Eval e = h.evals.front();
    h.evals.pop_front();
    if (e.out_cycle != t) continue;
    reported = true;
    if (e.sync) {
      out.sync[c] = e.sync_out;
      h.synced = true;
      syncs++;
    } else {
      out.hdr_shift[c] = e.shift;
      shifts++;
    }
  }
  while (!h.marks.empty() && h.marks.front() <= t) {
    uint64_t due = h.marks.front();
    h.marks.pop_front();
    if (due == t && !reported) {
      out.hdr_sf_miss[c] = true;
      misses++;
    } else if (due == t) {
      marks_reported++;
    }
  }

  // an epoch step before the sync starts the search again
  bool epoch_step = in.ctl.state == LOCK_SYNC && !h.synced && in.nco_epoch != h.prev_epoch;
  h.prev_epoch = in.nco_epoch;
  if (restart || epoch_step) {
    h.synced = false;
    h.win[0].clear();
    h.win[1].clear();
    h.beats = 0;
    h.miss_count = 0;
    h.evals.clear();
    h.later.clear();
  }
  bool searching = in.ctl.state == LOCK_SYNC && !kill && !h.synced && !hold;
  if (hold) hold_drops += h.evals.size();
  if (!searching || restart || epoch_step) {
    marks_flushed += h.marks.size();
    h.marks.clear();
  }
  if (!searching) {
    h.evals.clear();
    h.later.clear();
  }

  // The threshold register is read three cycles after the beat, so the
  // window of that beat waits for it.
  while (!h.later.empty() && h.later.front().due <= t) {
    Later l = std::move(h.later.front());
    h.later.pop_front();
    if (l.due != t) continue;
    std::swap(h.win[0], l.win[0]);
    std::swap(h.win[1], l.win[1]);
    Eval e;
    e.out_cycle = t - SYNC_THRESH_DELAY + HDR_LAT;
    if (evaluate(c, l.beat_idx, static_cast<int>(in.sync_thresh), e)) h.evals.push_back(e);
    std::swap(h.win[0], l.win[0]);
    std::swap(h.win[1], l.win[1]);
  }

  if (reported) {
    h.miss_count = 0;
    marks_reported += h.marks.size();
    h.marks.clear();
  }
  bool current = in.cpr_nco_epoch == in.nco_epoch;
  if (searching && in.cpr_valid && current) {
    for (int j = 0; j < p_; j++) {
      h.win[0].push_back(angle(in.quad_x[j]));
      h.win[1].push_back(angle(in.quad_y[j]));
    }
    while (h.win[0].size() > wl) h.win[0].pop_front();
    while (h.win[1].size() > wl) h.win[1].pop_front();
    h.beats++;

    // A report holds back no beat of a search that restarts in its cycle.
    bool skip = reported && !restart && !epoch_step;
    // the pulse waits for the evaluation of the period's last beat
    if (!skip && ++h.miss_count == miss_period) {
      h.miss_count = 0;
      h.marks.push_back(t + HDR_LAT);
    }
    if (h.beats >= 64 / p_ + 2) {
      Later l;
      l.due = t + SYNC_THRESH_DELAY;
      l.beat_idx = in.cpr_beat_idx;
      l.win[0] = h.win[0];
      l.win[1] = h.win[1];
      h.later.push_back(std::move(l));
    }
  }
}

// -----------------------------------------------------------------------------
// One cycle
// -----------------------------------------------------------------------------
AcqOut Acq::step(const AcqIn& in) {
  const uint64_t t = cycle_;
  AcqOut out;

  for (int c = 0; c < nsc_; c++) hdr_step(c, in.ctx[c], out);

  // singularity checks
  for (auto it = checks_.begin(); it != checks_.end();) {
    if (it->out_cycle == t) {
      out.sing_done[it->ctx] = true;
      out.sing_flag[it->ctx] = it->flag;
      it = checks_.erase(it);
    } else {
      ++it;
    }
  }
  for (int c = 0; c < nsc_; c++) {
    const AcqCtxIn& ci = in.ctx[c];
    if (ci.ctl.clear)
      checks_.erase(std::remove_if(checks_.begin(), checks_.end(), [c](const Check& k) { return k.ctx == c; }),
                    checks_.end());
    else if (ci.sing_check) {
      checks_.push_back(Check{t + SING_LAT, c, sing_test(ci.dc, in.glb.sing_thresh)});
      checks++;
    }
  }

  // estimator response register
  if (have_rsp_ && t == ready_) {
    out.foe_rsp = rsp_;
    have_rsp_ = false;
    marked_[rsp_.ctx] = true;
    responses++;
  }

  bool kill[MAX_NSC];
  for (int c = 0; c < nsc_; c++) {
    const AcqCtxIn& ci = in.ctx[c];
    kill[c] = ci.ctl.clear || ci.ctl.cma_entry || (ci.ctl.state != LOCK_CMA && ci.ctl.state != LOCK_FOE) || !ci.foe_req;
  }
  bool was_busy = busy_;
  int was_served = served_;

  // service
  if (busy_) {
    int c = served_;
    uint32_t limit = std::max<uint32_t>(in.glb.foe_limit, 1);
    uint64_t number = t - start_ + 1;
    const int need = 2048 / p_;
    if (kill[c]) {
      busy_ = false;
    } else {
      if (in.ctx[c].eq_valid && taken_ < need) {
        for (int j = 0; j < p_; j++) samples_.push_back(in.ctx[c].eq_x[j]);
        if (++taken_ == need) {
          FoeResult r = foe_estimate(samples_, p_, in.glb.foe_thresh);
          rsp_.valid = true;
          rsp_.ctx = c;
          rsp_.ok = r.ok;
          rsp_.at_edge = r.at_edge;
          rsp_.freq = r.freq;
          ready_ = t + 256 / p_ + 52;
        }
      }
      // a ready result wins over a limit lowered under the service
      if (taken_ == need && t + 1 == ready_) {
        busy_ = false;
        have_rsp_ = true;
      } else if (number >= limit) {
        busy_ = false;
        have_rsp_ = true;
        rsp_ = FoeRsp{};
        rsp_.valid = true;
        rsp_.ctx = c;
        ready_ = t + 1;
      }
    }
  }

  // kills
  std::deque<int> before = queue_;
  for (int c = 0; c < nsc_; c++)
    if (kill[c]) {
      pending_[c] = false;
      marked_[c] = false;
      queue_.erase(std::remove(queue_.begin(), queue_.end(), c), queue_.end());
    }

  // grant from the contexts pending before the cycle, arrival order
  if (!busy_) {
    int pick = -1;
    for (int c : before)
      if (!kill[c]) {
        pick = c;
        break;
      }
    if (pick >= 0) {
      queue_.erase(std::remove(queue_.begin(), queue_.end(), pick), queue_.end());
      pending_[pick] = false;
      busy_ = true;
      served_ = pick;
      start_ = t + 1;
      taken_ = 0;
      samples_.clear();
      ptr_ = (pick + 1) % nsc_;
      services++;
    }
  }

  // arrivals, same-cycle arrivals in round-robin order from the pointer
  for (int i = 0; i < nsc_; i++) {
    int c = (ptr_ + i) % nsc_;
    bool serving = was_busy && was_served == c;
    if (!kill[c] && !pending_[c] && !serving && !(busy_ && served_ == c) && !marked_[c] && in.ctx[c].foe_req) {
      pending_[c] = true;
      queue_.push_back(c);
    }
  }

  cycle_++;
  return out;
}

}  // namespace osd_model

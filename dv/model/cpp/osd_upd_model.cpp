// =============================================================================
// osd_upd_model.cpp : shared tap-update engine model
// =============================================================================

#include "osd_upd_model.h"

#include <algorithm>
#include <cmath>

namespace osd_model {

namespace {

constexpr int64_t RC_QPSK = 294912;
constexpr int64_t RC_16 = 216269;
constexpr int64_t RR_1 = 32768;
constexpr int64_t RR_2 = 163840;
constexpr int64_t RR_3 = 294912;
constexpr int64_t TR_12 = 85788;
constexpr int64_t TR_23 = 224595;

int64_t asr(int64_t v, int s) { return v >> s; }

int cos_table(int i) { return static_cast<int>(std::floor(16384.0 * std::cos(2.0 * M_PI * i / 256.0) + 0.5)); }
int sin_table(int i) { return static_cast<int>(std::floor(16384.0 * std::sin(2.0 * M_PI * i / 256.0) + 0.5)); }

int64_t neg24(int64_t v) { return sat(-v, 24); }

}  // namespace

Upd::Upd(int nsc, int p, int ntaps, int slot_cycles, int lead)
    : nsc_(nsc), p_(p), n_(ntaps), sc_(slot_cycles), lead_(lead) {
  ns_ = n_ <= 4 ? 1 : (n_ <= 16 ? 2 : 3);
  centre_ = 2 * (n_ / 4);
  middle_ = 64 * ((n_ - 1) / 2 - centre_);
  lat_ = 12 + ns_;
  reset();
}

void Upd::reset() {
  cycle_ = 0;
  slot_count_ = -1;
  cap_on_ = false;
  cap_left_ = 0;
  serve_on_ = false;
  serve_i_ = 0;
  buffers_.clear();
  flights_.clear();
  posts_.clear();
  rotations_.clear();
  pulses_.clear();
  ctx_.fill(Ctx{});
  issued = landed = loads = commands = 0;
}

// -----------------------------------------------------------------------------
// One update: outputs, errors, gradient and energy from the taps of cycle t
// -----------------------------------------------------------------------------
void Upd::issue(int c, const Entry& e, int mode, bool mod16, int step, uint64_t t) {
  const TapSet& h = ctx_[c].h;
  Cplx err[2][2];
  int64_t energy = 0;
  for (int q = 0; q < 2; q++) {
    for (int o = 0; o < 2; o++) {
      int64_t sre = 0, sim = 0;
      for (int pol = 0; pol < 2; pol++) {
        const TapRow& row = h[2 * o + pol];
        for (int k = 0; k < n_; k++) {
          int64_t gre = asr(row[k].re, 8), gim = asr(row[k].im, 8);
          const Cplx& x = e.win[q][pol][k];
          sre += gre * x.re - gim * x.im;
          sim += gre * x.im + gim * x.re;
        }
      }
      Cplx y(sat(asr(sre, 8), 16), sat(asr(sim, 8), 16));
      Cplx ev;
      if (mode == MODE_DD) {
        ev = Cplx(sat(16 * e.ref[q][o].re - y.re, 16), sat(16 * e.ref[q][o].im - y.im, 16));
        energy += ev.re * ev.re + ev.im * ev.im;
      } else {
        int64_t pw = asr(y.re * y.re + y.im * y.im, 8);
        int64_t r;
        if (mode == MODE_CMA) r = mod16 ? RC_16 : RC_QPSK;
        else r = pw < TR_12 ? RR_1 : (pw < TR_23 ? RR_2 : RR_3);
        int64_t d = sat(asr(r - pw, 5), 16);
        ev = Cplx(sat(asr(y.re * d, 13), 16), sat(asr(y.im * d, 13), 16));
        // CMA and RDE energy from the radius distance
        energy += d * d;
      }
      err[q][o] = ev;
    }
  }
  Flight f;
  f.land = t + lat_;
  f.ctx = c;
  f.energy = std::min<int64_t>(asr(energy, 12), (int64_t(1) << 24) - 1);
  for (int fl = 0; fl < 4; fl++) {
    int o = fl / 2, pol = fl % 2;
    for (int k = 0; k < n_; k++) {
      int64_t gre = 0, gim = 0;
      for (int q = 0; q < 2; q++) {
        const Cplx& ev = err[q][o];
        const Cplx& x = e.win[q][pol][k];
        // e * conj(x)
        gre += ev.re * x.re + ev.im * x.im;
        gim += ev.im * x.re - ev.re * x.im;
      }
      if (step > 0) {
        gre = asr(gre + (int64_t(1) << (step - 1)), step);
        gim = asr(gim + (int64_t(1) << (step - 1)), step);
      }
      f.inc[fl][k] = Cplx(sat(gre, 24), sat(gim, 24));
    }
  }
  flights_.push_back(f);
  issued++;
}

// -----------------------------------------------------------------------------
// Post-slot sums and centroid of the rounded taps
// -----------------------------------------------------------------------------
void Upd::finish_report(Post& post, Report& r) {
  int64_t as = 0, m = 0;
  for (int f = 0; f < 4; f++) {
    int64_t dre = 0, dim = 0;
    for (int k = 0; k < n_; k++) {
      dre += post.rounded[f][k].re;
      dim += post.rounded[f][k].im;
    }
    r.dc[f] = Cplx(sext(static_cast<uint64_t>(dre), 18), sext(static_cast<uint64_t>(dim), 18));
  }
  for (int k = 0; k < n_; k++) {
    int64_t a = 0;
    for (int f = 0; f < 4; f++) a += post.rounded[f][k].re * post.rounded[f][k].re + post.rounded[f][k].im * post.rounded[f][k].im;
    as += a;
    m += (k - centre_) * a;
  }
  int64_t q = 0;
  if (as != 0) q = (std::llabs(m) * 64) / as;
  r.centroid = as == 0 ? 0 : static_cast<int32_t>(m < 0 ? -q : q);
  r.energy = post.energy;
  r.updates = post.updates & 0xff;

  r.spread = spread_of(post.rounded, n_);
}

// Spread flag per row: 4 MX < 3 ES on the squares of the centroid
uint32_t Upd::spread_of(const TapSet& taps, int ntaps) {
  uint32_t spread = 0;
  for (int row = 0; row < 2; row++) {
    int64_t most = 0;
    int64_t total = 0;
    for (int k = 0; k < ntaps; k++) {
      int64_t e = 0;
      for (int f = 2 * row; f < 2 * row + 2; f++) e += taps[f][k].re * taps[f][k].re + taps[f][k].im * taps[f][k].im;
      most = std::max(most, e);
      total += e;
    }
    if (4 * most < 3 * total) spread |= 1u << row;
  }
  return spread;
}

void Upd::clear_ctx(int c) {
  Ctx& x = ctx_[c];
  x.h = TapSet{};
  x.epoch = 0;
  x.word = 0;
  x.energy = 0;
  x.landed = 0;
  x.pend = PendingCmd{};
  x.report = Report{};
  x.freq_exec.clear();
  x.stale = false;
  x.armed = false;
  x.bank_sel = false;
  for (auto it = buffers_.begin(); it != buffers_.end();)
    it = it->second.ctx == c ? buffers_.erase(it) : std::next(it);
  flights_.erase(std::remove_if(flights_.begin(), flights_.end(), [c](const Flight& f) { return f.ctx == c; }),
                 flights_.end());
  posts_.erase(std::remove_if(posts_.begin(), posts_.end(), [c](const Post& p) { return p.ctx == c; }), posts_.end());
  rotations_.erase(
      std::remove_if(rotations_.begin(), rotations_.end(), [c](const Rotation& r) { return r.ctx == c; }),
      rotations_.end());
  uint64_t t = cycle_;
  pulses_.erase(std::remove_if(pulses_.begin(), pulses_.end(),
                               [c, t](const Pulse& p) { return p.ctx == c && p.cycle > t; }),
                pulses_.end());
}

// -----------------------------------------------------------------------------
// One cycle
// -----------------------------------------------------------------------------
UpdOut Upd::step(const UpdIn& in) {
  const uint64_t t = cycle_;
  UpdOut out;

  // reports due in this cycle
  for (Post& post : posts_)
    if (post.p0 + 17 + ns_ == t) {
      finish_report(post, ctx_[post.ctx].report);
      out.ctx[post.ctx].slot_done = true;
      out.ctx[post.ctx].cent_valid = true;
    }

  // registered outputs
  for (int c = 0; c < nsc_; c++) {
    UpdCtxOut& o = out.ctx[c];
    const Ctx& x = ctx_[c];
    o.taps = x.bank;
    o.err_energy = x.report.energy;
    o.updates = x.report.updates;
    o.spread = x.report.spread;
    o.dc = x.report.dc;
    o.centroid = x.report.centroid;
  }
  for (const Pulse& p : pulses_) {
    if (p.cycle != t) continue;
    out.ctx[p.ctx].cmd_done = true;
    if (p.kind == 1) {
      out.ctx[p.ctx].nco_wr = true;
      out.ctx[p.ctx].nco_word = p.word;
      out.ctx[p.ctx].freq_done = true;
    }
  }
  pulses_.erase(std::remove_if(pulses_.begin(), pulses_.end(), [t](const Pulse& p) { return p.cycle <= t; }),
                pulses_.end());

  // bank load and swap
  for (Post& post : posts_) {
    int c = post.ctx;
    if (post.p0 + 1 == t && in.ctx[c].load_ok && !in.ctx[c].ctl.clear) {
      out.ctx[c].load = true;
      post.load_made = true;
      loads++;
    }
    if (post.p0 + 2 == t && post.load_made) out.ctx[c].swap = true;
  }

  // taps visible in this cycle
  std::array<TapSet, MAX_NSC> visible;
  for (int c = 0; c < nsc_; c++) visible[c] = ctx_[c].h;

  // slot start: capture, service and commands
  bool cmd_exec[MAX_NSC] = {false, false, false, false};
  const SchedOut& s = in.sched;
  if (s.slot_start) {
    slot_count_++;
    if (serve_on_) buffers_.erase(serve_slot_);
    serve_on_ = false;
    cap_on_ = false;
    if (s.next_valid) {
      cap_on_ = true;
      cap_left_ = sc_;
      cap_slot_ = slot_count_ + lead_;
      buffers_[cap_slot_] = Buffer{s.next_ctx, {}};
    }
    if (s.now_valid) {
      int c = s.now_ctx;
      serve_on_ = true;
      serve_i_ = 0;
      serve_ctx_ = c;
      serve_slot_ = slot_count_;
      serve_cmd_ = false;
      const PendingCmd& pc = ctx_[c].pend;
      bool any = pc.init || pc.orth || pc.apply_freq || pc.shift_row != 0;
      bool recent = false;
      for (uint64_t e : ctx_[c].freq_exec)
        if (e + 4 >= t && e < t) recent = true;
      if (any && !in.ctx[c].ctl.clear && !recent) {
        cmd_exec[c] = true;
        serve_cmd_ = true;
      }
      if (!in.ctx[c].ctl.clear) {
        Post post;
        post.ctx = c;
        post.p0 = t + sc_ + lat_;
        posts_.push_back(post);
      }
    } else {
      buffers_.erase(slot_count_);
    }
  }

  // tap changes of this cycle: a command or the write of a rotation
  bool changed[MAX_NSC] = {false, false, false, false};
  for (int c = 0; c < nsc_; c++) changed[c] = cmd_exec[c];
  for (const Rotation& r : rotations_)
    if (r.exec + 4 == t) changed[r.ctx] = true;

  // issue from the served buffer
  if (serve_on_ && serve_i_ < sc_) {
    int i = serve_i_++;
    int c = serve_ctx_;
    auto it = buffers_.find(serve_slot_);
    const UpdCtxIn& ci = in.ctx[c];
    if (it != buffers_.end() && it->second.ctx == c && i < static_cast<int>(it->second.entries.size())) {
      const Entry& e = it->second.entries[i];
      if (e.paired && e.nco_epoch == ctx_[c].epoch && ci.ctl.mode != MODE_IDLE && !ci.ctl.clear &&
          (ci.ctl.mode != MODE_DD || e.current) && (i > 0 || !serve_cmd_)) {
        int step = ci.ctl.mode == MODE_RDE ? ci.cfg.step_rde
                   : ci.ctl.mode == MODE_CMA ? (ci.cfg.mod16 ? ci.cfg.step_cma_16qam : ci.cfg.step_cma)
                                             : (ci.cfg.mod16 ? ci.cfg.step_dd_16qam : ci.cfg.step_dd);
        issue(c, e, ci.ctl.mode, ci.cfg.mod16, step, t);
      }
    }
  }

  // pairing, with the entry counts at the start of the cycle
  const int beats = SF_SYMBOLS / p_;
  for (int c = 0; c < nsc_; c++) {
    const UpdCtxIn& ci = in.ctx[c];
    if (ci.ctl.clear || !ci.ref_valid) continue;
    for (auto& kv : buffers_) {
      Buffer& b = kv.second;
      if (b.ctx != c || b.entries.empty()) continue;
      int i = ((ci.ref_tag.beat_idx - b.entries[0].beat_idx) % beats + beats) % beats;
      if (i >= static_cast<int>(b.entries.size())) continue;
      Entry& e = b.entries[i];
      if (e.beat_idx != ci.ref_tag.beat_idx || e.nco_epoch != ci.ref_tag.nco_epoch ||
          e.framed != ci.ref_tag.framed)
        continue;
      e.paired = true;
      for (int q = 0; q < 2; q++)
        for (int o = 0; o < 2; o++) e.ref[q][o] = ci.ref[q][o];
    }
  }

  // capture for the slot LEAD ahead
  if (cap_on_ && cap_left_ > 0) {
    cap_left_--;
    auto it = buffers_.find(cap_slot_);
    if (it == buffers_.end()) {
      cap_on_ = false;
    } else {
      int d = it->second.ctx;
      const UpdCtxIn& di = in.ctx[d];
      if (di.ctl.clear) {
        cap_on_ = false;
      } else if (di.win_valid) {
        Entry e;
        e.beat_idx = di.win_tag.beat_idx;
        e.nco_epoch = di.win_tag.nco_epoch;
        e.framed = di.win_tag.framed;
        const Ctx& x = ctx_[d];
        e.current = !changed[d] && (!x.stale || (x.armed && di.win_tag.bank == x.bank_sel));
        for (int q = 0; q < 2; q++)
          for (int pol = 0; pol < 2; pol++)
            for (int k = 0; k < n_; k++) e.win[q][pol][k] = di.win[q][pol][k];
        it->second.entries.push_back(e);
      }
    }
  }

  // post-slot rounding at P0, before this cycle's landings
  for (Post& post : posts_) {
    if (post.p0 != t) continue;
    Ctx& x = ctx_[post.ctx];
    for (int f = 0; f < 4; f++)
      for (int k = 0; k < n_; k++) {
        const Cplx& h = visible[post.ctx][f][k];
        post.rounded[f][k] = Cplx(sat(asr(h.re + 2048, 12), 12), sat(asr(h.im + 2048, 12), 12));
      }
    post.energy = static_cast<uint32_t>(x.energy);
    post.updates = x.landed;
    x.landed = 0;
    x.bank = post.rounded;
  }

  // commands
  for (int c = 0; c < nsc_; c++) {
    if (!cmd_exec[c]) continue;
    Ctx& x = ctx_[c];
    commands++;
    flights_.erase(std::remove_if(flights_.begin(), flights_.end(),
                                  [c, t](const Flight& f) { return f.ctx == c && f.land >= t; }),
                   flights_.end());
    TapSet& h = x.h;
    if (x.pend.init) {
      // the spike sits one tap later when the lane holds odd samples on symbol centres
      int spike = centre_ + (in.ctx[c].ted_parity ? 1 : 0);
      h = TapSet{};
      h[0][spike] = Cplx(0x400000, 0);
      h[3][spike] = Cplx(0x400000, 0);
    }
    if (x.pend.orth) {
      // mirror about the centre tap, zero where 2C - k leaves the row
      TapSet g = h;
      for (int k = 0; k < n_; k++) {
        int m = 2 * centre_ - k;
        if (m < 0 || m >= n_) {
          h[2][k] = Cplx();
          h[3][k] = Cplx();
          continue;
        }
        const Cplx& a = g[1][m];
        const Cplx& b = g[0][m];
        h[2][k] = Cplx(neg24(a.re), a.im);
        h[3][k] = Cplx(b.re, neg24(b.im));
      }
    }
    // The named rows are early. With the held centroid after the middle of
    // the span, the late row is advanced instead of the early one delayed.
    uint32_t rows = x.pend.shift_row & 3;
    bool advance = x.report.centroid > middle_;
    if (advance && (rows == 1 || rows == 2)) rows ^= 3;
    for (int row = 0; row < 2; row++) {
      if (!((rows >> row) & 1)) continue;
      for (int f = 2 * row; f < 2 * row + 2; f++) {
        if (advance) {
          for (int k = 0; k + 2 < n_; k++) h[f][k] = h[f][k + 2];
          h[f][n_ - 2] = h[f][n_ - 1] = Cplx();
        } else {
          for (int k = n_ - 1; k >= 2; k--) h[f][k] = h[f][k - 2];
          h[f][0] = h[f][1] = Cplx();
        }
      }
    }
    if (x.pend.apply_freq) {
      uint32_t dw = ((x.pend.freq - x.word) >> 16) & 0xffff;
      x.word = x.pend.freq;
      x.epoch = (x.epoch + 1) & 7;
      x.freq_exec.push_back(t);
      Rotation r;
      r.ctx = c;
      r.exec = t;
      r.dw = dw;
      r.word = x.pend.freq;
      rotations_.push_back(r);
      pulses_.push_back(Pulse{t + 5, c, 1, x.pend.freq});
    } else {
      pulses_.push_back(Pulse{t + 1, c, 0, 0});
    }
    x.pend = PendingCmd{};
  }
  for (int c = 0; c < nsc_; c++) {
    auto& fe = ctx_[c].freq_exec;
    fe.erase(std::remove_if(fe.begin(), fe.end(), [t](uint64_t e) { return e + 4 < t; }), fe.end());
  }

  // landing updates
  for (auto it = flights_.begin(); it != flights_.end();) {
    if (it->land != t) {
      ++it;
      continue;
    }
    Ctx& x = ctx_[it->ctx];
    for (int f = 0; f < 4; f++)
      for (int k = 0; k < n_; k++) {
        x.h[f][k].re = sat(x.h[f][k].re + it->inc[f][k].re, 24);
        x.h[f][k].im = sat(x.h[f][k].im + it->inc[f][k].im, 24);
      }
    int64_t diff = it->energy - x.energy;
    x.energy = x.energy + asr(diff, 6);
    x.landed++;
    landed++;
    it = flights_.erase(it);
  }

  // tap rotation of apply-frequency
  for (Rotation& r : rotations_) {
    if (r.exec + 3 == t) {
      for (int f = 0; f < 4; f++)
        for (int k = 0; k < n_; k++)
          r.g[f][k] = Cplx(asr(visible[r.ctx][f][k].re, 8), asr(visible[r.ctx][f][k].im, 8));
    }
    if (r.exec + 4 == t) {
      TapSet& h = ctx_[r.ctx].h;
      for (int k = 0; k < n_; k++) {
        int a = static_cast<int>(((((r.dw * static_cast<uint32_t>(k - centre_)) & 0xffff) + 128) >> 8) & 0xff);
        int64_t cs = cos_table(a), sn = sin_table(a);
        for (int f = 0; f < 4; f++) {
          const Cplx& g = r.g[f][k];
          h[f][k] = Cplx(sat(asr(g.re * cs + g.im * sn, 6), 24), sat(asr(g.im * cs - g.re * sn, 6), 24));
        }
      }
    }
  }
  rotations_.erase(std::remove_if(rotations_.begin(), rotations_.end(), [t](const Rotation& r) { return r.exec + 4 <= t; }),
                   rotations_.end());

  // pending command register
  for (int c = 0; c < nsc_; c++) {
    const CmdOut& cmd = in.ctx[c].cmd;
    PendingCmd& pc = ctx_[c].pend;
    pc.init |= cmd.init;
    pc.orth |= cmd.orth;
    pc.shift_row |= cmd.shift_row;
    if (cmd.apply_freq) {
      pc.apply_freq = true;
      pc.freq = cmd.freq;
    }
    // commands of the previous attempt are not carried into CMA
    if (in.ctx[c].ctl.cma_entry) {
      if (pc.apply_freq || pc.orth || pc.shift_row != 0) entry_drops++;
      pc.apply_freq = false;
      pc.orth = false;
      pc.shift_row = 0;
    }
    if (in.ctx[c].ctl.cma_entry && !(cmd_exec[c] && ctx_[c].freq_exec.size() && ctx_[c].freq_exec.back() == t))
      ctx_[c].word = 0;
  }

  // Windows after a tap change, with the flags visible in this cycle. A
  // change also makes every entry then buffered for its context stale.
  for (int c = 0; c < nsc_; c++) {
    Ctx& x = ctx_[c];
    const UpdCtxIn& ci = in.ctx[c];
    const bool stale = x.stale, armed = x.armed, bank = x.bank_sel;
    if (changed[c]) {
      x.stale = true;
      x.armed = false;
      for (auto& kv : buffers_)
        if (kv.second.ctx == c)
          for (Entry& e : kv.second.entries) e.current = false;
    } else {
      if (!x.changed && stale && out.ctx[c].load) {
        x.armed = true;
        x.bank_sel = !ci.bank_active;
      }
      if (stale && armed && ci.win_valid && ci.win_tag.bank == bank) x.stale = false;
    }
    x.changed = changed[c];
  }

  // posts whose report has been given
  posts_.erase(std::remove_if(posts_.begin(), posts_.end(), [this, t](const Post& p) { return p.p0 + 17 + ns_ <= t; }),
               posts_.end());

  // clears win over everything of their context
  for (int c = 0; c < nsc_; c++)
    if (in.ctx[c].ctl.clear) clear_ctx(c);

  cycle_++;
  return out;
}

}  // namespace osd_model

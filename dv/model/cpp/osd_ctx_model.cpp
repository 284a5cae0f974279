// =============================================================================
// osd_ctx_model.cpp : scheduler and lock state machine model
// =============================================================================

#include "osd_ctx_model.h"

#include <algorithm>

namespace osd_model {

namespace {

constexpr uint32_t CNT_MAX = 65535;
constexpr uint32_t COUNT13_MAX = 8191;

bool acquiring(int state) { return state == LOCK_CMA || state == LOCK_FOE || state == LOCK_SYNC; }
bool served_state(int state) { return acquiring(state) || state == LOCK_TRACK; }
uint32_t inc_sat(uint32_t v) { return v < CNT_MAX ? v + 1 : CNT_MAX; }

}  // namespace

Ctx::Ctx(int nsc, int slot_cycles, int lead) : nsc_(nsc), sc_(slot_cycles), lead_(lead) { reset(); }

// -----------------------------------------------------------------------------
// Reset: default table and caps, every context OFF
// -----------------------------------------------------------------------------
void Ctx::reset() {
  cycle_ = 0;
  slot_ = 0;
  cyc_ = 0;
  for (int s = 0; s < ROUND_SLOTS; s++) {
    table_[s] = SlotEntry{};
    int r = s % 8;
    if (r < nsc_) table_[s] = SlotEntry{true, r};
  }
  cap_.fill(8);
  spare_.fill(0);
  ptr_ = 0;
  pending_.fill(Pending{});
  fsm_.fill(Fsm{});
}

int Ctx::mode_of(const Fsm& f, const CtxCfg& cfg) const {
  switch (f.state) {
    case LOCK_CMA:
    case LOCK_FOE:
      return MODE_CMA;
    case LOCK_SYNC:
      return (cfg.mod16 && f.rde < cfg.rde_updates) ? MODE_RDE : MODE_DD;
    case LOCK_TRACK:
      return MODE_DD;
    default:
      return MODE_IDLE;
  }
}

// a request made in this cycle or kept from an earlier one
bool Ctx::clear_pending(const Fsm& f, const CtxCfg& cfg, bool reset_req) const {
  bool request = reset_req || (!cfg.enable && f.enable_prev && f.state != LOCK_OFF);
  return f.clear_pending || request;
}

void Ctx::enter_cma(Fsm& f) {
  f.state = LOCK_CMA;
  f.hold = false;
  f.w = 0;
  f.u = 0;
  f.spread_checked = false;
  f.check_out = false;
  f.cma_entry = true;
  f.cmd.init = true;
  f.cnt.attempts = inc_sat(f.cnt.attempts);
}

void Ctx::enter_backoff(Fsm& f, const GlbCfg& glb) {
  f.state = LOCK_BACKOFF;
  f.hold = false;
  f.cnt.failures = inc_sat(f.cnt.failures);
  f.k = std::min(f.k + 1, glb.backoff_limit);
  f.b = uint64_t(glb.backoff_base) << f.k;
}

// -----------------------------------------------------------------------------
// Lock state machine of one context, registers of the next cycle
// -----------------------------------------------------------------------------
void Ctx::step_fsm(int c, const CtxIn& in, bool tick, Fsm& n) {
  const Fsm& f = fsm_[c];
  const CtxCfg& cfg = in.cfg[c];
  const LaneEvt& evt = in.evt[c];
  n = f;
  n.clear = false;
  n.cma_entry = false;
  n.parity_flip = false;
  n.snr_win_start = false;
  n.sing_check = false;
  n.cmd = CmdOut{};
  n.enable_prev = cfg.enable;

  // clear request and issue
  bool pending = clear_pending(f, cfg, in.reset_req[c]);
  if (pending && !evt.llr_open) {
    uint32_t word = f.foe_word;
    n = Fsm{};
    n.foe_word = word;
    n.enable_prev = cfg.enable;
    n.clear = true;
    return;
  }
  n.clear_pending = pending;

  if (f.clear) {
    if (cfg.enable) enter_cma(n);
    return;
  }

  // acquisition window
  if (acquiring(f.state) && tick) {
    n.w = f.w + 1;
    if (n.w >= in.glb.acq_window) {
      enter_backoff(n, in.glb);
      return;
    }
  }

  int mode = mode_of(f, cfg);
  switch (f.state) {
    case LOCK_OFF:
      if (cfg.enable && !f.enable_prev && !pending) enter_cma(n);
      break;

    case LOCK_CMA:
      if (f.check_out) {
        if (in.sing_done[c]) {
          n.check_out = false;
          if (in.sing_flag[c]) {
            n.cmd.orth = true;
            n.u = 0;
          } else {
            n.state = LOCK_FOE;
            n.foe_done = false;
          }
        }
      } else if (in.slot_done[c]) {
        bool below = in.err_energy[c] < cfg.cma_thresh;
        uint32_t v = std::min(f.u + in.updates[c], COUNT13_MAX);
        bool half = !f.spread_checked && v >= (cfg.cma_updates >> 1);
        if (!below) {
          n.u = 0;
        } else if (half && in.spread[c] != 0) {
          // parity restart, not an entry to CMA
          n.spread_checked = true;
          n.u = 0;
          n.cmd.init = true;
          n.parity_flip = true;
        } else {
          if (half) n.spread_checked = true;
          n.u = v;
          if (v >= cfg.cma_updates) {
            n.sing_check = true;
            n.check_out = true;
          }
        }
      }
      break;

    case LOCK_FOE:
      if (!f.foe_done && in.foe_rsp.valid && in.foe_rsp.ctx == c) {
        if (in.foe_rsp.ok) {
          n.cmd.apply_freq = true;
          n.cmd.freq = in.foe_rsp.freq;
          n.foe_word = in.foe_rsp.freq;
          n.edge = in.foe_rsp.at_edge;
          n.foe_done = true;
        } else {
          enter_backoff(n, in.glb);
        }
      } else if (f.foe_done && in.freq_done[c]) {
        n.state = LOCK_SYNC;
        n.rde = 0;
        n.dd = 0;
        n.miss = 0;
        n.framed = false;
        n.window = false;
      }
      break;

    case LOCK_SYNC: {
      // a flush loses the frame position, so the attempt fails
      if (evt.buf_error) {
        enter_backoff(n, in.glb);
        return;
      }
      if (in.slot_done[c]) {
        if (mode == MODE_RDE) n.rde = std::min(f.rde + in.updates[c], COUNT13_MAX);
        if (mode == MODE_DD) n.dd = std::min(f.dd + in.updates[c], COUNT13_MAX);
      }
      // search results wait for the retry word
      if (f.hold) {
        if (in.sync_valid[c] || in.hdr_shift[c] || in.hdr_sf_miss[c]) hold_ignored++;
        if (in.freq_done[c]) n.hold = false;
      } else {
        if (in.sync_valid[c]) n.framed = true;
        if (!f.framed) n.cmd.shift_row = in.hdr_shift[c] & 3;
      }
      if (in.hdr_sf_miss[c] && !f.framed && !f.hold && !in.sync_valid[c]) {
        if (f.edge) {
          int32_t word = static_cast<int32_t>(f.foe_word);
          uint32_t next = word >= 0 ? f.foe_word - (1u << 29) : f.foe_word + (1u << 29);
          n.cmd.apply_freq = true;
          n.cmd.freq = next;
          n.foe_word = next;
          n.edge = false;
          n.miss = 0;
          n.hold = true;
        } else {
          n.miss = f.miss + 1;
          if (n.miss >= 2) {
            enter_backoff(n, in.glb);
            return;
          }
        }
      }
      if (f.framed && mode == MODE_DD && f.dd >= cfg.dd_updates && !f.window) {
        n.snr_win_start = true;
        n.window = true;
      } else if (f.window && evt.snr_win_done) {
        if (evt.snr_win_pass) {
          n.state = LOCK_TRACK;
          n.hold = false;
          n.cnt.lock_count = inc_sat(f.cnt.lock_count);
          n.k = 0;
          n.hdr_run = 0;
          n.snr_run = 0;
        } else {
          n.snr_win_start = true;
        }
      }
      break;
    }

    case LOCK_TRACK: {
      if (evt.sf_closed) {
        n.hdr_run = evt.hdr_miss ? f.hdr_run + 1 : 0;
        n.snr_run = evt.snr_low ? f.snr_run + 1 : 0;
      }
      uint32_t limit = std::max<uint32_t>(cfg.miss_limit, 1);
      if (n.hdr_run >= limit || n.snr_run >= limit || evt.buf_error || evt.wd_expired) {
        n.cnt.lol_count = inc_sat(f.cnt.lol_count);
        lol_[c] = true;
        enter_cma(n);
      }
      break;
    }

    case LOCK_BACKOFF:
      if (tick) {
        if (f.b <= 1) enter_cma(n);
        else n.b = f.b - 1;
      }
      break;

    default:
      break;
  }
}

// -----------------------------------------------------------------------------
// One cycle
// -----------------------------------------------------------------------------
CtxOut Ctx::step(const CtxIn& in) {
  CtxOut out = begin(in.glb, in.cfg, in.reset_req);
  advance(in);
  out.lol = lol_;
  return out;
}

CtxOut Ctx::begin(const GlbCfg& glb, const std::array<CtxCfg, MAX_NSC>& cfg,
                  const std::array<bool, MAX_NSC>& reset_req) {
  CtxOut out;

  // registered outputs
  for (int c = 0; c < nsc_; c++) {
    const Fsm& f = fsm_[c];
    out.ctl[c].state = f.state;
    out.ctl[c].mode = mode_of(f, cfg[c]);
    out.ctl[c].clear_pending = clear_pending(f, cfg[c], reset_req[c]);
    out.ctl[c].clear = f.clear;
    out.ctl[c].cma_entry = f.cma_entry;
    out.ctl[c].parity_flip = f.parity_flip;
    out.ctl[c].snr_win_start = f.snr_win_start;
    out.ctl[c].search_hold = f.hold;
    out.cmd[c] = f.cmd;
    out.foe_req[c] = f.state == LOCK_FOE && !f.foe_done;
    out.sing_check[c] = f.sing_check;
    out.cnt[c] = f.cnt;
    out.foe_word[c] = f.foe_word;
  }
  out.table_take = slot_ == 15 - lead_ && cyc_ == sc_ - 1;

  // clear marks on pending entries
  for (int c = 0; c < nsc_; c++)
    if (fsm_[c].clear)
      for (auto& e : pending_)
        if (e.valid && e.ctx == c) e.cleared = true;

  // recheck and decision
  if (cyc_ == 0) {
    int s = slot_;
    out.sched.slot_start = true;
    out.sched.slot_idx = s;
    const Pending& e = pending_[s];
    bool served = false;
    if (e.valid && !e.cleared) {
      int st = fsm_[e.ctx].state;
      served = e.reserved ? served_state(st) : acquiring(st);
    }
    out.sched.now_valid = served;
    out.sched.now_ctx = served ? e.ctx : 0;
    pending_[s] = Pending{};

    int n = (s + lead_) % ROUND_SLOTS;
    if (n == 0) {
      table_ = glb.slot_table;
      cap_ = glb.cap;
      spare_.fill(0);
    }
    Pending d;
    const SlotEntry& entry = table_[n];
    if (entry.reserved) {
      if (entry.ctx < nsc_ && served_state(fsm_[entry.ctx].state)) {
        d.valid = true;
        d.reserved = true;
        d.ctx = entry.ctx;
      }
    } else {
      for (int i = 0; i < nsc_; i++) {
        int c = (ptr_ + i) % nsc_;
        if (acquiring(fsm_[c].state) && spare_[c] < cap_[c]) {
          d.valid = true;
          d.ctx = c;
          spare_[c]++;
          ptr_ = (c + 1) % nsc_;
          break;
        }
      }
    }
    pending_[n] = d;
    out.sched.next_valid = d.valid;
    out.sched.next_ctx = d.ctx;
  }
  return out;
}

void Ctx::advance(const CtxIn& in) {
  // state machines
  bool tick = slot_ == 0 && cyc_ == 0;
  std::array<Fsm, MAX_NSC> next = fsm_;
  lol_.fill(false);
  for (int c = 0; c < nsc_; c++) step_fsm(c, in, tick, next[c]);
  fsm_ = next;

  // round counter
  if (++cyc_ == sc_) {
    cyc_ = 0;
    slot_ = (slot_ + 1) % ROUND_SLOTS;
  }
  cycle_++;
}

}  // namespace osd_model

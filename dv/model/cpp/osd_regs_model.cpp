// =============================================================================
// osd_regs_model.cpp : cycle model of the osd_regs register file
// =============================================================================

#include "osd_regs_model.h"

#include "osd_model.h"

namespace osd_model {

namespace {

// -----------------------------------------------------------------------------
// Global page offsets
// -----------------------------------------------------------------------------
constexpr uint32_t G_TABLE_APPLY = 0x00c;
constexpr uint32_t G_SLOT_TABLE0 = 0x010;
constexpr uint32_t G_SLOT_TABLE1 = 0x014;
constexpr uint32_t G_CAPS = 0x018;
constexpr uint32_t G_BACKOFF = 0x020;
constexpr uint32_t G_ACQ_WINDOW = 0x024;
constexpr uint32_t G_WATCHDOG = 0x028;
constexpr uint32_t G_FOE_LIMIT = 0x02c;
constexpr uint32_t G_FOE_THRESH = 0x030;
constexpr uint32_t G_SING_THRESH = 0x034;

constexpr uint32_t C_APPLY = 0x04;

uint32_t byte_mask(uint32_t strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) m |= 0xffu << (8 * b);
  return m;
}

uint32_t merge(uint32_t old, uint32_t data, uint32_t strb, uint32_t mask) {
  uint32_t bytes = byte_mask(strb);
  return ((old & ~bytes) | (data & bytes)) & mask;
}

}  // namespace

Regs::Regs(int nsc, int p, int ntaps, int slot_cycles)
    : nsc_(nsc), p_(p), ntaps_(ntaps), acq_window_reset_(acq_window_reset(p, slot_cycles)) {
  reset();
}

// -----------------------------------------------------------------------------
// Context register decode
// -----------------------------------------------------------------------------
int Regs::ctx_reg(uint32_t offset) const {
  switch (offset) {
    case 0x00: return R_CTRL;
    case 0x08: return R_STEPS;
    case 0x0c: return R_TR_GAINS;
    case 0x10: return R_LOOP_GAINS;
    case 0x14: return R_CPR;
    case 0x18: return R_LLR;
    case 0x1c: return R_SNR_THRESH;
    case 0x20: return R_CMA_THRESH;
    case 0x24: return R_CMA_UPDATES;
    case 0x28: return R_SYNC_UPDATES;
    case 0x2c: return R_SYNC_THRESH;
    case 0x30: return R_TED;
    case 0x34: return R_STEPS_16QAM;
    case 0x38: return R_ROT;
    default: return -1;
  }
}

uint32_t Regs::ctx_mask(int reg) const {
  switch (reg) {
    case R_CTRL: return 0x00000007;
    case R_STEPS: return 0x001f1f1f;
    case R_TR_GAINS: return 0x1f1f1f1f;
    case R_LOOP_GAINS: return 0x1f1f1f1f;
    case R_CPR: return 0x000f0f3f;
    case R_LLR: return 0x00ffffff;
    case R_SNR_THRESH: return 0x0000ffff;
    case R_CMA_THRESH: return 0x0000ffff;
    case R_CMA_UPDATES: return 0x00000fff;
    case R_SYNC_UPDATES: return 0x0fff0fff;
    case R_SYNC_THRESH: return 0x0000007f;
    case R_TED: return 0x00001f3f;
    case R_STEPS_16QAM: return 0x1f1f001f;
    case R_ROT: return 0x00001f1f;
    default: return 0;
  }
}

Regs::Set Regs::ctx_reset() const {
  Set s{};
  s[R_CTRL] = 0;
  s[R_STEPS] = steps_reset(p_);
  s[R_TR_GAINS] = 0x100b110c;
  s[R_LOOP_GAINS] = 0x090a0804;
  s[R_CPR] = 0x00040320;
  s[R_LLR] = 0x00006020 | (LLR_SCALE_16QAM_RESET & 0xff) << 16;
  s[R_SNR_THRESH] = 0x00000a00;
  s[R_CMA_THRESH] = 0x00003600;
  s[R_CMA_UPDATES] = cma_updates_reset(p_);
  s[R_SYNC_UPDATES] = sync_updates_reset(p_);
  s[R_SYNC_THRESH] = SYNC_THRESH_RESET;
  s[R_TED] = 0x00000c20;
  s[R_STEPS_16QAM] = steps_16qam_reset(p_, ntaps_);
  s[R_ROT] = ROT_RESET;
  return s;
}

ActiveCfg Regs::decode(const Set& s) const {
  ActiveCfg a;
  a.enable = s[R_CTRL] & 1;
  a.mod16 = (s[R_CTRL] >> 1) & 1;
  a.step_cma = s[R_STEPS] & 0x1f;
  a.step_rde = (s[R_STEPS] >> 8) & 0x1f;
  a.step_dd = (s[R_STEPS] >> 16) & 0x1f;
  a.tr_kp = s[R_TR_GAINS] & 0x1f;
  a.tr_ki = (s[R_TR_GAINS] >> 8) & 0x1f;
  a.tr_kp_acq = (s[R_TR_GAINS] >> 16) & 0x1f;
  a.tr_ki_acq = (s[R_TR_GAINS] >> 24) & 0x1f;
  a.cent_kp = s[R_LOOP_GAINS] & 0x1f;
  a.cent_ki = (s[R_LOOP_GAINS] >> 24) & 0x1f;
  a.trk_step = (s[R_LOOP_GAINS] >> 8) & 0x1f;
  a.ft_gain = (s[R_LOOP_GAINS] >> 16) & 0x1f;
  a.cpr_window = s[R_CPR] & 0x3f;
  a.slip_pilots = (s[R_CPR] >> 8) & 0xf;
  a.miss_limit = (s[R_CPR] >> 16) & 0xf;
  a.llr_scale = s[R_LLR] & 0xff;
  a.hdr_thresh = (s[R_LLR] >> 8) & 0xff;
  a.llr_scale_16qam = (s[R_LLR] >> 16) & 0xff;
  a.snr_thresh = static_cast<int32_t>(sext(s[R_SNR_THRESH], 16));
  a.cma_thresh = s[R_CMA_THRESH] & 0xffff;
  a.cma_updates = s[R_CMA_UPDATES] & 0xfff;
  a.rde_updates = s[R_SYNC_UPDATES] & 0xfff;
  a.dd_updates = (s[R_SYNC_UPDATES] >> 16) & 0xfff;
  a.sync_thresh = s[R_SYNC_THRESH] & 0x7f;
  a.ted_window = s[R_TED] & 0x3f;
  a.ted_det_shift = (s[R_TED] >> 8) & 0x1f;
  a.step_cma_16qam = s[R_STEPS_16QAM] & 0x1f;
  a.step_dd_16qam = (s[R_STEPS_16QAM] >> 16) & 0x1f;
  a.trk_step_16qam = (s[R_STEPS_16QAM] >> 24) & 0x1f;
  a.rot_step = s[R_ROT] & 0x1f;
  a.rot_leak = (s[R_ROT] >> 8) & 0x1f;
  return a;
}

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
void Regs::reset() {
  for (int c = 0; c < MAX_NSC; c++) {
    shadow_[c] = ctx_reset();
    active_[c] = ctx_reset();
    apply_[c] = false;
    epoch_[c] = false;
    reset_req_[c] = false;
  }
  uint32_t table = 0;
  for (int s = 0; s < nsc_; s++) table |= static_cast<uint32_t>(8 + s) << (4 * s);
  table_shadow_[0] = table_shadow_[1] = table;
  table_active_[0] = table_active_[1] = table;
  caps_shadow_ = caps_active_ = 0x08080808;
  table_apply_ = false;
  backoff_ = 0x604;
  acq_window_ = acq_window_reset_;
  watchdog_ = 4096;
  foe_limit_ = 2048;
  foe_thresh_ = 0x800;
  sing_thresh_ = 0x1999;
}

// -----------------------------------------------------------------------------
// Outputs
// -----------------------------------------------------------------------------
RegsOut Regs::begin() const {
  RegsOut o;
  for (int s = 0; s < ROUND_SLOTS; s++) {
    uint32_t v = (table_active_[s / 8] >> (4 * (s % 8))) & 0xf;
    o.glb.slot_table[s].reserved = (v >> 3) & 1;
    o.glb.slot_table[s].ctx = static_cast<int>(v & 3);
  }
  for (int c = 0; c < MAX_NSC; c++) o.glb.cap[c] = (caps_active_ >> (8 * c)) & 0x1f;
  o.glb.backoff_base = backoff_ & 0xff;
  o.glb.backoff_limit = (backoff_ >> 8) & 0xf;
  o.glb.acq_window = acq_window_;
  o.glb.foe_limit = foe_limit_;
  o.glb.foe_thresh = foe_thresh_;
  o.glb.sing_thresh = sing_thresh_;
  o.watchdog_limit = watchdog_;
  for (int c = 0; c < nsc_; c++) {
    const ActiveCfg a = decode(active_[c]);
    o.cfg[c] = a;
    CtxCfg& k = o.ctx_cfg[c];
    k.enable = a.enable;
    k.mod16 = a.mod16;
    k.step_cma = a.step_cma;
    k.step_rde = a.step_rde;
    k.step_dd = a.step_dd;
    k.step_cma_16qam = a.step_cma_16qam;
    k.step_dd_16qam = a.step_dd_16qam;
    k.miss_limit = a.miss_limit;
    k.cma_thresh = a.cma_thresh;
    k.cma_updates = a.cma_updates;
    k.rde_updates = a.rde_updates;
    k.dd_updates = a.dd_updates;
    o.cfg_epoch[c] = epoch_[c];
    o.reset_req[c] = reset_req_[c];
  }
  return o;
}

// -----------------------------------------------------------------------------
// Writes
// -----------------------------------------------------------------------------
bool Regs::write_refused(uint32_t addr) const {
  addr &= 0xffc;
  uint32_t page = addr >> 8;
  uint32_t offset = addr & 0xff;
  if (page == 0) {
    switch (offset) {
      case G_TABLE_APPLY:
      case G_BACKOFF:
      case G_ACQ_WINDOW:
      case G_WATCHDOG:
      case G_FOE_LIMIT:
      case G_FOE_THRESH:
      case G_SING_THRESH: return false;
      case G_SLOT_TABLE0:
      case G_SLOT_TABLE1:
      case G_CAPS: return table_apply_;
      default: return true;
    }
  }
  int c = static_cast<int>(page) - 1;
  if (c >= nsc_) return true;
  if (offset == C_APPLY || offset == 0x60 || offset == 0x64) return false;
  if (ctx_reg(offset) < 0) return true;
  return apply_[c];
}

void Regs::advance(const RegsIn& in) {
  // copies, from the flags at the start of the cycle
  bool copy[MAX_NSC] = {false, false, false, false};
  for (int c = 0; c < nsc_; c++)
    copy[c] = apply_[c] && (in.sf_boundary[c] || in.state[c] == LOCK_OFF || in.wd_expired[c]);
  bool take = in.table_take && table_apply_;

  // APB write at the end of its access cycle
  const ApbIn& a = in.apb;
  bool set_apply[MAX_NSC] = {false, false, false, false};
  bool set_table_apply = false;
  if (a.psel && a.penable && a.pwrite && !write_refused(a.paddr)) {
    uint32_t addr = a.paddr & 0xffc;
    uint32_t page = addr >> 8;
    uint32_t offset = addr & 0xff;
    uint32_t data = a.pwdata & byte_mask(a.pstrb);
    if (page == 0) {
      switch (offset) {
        case G_TABLE_APPLY: set_table_apply = data & 1; break;
        case G_SLOT_TABLE0: table_shadow_[0] = merge(table_shadow_[0], a.pwdata, a.pstrb, 0xbbbbbbbb); break;
        case G_SLOT_TABLE1: table_shadow_[1] = merge(table_shadow_[1], a.pwdata, a.pstrb, 0xbbbbbbbb); break;
        case G_CAPS: caps_shadow_ = merge(caps_shadow_, a.pwdata, a.pstrb, 0x1f1f1f1f); break;
        case G_BACKOFF: backoff_ = merge(backoff_, a.pwdata, a.pstrb, 0x00000fff); break;
        case G_ACQ_WINDOW: acq_window_ = merge(acq_window_, a.pwdata, a.pstrb, 0xffff); break;
        case G_WATCHDOG: watchdog_ = merge(watchdog_, a.pwdata, a.pstrb, 0xffff); break;
        case G_FOE_LIMIT: foe_limit_ = merge(foe_limit_, a.pwdata, a.pstrb, 0xffff); break;
        case G_FOE_THRESH: foe_thresh_ = merge(foe_thresh_, a.pwdata, a.pstrb, 0xffff); break;
        case G_SING_THRESH: sing_thresh_ = merge(sing_thresh_, a.pwdata, a.pstrb, 0xffff); break;
        default: break;
      }
    } else {
      int c = static_cast<int>(page) - 1;
      int reg = ctx_reg(offset);
      if (offset == C_APPLY) set_apply[c] = data & 1;
      else if (reg >= 0) shadow_[c][reg] = merge(shadow_[c][reg], a.pwdata, a.pstrb, ctx_mask(reg));
    }
  }

  // copy of the shadow set, then the flags a write sets
  for (int c = 0; c < nsc_; c++) {
    reset_req_[c] = false;
    if (copy[c]) {
      bool soft_reset = (shadow_[c][R_CTRL] >> 2) & 1;
      active_[c] = shadow_[c];
      apply_[c] = false;
      epoch_[c] = !epoch_[c];
      shadow_[c][R_CTRL] &= ~4u;
      reset_req_[c] = soft_reset;
    }
    if (set_apply[c] && !copy[c]) apply_[c] = true;
  }
  if (take) {
    table_active_[0] = table_shadow_[0];
    table_active_[1] = table_shadow_[1];
    caps_active_ = caps_shadow_;
    table_apply_ = false;
  }
  if (set_table_apply && !take) table_apply_ = true;
}

}  // namespace osd_model

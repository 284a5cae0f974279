// =============================================================================
// osd_regs_model.h : cycle model of the osd_regs register file
// =============================================================================

#pragma once

#include <array>
#include <cstdint>

#include "osd_ctx_model.h"

namespace osd_model {

// -----------------------------------------------------------------------------
// Reset values of the newest fields
// -----------------------------------------------------------------------------
constexpr uint32_t LLR_SCALE_16QAM_RESET = 0x80;
constexpr uint32_t SYNC_THRESH_RESET = 48;
constexpr uint32_t ROT_RESET = 0x00000c00;

// CMA steps, settle count and DD count, larger steps, a quarter of the
// settle count and twice the DD count at P = 8, the 16QAM step kept above
// 15 taps
constexpr uint32_t steps_reset(int p) { return p == 8 ? 0x00070605u : 0x00070606u; }
constexpr uint32_t steps_16qam_reset(int p, int ntaps) {
  return p == 8 && ntaps <= 15 ? 0x09070004u : 0x09070005u;
}
constexpr uint32_t cma_updates_reset(int p) { return p == 8 ? 200u : 800u; }
constexpr uint32_t sync_updates_reset(int p) { return p == 8 ? 0x019000c8u : 0x00c800c8u; }

// rounds that span the 131,072 symbols of 64 rounds of the default build
constexpr uint32_t acq_window_reset(int p, int slot_cycles) {
  return (8192u + uint32_t(p * slot_cycles) - 1) / uint32_t(p * slot_cycles);
}

// -----------------------------------------------------------------------------
// Active control sets as the units see them
// -----------------------------------------------------------------------------
struct ActiveCfg {
  bool enable = false;
  bool mod16 = false;
  uint32_t step_cma = 0;
  uint32_t step_rde = 0;
  uint32_t step_dd = 0;
  uint32_t step_cma_16qam = 0;
  uint32_t step_dd_16qam = 0;
  uint32_t trk_step_16qam = 0;
  uint32_t tr_kp = 0;
  uint32_t tr_ki = 0;
  uint32_t tr_kp_acq = 0;
  uint32_t tr_ki_acq = 0;
  uint32_t cent_kp = 0;
  uint32_t cent_ki = 0;
  uint32_t cpr_window = 0;
  uint32_t trk_step = 0;
  uint32_t ft_gain = 0;
  uint32_t llr_scale = 0;
  uint32_t llr_scale_16qam = 0;
  int32_t snr_thresh = 0;
  uint32_t hdr_thresh = 0;
  uint32_t miss_limit = 0;
  uint32_t cma_thresh = 0;
  uint32_t cma_updates = 0;
  uint32_t rde_updates = 0;
  uint32_t dd_updates = 0;
  uint32_t slip_pilots = 0;
  uint32_t sync_thresh = 0;
  uint32_t ted_window = 0;
  uint32_t ted_det_shift = 0;
  uint32_t rot_step = 0;
  uint32_t rot_leak = 0;
};

struct RegsOut {
  GlbCfg glb;
  uint32_t watchdog_limit = 0;
  std::array<ActiveCfg, MAX_NSC> cfg{};
  std::array<CtxCfg, MAX_NSC> ctx_cfg{};  // the osd_ctx view of cfg
  std::array<bool, MAX_NSC> cfg_epoch{};
  std::array<bool, MAX_NSC> reset_req{};
};

struct ApbIn {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
};

struct RegsIn {
  ApbIn apb;
  std::array<bool, MAX_NSC> sf_boundary{};
  std::array<bool, MAX_NSC> wd_expired{};
  std::array<int, MAX_NSC> state{};
  bool table_take = false;
};

// -----------------------------------------------------------------------------
// Register file: shadow and active sets, APPLY, slot table, soft reset
// -----------------------------------------------------------------------------
class Regs {
 public:
  Regs(int nsc, int p, int ntaps, int slot_cycles);
  void reset();
  // outputs of the cycle, all from registers
  RegsOut begin() const;
  // APB write and copies at the end of the cycle
  void advance(const RegsIn& in);
  // PSLVERR of a write in the access phase of this cycle
  bool write_refused(uint32_t addr) const;

 private:
  enum CtxReg : int {
    R_CTRL = 0,
    R_STEPS,
    R_TR_GAINS,
    R_LOOP_GAINS,
    R_CPR,
    R_LLR,
    R_SNR_THRESH,
    R_CMA_THRESH,
    R_CMA_UPDATES,
    R_SYNC_UPDATES,
    R_SYNC_THRESH,
    R_TED,
    R_STEPS_16QAM,
    R_ROT,
    R_COUNT
  };
  using Set = std::array<uint32_t, R_COUNT>;

  int ctx_reg(uint32_t offset) const;
  uint32_t ctx_mask(int reg) const;
  Set ctx_reset() const;
  ActiveCfg decode(const Set& set) const;

  int nsc_;
  int p_;
  int ntaps_;
  uint32_t acq_window_reset_;
  std::array<Set, MAX_NSC> shadow_{};
  std::array<Set, MAX_NSC> active_{};
  std::array<bool, MAX_NSC> apply_{};
  std::array<bool, MAX_NSC> epoch_{};
  std::array<bool, MAX_NSC> reset_req_{};
  uint32_t table_shadow_[2] = {0, 0};
  uint32_t table_active_[2] = {0, 0};
  uint32_t caps_shadow_ = 0;
  uint32_t caps_active_ = 0;
  bool table_apply_ = false;
  uint32_t backoff_ = 0;
  uint32_t acq_window_ = 0;
  uint32_t watchdog_ = 0;
  uint32_t foe_limit_ = 0;
  uint32_t foe_thresh_ = 0;
  uint32_t sing_thresh_ = 0;
};

}  // namespace osd_model

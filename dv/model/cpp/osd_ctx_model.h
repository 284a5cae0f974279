// =============================================================================
// osd_ctx_model.h : cycle model of osd_ctx
// =============================================================================

#pragma once

#include <array>
#include <cstdint>

namespace osd_model {

// -----------------------------------------------------------------------------
// Lock states and engine modes
// -----------------------------------------------------------------------------
enum LockState : int { LOCK_OFF = 0, LOCK_CMA = 1, LOCK_FOE = 2, LOCK_SYNC = 3, LOCK_TRACK = 4, LOCK_BACKOFF = 5 };
enum EngineMode : int { MODE_IDLE = 0, MODE_CMA = 1, MODE_RDE = 2, MODE_DD = 3 };

constexpr int MAX_NSC = 4;
constexpr int ROUND_SLOTS = 16;

struct SlotEntry {
  bool reserved = false;
  int ctx = 0;
};

struct GlbCfg {
  std::array<SlotEntry, ROUND_SLOTS> slot_table{};
  std::array<uint32_t, MAX_NSC> cap{};
  uint32_t backoff_base = 0;
  uint32_t backoff_limit = 0;
  uint32_t acq_window = 0;
  uint32_t foe_limit = 0;
  uint32_t foe_thresh = 0;
  uint32_t sing_thresh = 0;
};

struct CtxCfg {
  bool enable = false;
  bool mod16 = false;
  uint32_t step_cma = 0;
  uint32_t step_rde = 0;
  uint32_t step_dd = 0;
  uint32_t step_cma_16qam = 0;
  uint32_t step_dd_16qam = 0;
  uint32_t miss_limit = 0;
  uint32_t cma_thresh = 0;
  uint32_t cma_updates = 0;
  uint32_t rde_updates = 0;
  uint32_t dd_updates = 0;
};

struct LaneEvt {
  bool sf_closed = false;
  bool llr_open = false;
  bool hdr_miss = false;
  bool snr_low = false;
  bool snr_win_done = false;
  bool snr_win_pass = false;
  bool buf_error = false;
  bool wd_expired = false;
};

struct FoeRsp {
  bool valid = false;
  int ctx = 0;
  bool ok = false;
  bool at_edge = false;
  uint32_t freq = 0;
};

struct CtxIn {
  GlbCfg glb;
  std::array<CtxCfg, MAX_NSC> cfg{};
  std::array<bool, MAX_NSC> reset_req{};
  std::array<LaneEvt, MAX_NSC> evt{};
  std::array<bool, MAX_NSC> slot_done{};
  std::array<uint32_t, MAX_NSC> err_energy{};
  std::array<uint32_t, MAX_NSC> updates{};
  std::array<uint32_t, MAX_NSC> spread{};  // bit 0 X row, bit 1 Y row
  std::array<bool, MAX_NSC> freq_done{};
  FoeRsp foe_rsp;
  std::array<bool, MAX_NSC> sync_valid{};
  std::array<bool, MAX_NSC> hdr_sf_miss{};
  std::array<uint32_t, MAX_NSC> hdr_shift{};
  std::array<bool, MAX_NSC> sing_done{};
  std::array<bool, MAX_NSC> sing_flag{};
};

struct CtlOut {
  int state = LOCK_OFF;
  int mode = MODE_IDLE;
  bool clear_pending = false;  // from the registers and the inputs, set by begin
  bool clear = false;
  bool cma_entry = false;
  bool parity_flip = false;
  bool snr_win_start = false;
  bool search_hold = false;
};

struct CmdOut {
  bool init = false;
  bool orth = false;
  bool apply_freq = false;
  uint32_t freq = 0;
  uint32_t shift_row = 0;
};

struct SchedOut {
  bool slot_start = false;
  int slot_idx = 0;
  bool next_valid = false;
  int next_ctx = 0;
  bool now_valid = false;
  int now_ctx = 0;
};

struct CntOut {
  uint32_t lock_count = 0;
  uint32_t lol_count = 0;
  uint32_t attempts = 0;
  uint32_t failures = 0;
};

struct CtxOut {
  bool table_take = false;
  SchedOut sched;
  std::array<CtlOut, MAX_NSC> ctl{};
  std::array<CmdOut, MAX_NSC> cmd{};
  std::array<bool, MAX_NSC> foe_req{};
  std::array<bool, MAX_NSC> sing_check{};
  std::array<CntOut, MAX_NSC> cnt{};
  std::array<uint32_t, MAX_NSC> foe_word{};
  std::array<bool, MAX_NSC> lol{};  // from the inputs, set by advance
};

// -----------------------------------------------------------------------------
// Scheduler and lock state machines
// -----------------------------------------------------------------------------
class Ctx {
 public:
  Ctx(int nsc, int slot_cycles, int lead);
  void reset();
  // Outputs of the cycle from the registers and the inputs of the cycle,
  // then the registers of the next cycle.
  CtxOut step(const CtxIn& in);
  // step split in two: registered outputs first, then the inputs
  CtxOut begin(const GlbCfg& glb, const std::array<CtxCfg, MAX_NSC>& cfg,
               const std::array<bool, MAX_NSC>& reset_req);
  void advance(const CtxIn& in);
  // loss of lock counted in the cycle of the last advance
  const std::array<bool, MAX_NSC>& lol() const { return lol_; }
  uint64_t cycle() const { return cycle_; }
  // rule hit: a sync, shift or miss ignored under the search hold
  uint64_t hold_ignored = 0;

 private:
  struct Fsm {
    int state = LOCK_OFF;
    bool enable_prev = false;
    bool clear_pending = false;
    // registered pulses, shown in the cycle after they are set
    bool clear = false;
    bool cma_entry = false;
    bool parity_flip = false;
    bool snr_win_start = false;
    bool sing_check = false;
    CmdOut cmd;
    // internal state
    uint32_t w = 0;
    uint32_t k = 0;
    uint64_t b = 0;
    uint32_t u = 0;
    bool spread_checked = false;
    bool check_out = false;
    bool foe_done = false;  // response taken in FOE
    bool edge = false;
    bool hold = false;  // edge retry written, header search held
    uint32_t rde = 0;
    uint32_t dd = 0;
    uint32_t miss = 0;
    bool framed = false;
    bool window = false;
    uint32_t hdr_run = 0;
    uint32_t snr_run = 0;
    CntOut cnt;
    uint32_t foe_word = 0;
  };

  struct Pending {
    bool valid = false;
    bool reserved = false;
    int ctx = 0;
    bool cleared = false;
  };

  int mode_of(const Fsm& f, const CtxCfg& cfg) const;
  bool clear_pending(const Fsm& f, const CtxCfg& cfg, bool reset_req) const;
  void enter_cma(Fsm& f);
  void enter_backoff(Fsm& f, const GlbCfg& glb);
  void step_fsm(int c, const CtxIn& in, bool tick, Fsm& next);

  int nsc_;
  int sc_;
  int lead_;
  uint64_t cycle_ = 0;
  int slot_ = 0;
  int cyc_ = 0;
  std::array<SlotEntry, ROUND_SLOTS> table_{};
  std::array<uint32_t, MAX_NSC> cap_{};
  std::array<uint32_t, MAX_NSC> spare_{};
  int ptr_ = 0;
  std::array<Pending, ROUND_SLOTS> pending_{};
  std::array<Fsm, MAX_NSC> fsm_{};
  std::array<bool, MAX_NSC> lol_{};
};

}  // namespace osd_model

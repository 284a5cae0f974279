// =============================================================================
// osd_acq_model.h : cycle model of osd_acq
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "osd_ctx_model.h"
#include "osd_model.h"

namespace osd_model {

struct AcqCtxIn {
  CtlOut ctl;
  bool foe_req = false;
  bool eq_valid = false;
  std::array<Cplx, MAX_P> eq_x{};
  bool cpr_valid = false;
  int cpr_beat_idx = 0;
  int cpr_nco_epoch = 0;
  int nco_epoch = 0;          // epoch register of the lane's osd_tr
  bool search_hold = false;   // ctl.search_hold, edge retry being written
  std::array<uint8_t, MAX_P> quad_x{};
  std::array<uint8_t, MAX_P> quad_y{};
  std::array<Cplx, 4> dc{};
  bool sing_check = false;
  uint32_t sync_thresh = 48;  // header matches of 64 for a pass
};

struct AcqIn {
  GlbCfg glb;
  std::array<AcqCtxIn, MAX_NSC> ctx;
};

struct SyncOut {
  bool valid = false;
  int beat_idx = 0;
  int offset = 0;
  bool swap = false;
  int quad_x = 0;
  int quad_y = 0;
};

struct AcqOut {
  FoeRsp foe_rsp;
  std::array<SyncOut, MAX_NSC> sync{};
  std::array<bool, MAX_NSC> hdr_sf_miss{};
  std::array<int, MAX_NSC> hdr_shift{};
  std::array<bool, MAX_NSC> sing_done{};
  std::array<bool, MAX_NSC> sing_flag{};
};

// Frequency estimate of 2048 fourth-power samples, section 4 arithmetic
struct FoeResult {
  bool ok = false;
  bool at_edge = false;
  uint32_t freq = 0;
};
FoeResult foe_estimate(const std::vector<Cplx>& symbols, int p, uint32_t foe_thresh);
bool sing_test(const std::array<Cplx, 4>& dc, uint32_t sing_thresh);

class Acq {
 public:
  Acq(int nsc, int p);
  void reset();
  AcqOut step(const AcqIn& in);
  uint64_t syncs = 0;
  uint64_t shifts = 0;
  uint64_t misses = 0;
  uint64_t services = 0;
  uint64_t responses = 0;
  uint64_t checks = 0;
  // rule hits: miss marks dropped by a report or by a restart or end of the
  // search (the search hold included), and reports in flight dropped by the
  // search hold
  uint64_t marks_reported = 0;
  uint64_t marks_flushed = 0;
  uint64_t hold_drops = 0;

 private:
  struct Eval {
    uint64_t out_cycle = 0;
    bool sync = false;
    SyncOut sync_out;
    int shift = 0;
  };
  // an evaluation waiting for its threshold
  struct Later {
    uint64_t due = 0;
    int beat_idx = 0;
    std::deque<int> win[2];
  };
  struct Hdr {
    bool synced = false;
    std::deque<int> win[2];  // angle index per output, oldest first
    int beats = 0;           // beats accepted since the restart
    int miss_count = 0;
    std::deque<uint64_t> marks;  // miss pulses due, dropped by a report or restart
    std::deque<Eval> evals;
    std::deque<Later> later;
    int prev_state = LOCK_OFF;
    bool prev_kill = true;
    bool prev_hold = false;
    int prev_epoch = 0;
  };
  struct Check {
    uint64_t out_cycle = 0;
    int ctx = 0;
    bool flag = false;
  };

  void hdr_step(int c, const AcqCtxIn& in, AcqOut& out);
  bool evaluate(int c, int beat_idx, int thresh, Eval& e);

  int nsc_;
  int p_;
  uint64_t cycle_ = 0;
  std::array<Hdr, MAX_NSC> hdr_{};
  std::vector<Check> checks_;
  // estimator
  std::array<bool, MAX_NSC> pending_{};
  std::array<bool, MAX_NSC> marked_{};
  std::deque<int> queue_;
  int ptr_ = 0;
  bool busy_ = false;
  int served_ = 0;
  uint64_t start_ = 0;  // cycle of service cycle 1
  int taken_ = 0;
  std::vector<Cplx> samples_;
  uint64_t ready_ = 0;  // cycle of the response when the last beat is taken
  bool have_rsp_ = false;
  FoeRsp rsp_;
};

}  // namespace osd_model

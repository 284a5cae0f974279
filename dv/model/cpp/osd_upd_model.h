// =============================================================================
// osd_upd_model.h : cycle model of osd_upd
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "osd_ctx_model.h"
#include "osd_model.h"

namespace osd_model {

constexpr int UPD_MAX_NTAPS = 21;

using TapRow = std::array<Cplx, UPD_MAX_NTAPS>;
using TapSet = std::array<TapRow, 4>;  // filters xx, xy, yx, yy

struct UpdCtxIn {
  CtxCfg cfg;
  CtlOut ctl;
  CmdOut cmd;
  bool win_valid = false;
  Tag win_tag;
  Cplx win[2][2][UPD_MAX_NTAPS];  // [pick][pol][tap]
  bool ref_valid = false;
  Tag ref_tag;
  Cplx ref[2][2];  // [pick][pol]
  bool load_ok = false;
  bool bank_active = false;  // bank_rsp.active of the lane's osd_mimo
  bool ted_parity = false;   // symbol-centre parity of the lane's osd_tr
};

struct UpdIn {
  SchedOut sched;
  std::array<UpdCtxIn, MAX_NSC> ctx;
};

struct UpdCtxOut {
  bool load = false;
  bool swap = false;
  TapSet taps{};  // rounded bank taps, Q4.8
  bool nco_wr = false;
  uint32_t nco_word = 0;
  bool cent_valid = false;
  int32_t centroid = 0;
  std::array<Cplx, 4> dc{};
  bool slot_done = false;
  uint32_t err_energy = 0;
  uint32_t updates = 0;
  uint32_t spread = 0;  // bit 0 X row, bit 1 Y row
  bool cmd_done = false;
  bool freq_done = false;
};

struct UpdOut {
  std::array<UpdCtxOut, MAX_NSC> ctx;
};

class Upd {
 public:
  Upd(int nsc, int p, int ntaps, int slot_cycles, int lead);
  void reset();
  UpdOut step(const UpdIn& in);
  static uint32_t spread_of(const TapSet& taps, int ntaps);
  // counts for the probe summary
  uint64_t issued = 0;
  uint64_t landed = 0;
  uint64_t loads = 0;
  uint64_t commands = 0;
  // rule hit: pending orth, apply_freq or shift_row zeroed by a CMA entry
  uint64_t entry_drops = 0;

 private:
  struct Entry {
    int beat_idx = 0;
    int nco_epoch = 0;
    bool framed = false;
    Cplx win[2][2][UPD_MAX_NTAPS];
    bool paired = false;
    Cplx ref[2][2];
    bool current = false;  // window from a bank loaded after the last tap change
  };
  struct Buffer {
    int ctx = 0;
    std::vector<Entry> entries;
  };
  struct Flight {
    uint64_t land = 0;
    int ctx = 0;
    TapSet inc{};
    int64_t energy = 0;
  };
  struct Post {
    int ctx = 0;
    uint64_t p0 = 0;
    bool load_made = false;
    TapSet rounded{};
    uint32_t energy = 0;
    uint32_t updates = 0;
  };
  struct Rotation {
    int ctx = 0;
    uint64_t exec = 0;
    uint32_t dw = 0;
    uint32_t word = 0;
    TapSet g{};
  };
  struct Pulse {
    uint64_t cycle = 0;
    int ctx = 0;
    int kind = 0;  // 0 cmd_done, 1 nco_wr with freq_done and cmd_done
    uint32_t word = 0;
  };
  struct Report {
    std::array<Cplx, 4> dc{};
    uint32_t energy = 0;
    uint32_t updates = 0;
    int32_t centroid = 0;
    uint32_t spread = 0;
  };
  struct PendingCmd {
    bool init = false;
    bool orth = false;
    bool apply_freq = false;
    uint32_t freq = 0;
    uint32_t shift_row = 0;
  };
  struct Ctx {
    TapSet h{};
    int epoch = 0;
    uint32_t word = 0;
    int64_t energy = 0;
    uint32_t landed = 0;
    PendingCmd pend;
    Report report;
    std::vector<uint64_t> freq_exec;  // cycles of apply-frequency executions
    TapSet bank{};                    // rounded taps on bank_req
    // windows after a tap change: stale, armed and the bank being loaded
    bool stale = false;
    bool armed = false;
    bool bank_sel = false;
    bool changed = false;  // a tap change in the previous cycle
  };

  void issue(int c, const Entry& e, int mode, bool mod16, int step, uint64_t t);
  void finish_report(Post& post, Report& r);
  void clear_ctx(int c);

  int nsc_;
  int p_;
  int n_;
  int sc_;
  int lead_;
  int ns_;
  int centre_;
  int middle_;  // middle of the span from C, Q5.6
  int lat_;
  uint64_t cycle_ = 0;
  int64_t slot_count_ = -1;
  // capture
  bool cap_on_ = false;
  int cap_left_ = 0;
  int64_t cap_slot_ = 0;
  // service
  bool serve_on_ = false;
  int serve_i_ = 0;
  int serve_ctx_ = 0;
  int64_t serve_slot_ = 0;
  bool serve_cmd_ = false;
  std::map<int64_t, Buffer> buffers_;
  std::deque<Flight> flights_;
  std::vector<Post> posts_;
  std::vector<Rotation> rotations_;
  std::vector<Pulse> pulses_;
  std::array<Ctx, MAX_NSC> ctx_{};
};

}  // namespace osd_model

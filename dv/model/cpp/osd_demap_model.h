// =============================================================================
// osd_demap_model.h : cycle model of osd_demap
// =============================================================================

#pragma once

#include <array>
#include <deque>

#include "osd_model.h"

namespace osd_model {

// active control set fields read by osd_demap
struct DemapCfg {
  bool mod16 = false;
  uint32_t llr_scale = 32;        // QPSK
  uint32_t llr_scale_16qam = 32;
  int32_t snr_thresh = 0x0a00;
  uint32_t hdr_thresh = 0x60;
  uint32_t boundary = 256;        // 16QAM boundary T, from the gain at the take
  uint32_t scale() const { return mod16 ? llr_scale_16qam : llr_scale; }
};

// inputs of one cycle
struct DemapIn {
  bool valid = false;
  CprBeat beat;
  DemapCfg cfg;
  uint32_t state = 0;
  bool clear = false;
  bool clear_pending = false;
  bool cma_entry = false;
  bool lol = false;  // loss of lock counted in this cycle
  bool snr_win_start = false;
  uint32_t lock_count = 0;
  uint32_t lol_count = 0;
  bool buf_error = false;
  bool wd_expired = false;
};

// outputs of one cycle
struct DemapOut {
  bool llr_valid = false;
  LlrBeat llr;
  bool sts_valid = false;
  StatusRecord sts;
  bool win_done = false;
  bool win_pass = false;
  // lane events
  bool sf_closed = false;
  bool llr_open = false;
  bool hdr_miss = false;
  bool snr_low = false;
  int32_t snr = 0;
};

class Demap {
 public:
  explicit Demap(int p);

  // one clock cycle: outputs of the cycle from the state, then the inputs
  DemapOut step(const DemapIn& in);
  void reset();

  // arithmetic, public for the self-test
  static int metric(int64_t x, bool mod16, int b, int64_t boundary = 256);
  static int llr_value(int64_t metric, uint32_t scale, bool* saturated);
  static int32_t snr_db(uint64_t ee, uint64_t es);
  static uint32_t boundary_of(uint32_t gain) { return ((gain + 32) >> 6) & 0x7ff; }
  static uint32_t gain_update(uint32_t gain, uint32_t a, uint32_t b, bool mod16);
  uint32_t gain() const { return gain_; }
  // ctl.lol of the last step, for a caller that knows it only after the step
  void set_lol(bool lol) { lol_prev_ = lol; }
  // rule hit: a sof beat at stage 8 in the cycle of a closing beat
  uint64_t sof_closing = 0;

 private:
  struct Acc {
    uint64_t ee = 0;
    uint64_t es = 0;
    uint32_t hdr = 0;
    uint32_t slips = 0;
    uint32_t repaired = 0;
    bool sat = false;
    bool framed = false;
    bool mod16 = false;
    uint32_t hdr_thresh = 0;
    int32_t snr_thresh = 0;
  };

  struct Entry {
    uint64_t cycle = 0;
    CprBeat beat;
    DemapCfg cfg;
    uint32_t window = 0;   // window number, 0 outside every window
    bool start = false;    // begins a count: sof or a break of beat_idx
  };

  void accumulate(const Entry& e, Acc& acc, bool count_frame) const;
  void gain_terms(const Entry& e, int64_t& a, uint32_t& b) const;
  LlrBeat llrs(const Entry& e) const;
  StatusRecord status(bool cut, const Acc& snap, const DemapIn& in);

  int p_;
  int last_;
  uint64_t cycle_ = 0;
  std::deque<Entry> pipe_;
  std::array<Acc, 8> hist_{};   // stage 5 contents by cycle, modulo 8
  Acc acc_;
  bool have_cfg_ = false;
  bool epoch_ = false;
  DemapCfg cfg_;
  bool open_ = false;
  bool open_mod16_ = false;
  bool close_next_ = false;
  bool tail_ = false;          // beats of a cut superframe, up to the next count
  int prev_idx_ = -1;          // beat_idx of the previous valid beat, also one dropped by a clear
  bool pending_prev_ = false;  // clear_pending of the stage 7 cycle
  int state_prev_ = 0;         // ctl.state of the stage 7 cycle
  bool lol_prev_ = false;      // ctl.lol of the stage 7 cycle
  bool wd_prev_ = false;
  uint32_t sf_count_ = 0;
  int32_t snr_ = 0;
  uint32_t slip_count_ = 0;
  bool err_buf_ = false;
  bool err_wd_ = false;
  bool sts_pending_ = false;
  StatusRecord sts_next_;
  bool win_open_ = false;
  uint32_t win_seq_ = 0;
  uint32_t win_count_ = 0;
  Acc win_;

  // output gain, section 4.3 of the unit document
  uint32_t gain_ = GAIN_START;
  uint32_t gain_a_ = 0;            // 32 bits, modulo 2^32
  uint32_t gain_b_ = 0;            // 21 bits, modulo 2^21
  bool gain_due_ = false;          // update of a LAST beat between t + 6 and t + 8
  uint64_t gain_due_cycle_ = 0;
  uint32_t gain_due_value_ = 0;

 public:
  static constexpr uint32_t GAIN_START = 0x4000;
  static constexpr int STATE_CMA = 1;
  static constexpr int STATE_TRACK = 4;
};

}  // namespace osd_model

// =============================================================================
// osd_tr_model.h : cycle model of osd_tr
// =============================================================================

#pragma once

#include <array>
#include <deque>
#include <vector>

#include "osd_mimo_model.h"
#include "osd_model.h"

namespace osd_model {

struct TrCfg {
  uint32_t tr_kp = 12;
  uint32_t tr_ki = 17;
  uint32_t tr_kp_acq = 11;
  uint32_t tr_ki_acq = 16;
  uint32_t cent_kp = 4;
  uint32_t cent_ki = 9;
  uint32_t ted_window = 32;
  uint32_t ted_det_shift = 12;
};

struct TrIn {
  bool valid = false;
  std::array<Cplx, 2 * MAX_P> x{};
  std::array<Cplx, 2 * MAX_P> y{};
  TrCfg cfg;
  bool cfg_epoch = false;
  uint32_t watchdog_limit = 4096;
  uint32_t state = 0;
  bool clear = false;
  bool cma_entry = false;
  bool parity_flip = false;
  bool nco_wr = false;
  uint32_t nco_word = 0;
  bool cent_valid = false;
  int32_t centroid = 0;
  int32_t ft_word = 0;
  bool sync_valid = false;
  uint32_t sync_beat_idx = 0;
  uint32_t sync_offset = 0;
};

struct TrOut {
  bool valid = false;
  TrBeat beat;
  bool sf_boundary = false;
  bool buf_error = false;
  bool wd_expired = false;
  bool framed = false;
  uint32_t nco_word = 0;
  uint32_t nco_epoch = 0;
  bool ted_parity = false;
};

class Tr {
 public:
  explicit Tr(int p);
  Tr(int p, int) : p_(p), n_(SF_SYMBOLS / p), d_(8 * p) {}
  TrOut step(const TrIn& in);
  // step split in two: registered outputs first, then the inputs
  TrOut begin();
  void advance(const TrIn& in);
  void reset();
  // loop registers, for the self-test
  int64_t integ() const { return integ_; }
  int64_t delta() const { return delta_; }

 private:
  struct Derot {
    uint64_t start = 0;
    std::array<Cplx, 2 * MAX_P> x{};
    std::array<Cplx, 2 * MAX_P> y{};
    uint32_t epoch = 0;
  };
  struct Emitted {
    uint64_t start = 0;
    TrBeat beat;
    bool framed = false;
  };
  // clock-tone sums of one output beat, in the order QX QY GX GY R I TR TI E
  using Sums = std::array<int64_t, 9>;
  struct Detect {
    uint64_t start = 0;
    Sums sums{};
    uint64_t visible = 0;   // cycle in which the sums are visible
  };
  // a taken window, from its window registers to the loop update
  struct Window {
    uint64_t taken = 0;     // cycle at whose end the window registers load
    Sums values{};
    bool used = false;
    int64_t err = 0;
    int64_t prop = 0;
    int64_t inc = 0;
  };

  Cplx farrow(const Cplx& xm1, const Cplx& x0, const Cplx& x1, const Cplx& x2, int64_t m) const;
  Sums beat_sums(const TrBeat& beat) const;
  static void determinant(Window& w, uint32_t det_shift, bool acquiring, bool parity);

  int p_;
  int n_;
  int d_;
  uint64_t cycle_ = 0;
  int64_t last_idle_ = -1;   // last cycle in which the unit was not active
  TrOut held_;

  // NCO
  uint32_t a_ = 0;
  uint32_t epoch_ = 0;
  uint32_t nco_reg_ = 0;
  uint32_t f_d1_ = 0, f_d2_ = 0;
  uint32_t e_d1_ = 0, e_d2_ = 0, e_d3_ = 0;
  uint32_t phi_ = 0;

  // elastic buffer
  std::vector<std::array<Cplx, 2>> store_;
  std::array<uint32_t, 4> slot_epoch_{};
  int64_t wr_ = 0;
  int64_t rd_ = 0;
  int64_t fill_ = 0;
  bool buf_error_ = false;

  // timing
  int64_t mu_ = 0;
  int64_t delta_ = 0;
  int64_t integ_ = 0;
  int64_t kick_ = 0;
  int64_t cinc_ = 0;
  bool cv_ = false;
  std::array<Cplx, 2> q0_{}, q1_{};

  // detector window and sequencer
  uint32_t wc_ = 0;
  Sums acc_{};
  bool par_last_ = false;
  bool parity_ = false;
  int seq_ = 0;

  // counter, frame lock, watchdog
  uint32_t cnt_ = 0;
  bool framed_ = false;
  uint32_t wd_ = 0;
  bool wd_expired_ = false;

  // previous-cycle inputs for the output tag
  bool prev_cfg_epoch_ = false;
  uint32_t prev_state_ = 0;
  bool prev_framed_ = false;

  std::deque<Derot> derot_;
  std::deque<Emitted> emitted_;
  std::deque<Detect> detect_;
  std::deque<Window> windows_;
};

}  // namespace osd_model

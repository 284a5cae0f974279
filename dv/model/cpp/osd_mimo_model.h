// =============================================================================
// osd_mimo_model.h : cycle model of osd_mimo
// =============================================================================

#pragma once

#include <array>
#include <deque>

#include "osd_model.h"

namespace osd_model {

constexpr int MAX_NTAPS = 21;

// osd_tr output beat, the input of osd_mimo
struct TrBeat {
  Tag tag;
  std::array<Cplx, 2 * MAX_P> x{};
  std::array<Cplx, 2 * MAX_P> y{};
};

struct MimoIn {
  bool valid = false;
  TrBeat beat;
  bool clear = false;
  bool load = false;
  bool swap = false;
  Cplx taps[4][MAX_NTAPS];
};

struct MimoWin {
  Tag tag;
  Cplx win[2][2][MAX_NTAPS];  // [pick][pol][tap]
};

struct MimoOut {
  bool eq_valid = false;
  EqBeat eq;
  bool win_valid = false;
  MimoWin win;
  bool active = false;
  bool swap_pending = false;
  bool load_ok = false;
};

class Mimo {
 public:
  Mimo(int p, int ntaps);
  MimoOut step(const MimoIn& in);
  // step split in two: registered outputs first, then the inputs
  MimoOut begin();
  void advance(const MimoIn& in);
  void reset();

 private:
  struct Entry {
    uint64_t cycle = 0;
    Tag tag;
    std::array<std::array<Cplx, 2 * MAX_P + MAX_NTAPS>, 2> ext{};  // extended samples per polarization
    bool computed = false;
    EqBeat eq;
  };

  int p_;
  int ntaps_;
  uint64_t cycle_ = 0;
  Cplx bank_[2][4][MAX_NTAPS];
  bool active_ = false;
  bool swap_pending_ = false;
  bool load_record_ = false;
  bool read_stage_valid_ = false;  // a beat in the tap-reading stage
  bool read_stage_bank_ = false;
  std::array<std::array<Cplx, MAX_NTAPS>, 2> history_{};
  std::deque<Entry> pipe_;
  MimoOut held_;
};

}  // namespace osd_model

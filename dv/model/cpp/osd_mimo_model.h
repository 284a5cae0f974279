// =============================================================================
// osd_mimo_model.h : cycle model of osd_mimo
// =============================================================================

#pragma once

#include <array>
#include <deque>

#include "osd_model.h"

namespace osd_model {

constexpr int MAX_NTAPS = 21;

// Rotator gradient taps, C - ROT_SPAN to C + ROT_SPAN
constexpr int ROT_SPAN = 1;
constexpr int ROT_TAPS = 2 * ROT_SPAN + 1;

// osd_tr output beat, the input of osd_mimo
struct TrBeat {
  Tag tag;
  std::array<Cplx, 2 * MAX_P> x{};
  std::array<Cplx, 2 * MAX_P> y{};
};

struct MimoCfg {
  uint32_t rot_step = 0;
  uint32_t rot_leak = 0;
};

struct MimoIn {
  bool valid = false;
  TrBeat beat;
  MimoCfg cfg;
  uint32_t state = 0;
  bool clear = false;
  bool cma_entry = false;
  bool load = false;
  bool swap = false;
  Cplx taps[4][MAX_NTAPS];
  bool ref_valid = false;  // dd_ref of osd_cpr
  Tag ref_tag;
  Cplx ref[2][2];          // [pick][pol]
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
  Cplx rot[2][2];  // R[q][p] in the cycle, 12 fraction bits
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
    Cplx raw[2][ROT_TAPS][2];  // input samples under the gradient taps, [pick][tap][pol]
  };

  // beat in the rotator stages
  struct RotBeat {
    uint64_t cycle = 0;  // accepted
    Tag tag;
    std::array<std::array<Cplx, 2 * MAX_P>, 2> s{};  // rotated samples per polarization
    Cplx raw[2][ROT_TAPS][2];
  };

  // pairing buffer entry
  struct Pair {
    bool valid = false;
    Tag tag;
    Cplx y[2][2];     // [pick][output pol]
    Cplx u[2][ROT_TAPS][2];  // [pick][tap][input pol]
  };

  // rotator update in flight
  struct Update {
    uint64_t cycle = 0;  // reference valid
    Cplx err[2][2];
    Cplx u[2][ROT_TAPS][2];
    Cplx grad[2][2];
    uint32_t step = 0;
  };

  void rot_reset();
  void rot_identity();
  void rot_advance(const MimoIn& in, const MimoOut& out, uint64_t c);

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

  // input rotator
  int centre_;
  int depth_;
  Cplx rot_[2][2];
  Cplx rot_next_[2][2];
  Cplx acc_[2][2];
  MimoCfg copy_;
  MimoCfg copy_next_;
  bool copy_taken_ = false;
  bool last_epoch_ = false;
  std::array<std::array<Cplx, MAX_NTAPS>, 2> raw_history_{};
  std::deque<RotBeat> rot_pipe_;
  Cplx eq_raw_[2][ROT_TAPS][2];
  std::array<Pair, 64> pairs_{};
  std::deque<Update> updates_;
};

}  // namespace osd_model

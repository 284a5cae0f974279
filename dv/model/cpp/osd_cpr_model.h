// =============================================================================
// osd_cpr_model.h : cycle model of osd_cpr
// =============================================================================

#pragma once

#include <array>
#include <deque>
#include <vector>

#include "osd_model.h"

namespace osd_model {

struct CprCfg {
  bool mod16 = false;
  uint32_t cpr_window = 32;
  uint32_t trk_step = 6;
  uint32_t trk_step_16qam = 9;
  uint32_t ft_gain = 10;
  uint32_t slip_pilots = 3;
};

struct SyncIn {
  bool valid = false;
  bool swap = false;
  uint8_t quad_x = 0;
  uint8_t quad_y = 0;
};

struct CprIn {
  bool valid = false;
  EqBeat beat;
  CprCfg cfg;
  uint32_t state = 0;
  bool clear = false;
  bool cma_entry = false;
  SyncIn sync;
};

struct DdRef {
  Tag tag;
  Cplx ref[2][2];   // [pick][pol]
};

struct CprOut {
  bool valid = false;       // cpr_beat, after the delay line
  CprBeat beat;
  bool ref_valid = false;   // dd_ref
  DdRef ref;
  int64_t ft_word = 0;
};

class Cpr {
 public:
  explicit Cpr(int p);
  CprOut step(const CprIn& in);
  // step split in two: registered outputs first, then the inputs
  CprOut begin() const;
  void advance(const CprIn& in);
  void reset();

 private:
  struct Sym {
    Cplx s[2];          // input symbol per polarization
    Cplx u[2];          // tracker output
    uint32_t m[2][16];  // phase search metrics
    Cplx g[2];          // fourth-power term
    uint32_t window;    // W of the symbol's beat
  };

  // one repair range of a MIMO polarization: symbols from first on
  struct Repair {
    int pol = 0;
    uint64_t first = 0;
    int turn = 0;
  };

  struct Beat {
    EqBeat in;
    CprCfg cfg;
    uint64_t first_sym = 0;  // arrival number of symbol 0
    uint64_t t_ready = 0;    // cycle beat b + L entered
    bool ready = false;
    bool unwrapped = false;
    int32_t phi[2][MAX_P] = {};
    int32_t advance = 0;     // T of both polarizations, ties left out
    CprBeat out;
    DdRef ref;
    Cplx z[2][MAX_P];
    bool swap = false;       // swap the output was formed with
    bool init = false;       // first beat after the unwrap init flag
    int repairs = 0;
    Repair repair[4];
  };

  // delay line entry
  struct Held {
    CprBeat out;
    uint64_t first_sym = 0;
    bool framed = false;
    bool swap = false;
  };

  void enter(const EqBeat& beat, uint64_t c);
  void form(Sym& s, uint64_t n) const;
  void identity();
  void unwrap(Beat& b);
  void finish(Beat& b);
  void log_symbol(int m, int32_t phi, int offset);
  int rule(Beat& b, int m, int n, int limit);
  void hold(const Beat& b, uint64_t c);
  void track(Beat& b);
  int32_t raw_estimate(uint64_t n, int pol, bool mod16) const;

  int p_;
  int l_;
  uint64_t cycle_ = 0;

  // symbol history since the last clear
  std::deque<Sym> syms_;
  uint64_t sym_base_ = 0;
  const Sym& sym(uint64_t n) const { return syms_[n - sym_base_]; }
  std::deque<Beat> beats_;
  uint64_t entered_ = 0;

  // control set copy
  bool have_cfg_ = false;
  bool epoch_ = false;
  CprCfg cfg_;

  // polarization tracker, Jacc and J16 by cycle
  // taps d = -1, 0, +1 at index d + 1
  int64_t jacc_[3][2][2][2];    // [d][p][q][re, im]
  int64_t j16_[3][2][2][2];
  int64_t j16_next_[3][2][2][2];

  // unwrapper
  bool init_ = true;
  int32_t psi_last_[2] = {0, 0};
  int32_t phi_last_[2] = {0, 0};

  // frame sync latches
  bool swap_ = false;
  uint8_t quad_[2] = {0, 0};

  // reference slip rule per MIMO polarization
  void clear_slip();
  void clear_rule();
  int turn_[2] = {0, 0};
  int32_t phi_ref_[2] = {0, 0};
  bool ref_ok_[2] = {false, false};
  int32_t phi_prev_[2] = {0, 0};   // unwrapped phase of the last symbol
  int log_[2][4] = {};             // offsets of up1, up3, dn1, dn3, 0 for none
  int cnt_[2] = {0, 0};
  int last_[2] = {0, 0};
  bool pend_[2] = {false, false};
  int pdir_[2] = {0, 0};

  // delay line and the cpr_beat register
  int d_;
  std::deque<Held> line_;
  CprBeat out_reg_;
  uint64_t out_cycle_ = ~0ull;

  int64_t ft_word_ = 0;
};

}  // namespace osd_model

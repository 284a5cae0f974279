// =============================================================================
// osd_top_model.h : chained cycle model of osd_top
// =============================================================================

#pragma once

#include <array>
#include <memory>
#include <vector>

#include "osd_lane.h"

namespace osd_model {

struct TopIn {
  bool in_reset = false;  // the synchronized reset of the cycle
  std::array<InBeat, MAX_NSC> beat{};
  ApbIn apb;
};

class Top {
 public:
  Top(int nsc, int p, int ntaps, int slot_cycles, int lead);
  // one clock cycle; the outputs below are those of the cycle
  void step(const TopIn& in);

  int nsc() const { return nsc_; }
  int p() const { return p_; }
  const DemapOut& out(int c) const { return lanes_[c].out(); }
  int state(int c) const { return ctx_out_.ctl[c].state; }
  uint64_t cycle() const { return cycle_; }

 private:
  void reset();

  int nsc_;
  int p_;
  bool in_reset_ = true;
  uint64_t cycle_ = 0;
  Regs regs_;
  Ctx ctx_;
  Upd upd_;
  Acq acq_;
  std::vector<Lane> lanes_;
  CtxOut ctx_out_;
};

}  // namespace osd_model

// =============================================================================
// osd_lane.h : lane units of one subcarrier in series
// =============================================================================

#pragma once

#include "osd_cpr_model.h"
#include "osd_ctx_model.h"
#include "osd_demap_model.h"
#include "osd_mimo_model.h"
#include "osd_model.h"
#include "osd_regs_model.h"
#include "osd_tr_model.h"
#include "osd_upd_model.h"
#include "osd_acq_model.h"

namespace osd_model {

// Inputs of the lane from the shared units and the register file
struct LaneCtl {
  const ActiveCfg* cfg = nullptr;
  bool cfg_epoch = false;
  uint32_t watchdog_limit = 0;
  CtlOut ctl;
  CntOut cnt;
  const UpdCtxOut* upd = nullptr;
  SyncOut sync;
};

class Lane {
 public:
  Lane(int p, int ntaps);
  void reset();

  // registered outputs of osd_tr, osd_mimo and osd_cpr
  void begin();
  // osd_demap in one step, every input of it being known after begin
  void demap(const LaneCtl& in);
  // ctl.lol of the cycle, known once osd_ctx has taken the lane events
  void demap_lol(bool lol) { demap_.set_lol(lol); }
  // inputs of osd_tr, osd_mimo and osd_cpr
  void advance(const InBeat& beat, const LaneCtl& in);

  const TrOut& tr() const { return tr_out_; }
  const MimoOut& mimo() const { return mimo_out_; }
  const CprOut& cpr() const { return cpr_out_; }
  const DemapOut& out() const { return demap_out_; }

 private:
  int p_;
  Tr tr_;
  Mimo mimo_;
  Cpr cpr_;
  Demap demap_;
  TrOut tr_out_;
  MimoOut mimo_out_;
  CprOut cpr_out_;
  DemapOut demap_out_;
};

}  // namespace osd_model

// =============================================================================
// osd_top_model.cpp : chained cycle model of osd_top
// =============================================================================

#include "osd_top_model.h"

namespace osd_model {

Top::Top(int nsc, int p, int ntaps, int slot_cycles, int lead)
    : nsc_(nsc),
      p_(p),
      regs_(nsc, p, ntaps, slot_cycles),
      ctx_(nsc, slot_cycles, lead),
      upd_(nsc, p, ntaps, slot_cycles, lead),
      acq_(nsc, p) {
  for (int c = 0; c < nsc; c++) lanes_.emplace_back(p, ntaps);
}

void Top::reset() {
  regs_.reset();
  ctx_.reset();
  upd_.reset();
  acq_.reset();
  for (Lane& lane : lanes_) lane.reset();
  ctx_out_ = CtxOut();
}

// Every unit shows its registered outputs first. osd_ctx also decodes the
// engine mode from the active set, and osd_upd drives bank_req.load from
// the osd_mimo response of the same cycle, so osd_upd, osd_acq and osd_demap
// are stepped whole once the others have begun. The inputs then reach every
// unit that was only begun.
void Top::step(const TopIn& in) {
  cycle_++;
  if (in.in_reset) {
    if (!in_reset_) reset();
    in_reset_ = true;
    for (Lane& lane : lanes_) lane.reset();
    return;
  }
  in_reset_ = false;

  // registered outputs
  const RegsOut r = regs_.begin();
  ctx_out_ = ctx_.begin(r.glb, r.ctx_cfg, r.reset_req);
  const CtxOut& co = ctx_out_;
  for (Lane& lane : lanes_) lane.begin();

  // osd_upd
  UpdIn ui;
  ui.sched = co.sched;
  for (int c = 0; c < nsc_; c++) {
    const Lane& lane = lanes_[c];
    UpdCtxIn& u = ui.ctx[c];
    u.cfg = r.ctx_cfg[c];
    u.ctl = co.ctl[c];
    u.cmd = co.cmd[c];
    u.win_valid = lane.mimo().win_valid;
    u.win_tag = lane.mimo().win.tag;
    for (int q = 0; q < 2; q++)
      for (int pol = 0; pol < 2; pol++)
        for (int k = 0; k < UPD_MAX_NTAPS; k++) u.win[q][pol][k] = lane.mimo().win.win[q][pol][k];
    u.ref_valid = lane.cpr().ref_valid;
    u.ref_tag = lane.cpr().ref.tag;
    for (int q = 0; q < 2; q++)
      for (int pol = 0; pol < 2; pol++) u.ref[q][pol] = lane.cpr().ref.ref[q][pol];
    u.load_ok = lane.mimo().load_ok;
    u.bank_active = lane.mimo().active;
    u.ted_parity = lane.tr().ted_parity;
  }
  const UpdOut uo = upd_.step(ui);

  // osd_acq
  AcqIn ai;
  ai.glb = r.glb;
  for (int c = 0; c < nsc_; c++) {
    const Lane& lane = lanes_[c];
    AcqCtxIn& a = ai.ctx[c];
    a.ctl = co.ctl[c];
    a.foe_req = co.foe_req[c];
    a.eq_valid = lane.mimo().eq_valid;
    a.eq_x = lane.mimo().eq.x;
    a.cpr_valid = lane.cpr().valid;
    a.cpr_beat_idx = lane.cpr().beat.tag.beat_idx;
    a.cpr_nco_epoch = lane.cpr().beat.tag.nco_epoch;
    a.nco_epoch = static_cast<int>(lane.tr().nco_epoch);
    a.quad_x = lane.cpr().beat.quad_x;
    a.quad_y = lane.cpr().beat.quad_y;
    a.dc = uo.ctx[c].dc;
    a.sing_check = co.sing_check[c];
    a.sync_thresh = r.cfg[c].sync_thresh;
  }
  const AcqOut ao = acq_.step(ai);

  // osd_demap, then the inputs of the lane units
  std::array<LaneCtl, MAX_NSC> lc{};
  for (int c = 0; c < nsc_; c++) {
    LaneCtl& l = lc[c];
    l.cfg = &r.cfg[c];
    l.cfg_epoch = r.cfg_epoch[c];
    l.watchdog_limit = r.watchdog_limit;
    l.ctl = co.ctl[c];
    l.cnt = co.cnt[c];
    l.upd = &uo.ctx[c];
    l.sync = ao.sync[c];
    lanes_[c].demap(l);
    lanes_[c].advance(in.beat[c], l);
  }

  // osd_ctx
  CtxIn ci;
  ci.glb = r.glb;
  ci.cfg = r.ctx_cfg;
  ci.foe_rsp = ao.foe_rsp;
  for (int c = 0; c < nsc_; c++) {
    const Lane& lane = lanes_[c];
    const DemapOut& d = lane.out();
    ci.reset_req[c] = r.reset_req[c];
    LaneEvt& e = ci.evt[c];
    e.sf_closed = d.sf_closed;
    e.llr_open = d.llr_open;
    e.hdr_miss = d.hdr_miss;
    e.snr_low = d.snr_low;
    e.snr_win_done = d.win_done;
    e.snr_win_pass = d.win_pass;
    e.buf_error = lane.tr().buf_error;
    e.wd_expired = lane.tr().wd_expired;
    ci.slot_done[c] = uo.ctx[c].slot_done;
    ci.err_energy[c] = uo.ctx[c].err_energy;
    ci.updates[c] = uo.ctx[c].updates;
    ci.spread[c] = uo.ctx[c].spread;
    ci.freq_done[c] = uo.ctx[c].freq_done;
    ci.sync_valid[c] = ao.sync[c].valid;
    ci.hdr_sf_miss[c] = ao.hdr_sf_miss[c];
    ci.hdr_shift[c] = static_cast<uint32_t>(ao.hdr_shift[c]) & 3;
    ci.sing_done[c] = ao.sing_done[c];
    ci.sing_flag[c] = ao.sing_flag[c];
  }
  ctx_.advance(ci);
  for (int c = 0; c < nsc_; c++) lanes_[c].demap_lol(ctx_.lol()[c]);

  // osd_regs
  RegsIn ri;
  ri.apb = in.apb;
  ri.table_take = co.table_take;
  for (int c = 0; c < nsc_; c++) {
    ri.sf_boundary[c] = lanes_[c].tr().sf_boundary;
    ri.wd_expired[c] = lanes_[c].tr().wd_expired;
    ri.state[c] = co.ctl[c].state;
  }
  regs_.advance(ri);
}

}  // namespace osd_model

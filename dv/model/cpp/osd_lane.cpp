// =============================================================================
// osd_lane.cpp : lane units of one subcarrier in series
// =============================================================================

#include "osd_lane.h"

namespace osd_model {

Lane::Lane(int p, int ntaps) : p_(p), tr_(p), mimo_(p, ntaps), cpr_(p), demap_(p) {}

void Lane::reset() {
  tr_.reset();
  mimo_.reset();
  cpr_.reset();
  demap_.reset();
  tr_out_ = TrOut();
  mimo_out_ = MimoOut();
  cpr_out_ = CprOut();
  demap_out_ = DemapOut();
}

void Lane::begin() {
  tr_out_ = tr_.begin();
  mimo_out_ = mimo_.begin();
  cpr_out_ = cpr_.begin();
}

void Lane::demap(const LaneCtl& in) {
  const ActiveCfg& a = *in.cfg;
  DemapIn d;
  d.valid = cpr_out_.valid;
  d.beat = cpr_out_.beat;
  d.cfg.mod16 = a.mod16;
  d.cfg.llr_scale = a.llr_scale;
  d.cfg.llr_scale_16qam = a.llr_scale_16qam;
  d.cfg.snr_thresh = a.snr_thresh;
  d.cfg.hdr_thresh = a.hdr_thresh;
  d.state = static_cast<uint32_t>(in.ctl.state);
  d.clear = in.ctl.clear;
  d.clear_pending = in.ctl.clear_pending;
  d.cma_entry = in.ctl.cma_entry;
  d.snr_win_start = in.ctl.snr_win_start;
  d.lock_count = in.cnt.lock_count;
  d.lol_count = in.cnt.lol_count;
  d.buf_error = tr_out_.buf_error;
  d.wd_expired = tr_out_.wd_expired;
  demap_out_ = demap_.step(d);
}

void Lane::advance(const InBeat& beat, const LaneCtl& in) {
  const ActiveCfg& a = *in.cfg;
  const UpdCtxOut& u = *in.upd;

  // osd_tr
  TrIn t;
  t.valid = beat.valid;
  for (int i = 0; i < 2 * p_; i++) {
    t.x[i] = beat.x[i];
    t.y[i] = beat.y[i];
  }
  t.cfg.tr_kp = a.tr_kp;
  t.cfg.tr_ki = a.tr_ki;
  t.cfg.tr_kp_acq = a.tr_kp_acq;
  t.cfg.tr_ki_acq = a.tr_ki_acq;
  t.cfg.cent_kp = a.cent_kp;
  t.cfg.cent_ki = a.cent_ki;
  t.cfg.ted_window = a.ted_window;
  t.cfg.ted_det_shift = a.ted_det_shift;
  t.cfg_epoch = in.cfg_epoch;
  t.watchdog_limit = in.watchdog_limit;
  t.state = static_cast<uint32_t>(in.ctl.state);
  t.clear = in.ctl.clear;
  t.cma_entry = in.ctl.cma_entry;
  t.parity_flip = in.ctl.parity_flip;
  t.nco_wr = u.nco_wr;
  t.nco_word = u.nco_word;
  t.cent_valid = u.cent_valid;
  t.centroid = u.centroid;
  t.ft_word = static_cast<int32_t>(cpr_out_.ft_word);
  t.sync_valid = in.sync.valid;
  t.sync_beat_idx = static_cast<uint32_t>(in.sync.beat_idx);
  t.sync_offset = static_cast<uint32_t>(in.sync.offset);
  tr_.advance(t);

  // osd_mimo
  MimoIn m;
  m.valid = tr_out_.valid;
  m.beat = tr_out_.beat;
  m.cfg.rot_step = a.rot_step;
  m.cfg.rot_leak = a.rot_leak;
  m.state = static_cast<uint32_t>(in.ctl.state);
  m.clear = in.ctl.clear;
  m.cma_entry = in.ctl.cma_entry;
  m.ref_valid = cpr_out_.ref_valid;
  m.ref_tag = cpr_out_.ref.tag;
  for (int i = 0; i < 2; i++)
    for (int o = 0; o < 2; o++) m.ref[i][o] = cpr_out_.ref.ref[i][o];
  m.load = u.load;
  m.swap = u.swap;
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < MAX_NTAPS; k++) m.taps[f][k] = u.taps[f][k];
  mimo_.advance(m);

  // osd_cpr
  CprIn c;
  c.valid = mimo_out_.eq_valid;
  c.beat = mimo_out_.eq;
  c.cfg.mod16 = a.mod16;
  c.cfg.cpr_window = a.cpr_window;
  c.cfg.trk_step = a.trk_step;
  c.cfg.trk_step_16qam = a.trk_step_16qam;
  c.cfg.ft_gain = a.ft_gain;
  c.cfg.slip_pilots = a.slip_pilots;
  c.state = static_cast<uint32_t>(in.ctl.state);
  c.clear = in.ctl.clear;
  c.cma_entry = in.ctl.cma_entry;
  c.sync.valid = in.sync.valid;
  c.sync.swap = in.sync.swap;
  c.sync.quad_x = static_cast<uint8_t>(in.sync.quad_x);
  c.sync.quad_y = static_cast<uint8_t>(in.sync.quad_y);
  cpr_.advance(c);
}

void pack_status(const StatusRecord& r, uint32_t out[4]) {
  uint32_t w0 = (r.sf_count & 0xffff) | ((r.state & 7) << 16) | (uint32_t(r.framed) << 19) |
                (uint32_t(r.cut) << 20) | (uint32_t(r.hdr_miss) << 21) | (uint32_t(r.mod16) << 22) |
                ((r.hdr_matches & 0xff) << 24);
  uint32_t w1 = (uint32_t(r.snr) & 0xffff) | ((r.slip_count & 0xffff) << 16);
  uint32_t w2 = (r.slips & 0xff) | ((r.err_flags & 0xff) << 8) | ((r.lock_count & 0xffff) << 16);
  uint32_t w3 = (r.lol_count & 0xffff) | ((r.gain & 0xffff) << 16);
  out[0] = w0;
  out[1] = w1;
  out[2] = w2;
  out[3] = w3;
}

}  // namespace osd_model

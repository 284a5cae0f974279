// =============================================================================
// osd_dpi.cpp : DPI-C glue between the testbench and the model
// =============================================================================

#include <cstdint>
#include <deque>
#include <memory>

#include <svdpi.h>

#include <sstream>
#include <string>

#include "osd_cpr_model.h"
#include "osd_demap_model.h"
#include "osd_mimo_model.h"
#include "osd_tr_model.h"
#include "osd_model.h"

namespace {

// Bit i of a DPI bit vector
uint32_t get_bits(const svBitVecVal* v, int lsb, int width) {
  uint32_t out = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    out |= ((v[b / 32] >> (b % 32)) & 1u) << i;
  }
  return out;
}

void put_bits(svBitVecVal* v, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t mask = 1u << (b % 32);
    if ((value >> i) & 1u) v[b / 32] |= mask;
    else v[b / 32] &= ~mask;
  }
}

}  // namespace


// -----------------------------------------------------------------------------
// osd_demap model, one per lane, stepped by the probe bound to osd_demap
// -----------------------------------------------------------------------------
namespace {

struct DemapLane {
  std::unique_ptr<osd_model::Demap> model;
  std::deque<osd_model::LlrBeat> llr;
  std::deque<osd_model::StatusRecord> sts;
  int p = 0;
  int prev_state = 0;
  bool lol = false;  // ctl.lol passed for the next step
};

DemapLane demap_lanes[4];

void pack_llr(const osd_model::LlrBeat& beat, int p, svBitVecVal* tdata, svBitVecVal* tuser, svBit* tlast) {
  for (int w = 0; w < 12; w++) tdata[w] = 0;
  for (int j = 0; j < p; j++)
    for (int q = 0; q < 2; q++)
      for (int b = 0; b < 4; b++)
        put_bits(tdata, 48 * j + 24 * q + 6 * b, 6, static_cast<uint32_t>(beat.llr[j][q][b]) & 0x3f);
  tuser[0] = 0;
  uint32_t user = beat.payload | (uint32_t(beat.mod16) << p) | (uint32_t(beat.sof) << (p + 1)) |
                  (uint32_t(beat.cut) << (p + 2));
  put_bits(tuser, 0, 11, user);
  *tlast = beat.last ? 1 : 0;
}

}  // namespace

extern "C" {

void osd_dm_attach(int lane, int p) {
  demap_lanes[lane].model = std::make_unique<osd_model::Demap>(p);
  demap_lanes[lane].p = p;
  demap_lanes[lane].llr.clear();
  demap_lanes[lane].sts.clear();
  demap_lanes[lane].prev_state = 0;
  demap_lanes[lane].lol = false;
}

int osd_dm_attached(int lane) { return demap_lanes[lane].model ? 1 : 0; }

void osd_dm_reset(int lane) {
  if (demap_lanes[lane].model) demap_lanes[lane].model->reset();
  demap_lanes[lane].llr.clear();
  demap_lanes[lane].sts.clear();
  demap_lanes[lane].prev_state = 0;
  demap_lanes[lane].lol = false;
}

// ctl.lol of the coming step, kept out of osd_dm_step's argument list
void osd_dm_lol(int lane, int lol) { demap_lanes[lane].lol = lol != 0; }

void osd_dm_step(int lane, int valid, int beat_idx, int sof, int cfg_epoch, int framed, int track, int slip,
                 int slip_repaired,
                 const svBitVecVal* xs, const svBitVecVal* ys, int mod16, int llr_scale, int llr_scale_16qam, int snr_thresh,
                 int hdr_thresh, int state, int clear, int clear_pending, int snr_win_start, int lock_count,
                 int lol_count,
                 int buf_error, int wd_expired, svBit* llr_valid, svBitVecVal* llr_tdata, svBitVecVal* llr_tuser,
                 svBit* llr_tlast, svBit* sts_valid, svBitVecVal* sts_tdata, svBit* win_done, svBit* win_pass) {
  DemapLane& dl = demap_lanes[lane];
  osd_model::DemapIn in;
  in.valid = valid != 0;
  in.beat.tag.beat_idx = beat_idx;
  in.beat.tag.sof = sof != 0;
  in.beat.tag.cfg_epoch = cfg_epoch != 0;
  in.beat.tag.framed = framed != 0;
  in.beat.tag.track = track != 0;
  in.beat.slip = slip != 0;
  in.beat.slip_repaired = slip_repaired != 0;
  for (int j = 0; j < dl.p; j++) {
    uint32_t wx = get_bits(xs, 24 * j, 24);
    uint32_t wy = get_bits(ys, 24 * j, 24);
    in.beat.x[j] = osd_model::Cplx(osd_model::sext(wx >> 12, 12), osd_model::sext(wx & 0xfff, 12));
    in.beat.y[j] = osd_model::Cplx(osd_model::sext(wy >> 12, 12), osd_model::sext(wy & 0xfff, 12));
  }
  in.cfg.mod16 = mod16 != 0;
  in.cfg.llr_scale = static_cast<uint32_t>(llr_scale) & 0xff;
  in.cfg.llr_scale_16qam = static_cast<uint32_t>(llr_scale_16qam) & 0xff;
  in.cfg.snr_thresh = static_cast<int32_t>(osd_model::sext(static_cast<uint32_t>(snr_thresh), 16));
  in.cfg.hdr_thresh = static_cast<uint32_t>(hdr_thresh) & 0xff;
  in.state = static_cast<uint32_t>(state);
  in.clear = clear != 0;
  in.clear_pending = clear_pending != 0;
  in.snr_win_start = snr_win_start != 0;
  in.lol = dl.lol;
  dl.lol = false;

  // The probe does not pass ctl.cma_entry. It is high exactly in the first
  // cycle that shows CMA, because no entry to CMA starts from CMA.
  in.cma_entry = state == osd_model::Demap::STATE_CMA && dl.prev_state != osd_model::Demap::STATE_CMA;
  dl.prev_state = state;
  in.lock_count = static_cast<uint32_t>(lock_count) & 0xffff;
  in.lol_count = static_cast<uint32_t>(lol_count) & 0xffff;
  in.buf_error = buf_error != 0;
  in.wd_expired = wd_expired != 0;

  osd_model::DemapOut out = dl.model->step(in);
  *llr_valid = out.llr_valid;
  pack_llr(out.llr, dl.p, llr_tdata, llr_tuser, llr_tlast);
  *sts_valid = out.sts_valid;
  uint32_t words[4] = {0, 0, 0, 0};
  if (out.sts_valid) osd_model::pack_status(out.sts, words);
  for (int w = 0; w < 4; w++) sts_tdata[w] = words[w];
  *win_done = out.win_done;
  *win_pass = out.win_pass;
  if (out.llr_valid) dl.llr.push_back(out.llr);
  if (out.sts_valid) dl.sts.push_back(out.sts);
}

int osd_dm_pop_llr(int lane, svBitVecVal* tdata, svBitVecVal* tuser, svBit* tlast) {
  DemapLane& dl = demap_lanes[lane];
  if (dl.llr.empty()) return 0;
  pack_llr(dl.llr.front(), dl.p, tdata, tuser, tlast);
  dl.llr.pop_front();
  return 1;
}

int osd_dm_pop_sts(int lane, svBitVecVal* tdata) {
  DemapLane& dl = demap_lanes[lane];
  if (dl.sts.empty()) return 0;
  uint32_t words[4];
  osd_model::pack_status(dl.sts.front(), words);
  for (int w = 0; w < 4; w++) tdata[w] = words[w];
  dl.sts.pop_front();
  return 1;
}

}  // extern "C"

// -----------------------------------------------------------------------------
// osd_cpr model, one per lane, stepped and compared by the probe
// -----------------------------------------------------------------------------
namespace {

struct CprLane {
  std::unique_ptr<osd_model::Cpr> model;
  int p = 0;
};

CprLane cpr_lanes[4];
std::string message;

osd_model::Tag unpack_tag(int v) {
  osd_model::Tag t;
  t.beat_idx = v & 0xfff;
  t.sof = (v >> 12) & 1;
  t.cfg_epoch = (v >> 13) & 1;
  t.nco_epoch = (v >> 14) & 7;
  t.framed = (v >> 17) & 1;
  t.track = (v >> 18) & 1;
  t.bank = (v >> 19) & 1;
  return t;
}

int pack_tag(const osd_model::Tag& t) {
  return (t.beat_idx & 0xfff) | (int(t.sof) << 12) | (int(t.cfg_epoch) << 13) | ((t.nco_epoch & 7) << 14) |
         (int(t.framed) << 17) | (int(t.track) << 18) | (int(t.bank) << 19);
}

osd_model::Cplx sym24(const svBitVecVal* v, int index) {
  uint32_t w = get_bits(v, 24 * index, 24);
  return osd_model::Cplx(osd_model::sext(w >> 12, 12), osd_model::sext(w & 0xfff, 12));
}

std::string cplx(const osd_model::Cplx& c) {
  std::ostringstream s;
  s << "(" << c.re << "," << c.im << ")";
  return s.str();
}

}  // namespace

extern "C" {

const char* osd_model_message() { return message.c_str(); }

void osd_cpr_attach(int lane, int p) {
  cpr_lanes[lane].model = std::make_unique<osd_model::Cpr>(p);
  cpr_lanes[lane].p = p;
}

void osd_cpr_reset(int lane) {
  if (cpr_lanes[lane].model) cpr_lanes[lane].model->reset();
}

// Steps the model one cycle and compares the unit outputs of the cycle.
// Returns 0 when they match, bit 0 for a beat or reference difference and
// bit 1 for an ft_word difference; the message says what differs.
int osd_cpr_step(int lane, int valid, int tag, const svBitVecVal* xs, const svBitVecVal* ys, int mod16, int window,
                 int trk_step, int trk_step_16qam, int ft_gain, int slip_pilots, int state, int clear, int cma_entry, int sync_valid, int sync_swap,
                 int sync_quad_x, int sync_quad_y, int out_valid, int out_tag, const svBitVecVal* out_xs,
                 const svBitVecVal* out_ys, int out_quad_x, int out_quad_y, int out_slip,
                 int out_slip_repaired, int ref_valid,
                 int ref_tag, const svBitVecVal* ref_rot, int ft_word) {
  CprLane& cl = cpr_lanes[lane];
  int p = cl.p;
  osd_model::CprIn in;
  in.valid = valid != 0;
  in.beat.tag = unpack_tag(tag);
  for (int j = 0; j < p; j++) {
    in.beat.x[j] = sym24(xs, j);
    in.beat.y[j] = sym24(ys, j);
  }
  in.cfg.mod16 = mod16 != 0;
  in.cfg.cpr_window = static_cast<uint32_t>(window);
  in.cfg.trk_step = static_cast<uint32_t>(trk_step);
  in.cfg.trk_step_16qam = static_cast<uint32_t>(trk_step_16qam);
  in.cfg.ft_gain = static_cast<uint32_t>(ft_gain);
  in.cfg.slip_pilots = static_cast<uint32_t>(slip_pilots);
  in.state = static_cast<uint32_t>(state);
  in.clear = clear != 0;
  in.cma_entry = cma_entry != 0;
  in.sync.valid = sync_valid != 0;
  in.sync.swap = sync_swap != 0;
  in.sync.quad_x = static_cast<uint8_t>(sync_quad_x);
  in.sync.quad_y = static_cast<uint8_t>(sync_quad_y);

  osd_model::CprOut out = cl.model->step(in);
  std::ostringstream err;
  int ft_differs = static_cast<uint32_t>(out.ft_word) != static_cast<uint32_t>(ft_word);
  std::ostringstream ft;
  if (ft_differs) ft << " ft_word " << ft_word << " model " << static_cast<int32_t>(out.ft_word) << ";";
  if ((out_valid != 0) != out.valid || (ref_valid != 0) != out.ref_valid) {
    err << " valid " << out_valid << "/" << ref_valid << " model " << out.valid << "/" << out.ref_valid << ";";
  }
  if (out.valid && (out_valid != 0)) {
    int exp_tag = pack_tag(out.beat.tag);
    if (out_tag != exp_tag) err << " tag " << out_tag << " model " << exp_tag << ";";
    for (int j = 0; j < p; j++) {
      if (!(sym24(out_xs, j) == out.beat.x[j]))
        err << " x[" << j << "] " << cplx(sym24(out_xs, j)) << " model " << cplx(out.beat.x[j]) << ";";
      if (!(sym24(out_ys, j) == out.beat.y[j]))
        err << " y[" << j << "] " << cplx(sym24(out_ys, j)) << " model " << cplx(out.beat.y[j]) << ";";
      int qx = (out_quad_x >> (2 * j)) & 3;
      int qy = (out_quad_y >> (2 * j)) & 3;
      if (qx != out.beat.quad_x[j] || qy != out.beat.quad_y[j])
        err << " quad[" << j << "] " << qx << "," << qy << " model " << int(out.beat.quad_x[j]) << ","
            << int(out.beat.quad_y[j]) << ";";
    }
    if ((out_slip != 0) != out.beat.slip) err << " slip " << out_slip << " model " << out.beat.slip << ";";
    if ((out_slip_repaired != 0) != out.beat.slip_repaired)
      err << " slip_repaired " << out_slip_repaired << " model " << out.beat.slip_repaired << ";";
  }
  if (out.ref_valid && (ref_valid != 0)) {
    int exp_tag = pack_tag(out.ref.tag);
    if (ref_tag != exp_tag) err << " ref tag " << ref_tag << " model " << exp_tag << ";";
    for (int i = 0; i < 2; i++)
      for (int q = 0; q < 2; q++) {
        osd_model::Cplx r = sym24(ref_rot, 2 * i + q);
        if (!(r == out.ref.ref[i][q]))
          err << " ref[" << i << "][" << q << "] " << cplx(r) << " model " << cplx(out.ref.ref[i][q]) << ";";
      }
  }
  // ft_word is reported apart, so that the open question of its polarization
  // does not hide the beat comparison
  message = err.str() + ft.str();
  return (err.str().empty() ? 0 : 1) | (ft_differs ? 2 : 0);
}

}  // extern "C"

// -----------------------------------------------------------------------------
// osd_mimo model, one per lane, stepped and compared by the probe
// -----------------------------------------------------------------------------
namespace {

struct MimoLane {
  std::unique_ptr<osd_model::Mimo> model;
  int p = 0;
  int ntaps = 0;
};

MimoLane mimo_lanes[4];

osd_model::Cplx field(const svBitVecVal* v, int index, int width) {
  uint32_t w = get_bits(v, 2 * width * index, 2 * width);
  return osd_model::Cplx(osd_model::sext(w >> width, width), osd_model::sext(w & ((1u << width) - 1), width));
}

}  // namespace

extern "C" {

void osd_mimo_attach(int lane, int p, int ntaps) {
  mimo_lanes[lane].model = std::make_unique<osd_model::Mimo>(p, ntaps);
  mimo_lanes[lane].p = p;
  mimo_lanes[lane].ntaps = ntaps;
}

void osd_mimo_reset(int lane) {
  if (mimo_lanes[lane].model) mimo_lanes[lane].model->reset();
}

int osd_mimo_step(int lane, int valid, int tag, const svBitVecVal* xs, const svBitVecVal* ys, int clear, int load,
                  int swap, const svBitVecVal* taps, int rot_cfg, int state, int cma_entry, int ref_valid,
                  int ref_tag, const svBitVecVal* refs, int eq_valid, int eq_tag, const svBitVecVal* eq_xs,
                  const svBitVecVal* eq_ys, int win_valid, int win_tag, const svBitVecVal* win, int active,
                  int swap_pending, int load_ok) {
  MimoLane& ml = mimo_lanes[lane];
  int p = ml.p;
  int ntaps = ml.ntaps;
  osd_model::MimoIn in;
  in.valid = valid != 0;
  in.beat.tag = unpack_tag(tag);
  for (int i = 0; i < 2 * p; i++) {
    in.beat.x[i] = field(xs, i, 10);
    in.beat.y[i] = field(ys, i, 10);
  }
  in.clear = clear != 0;
  in.load = load != 0;
  in.swap = swap != 0;
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < ntaps; k++) in.taps[f][k] = field(taps, f * ntaps + k, 12);
  in.cfg.rot_step = static_cast<uint32_t>(rot_cfg & 0x1f);
  in.cfg.rot_leak = static_cast<uint32_t>((rot_cfg >> 8) & 0x1f);
  in.state = static_cast<uint32_t>(state);
  in.cma_entry = cma_entry != 0;
  in.ref_valid = ref_valid != 0;
  in.ref_tag = unpack_tag(ref_tag);
  for (int pick = 0; pick < 2; pick++)
    for (int pol = 0; pol < 2; pol++) in.ref[pick][pol] = field(refs, pick * 2 + pol, 12);

  osd_model::MimoOut out = ml.model->step(in);
  std::ostringstream err;
  if ((active != 0) != out.active || (swap_pending != 0) != out.swap_pending || (load_ok != 0) != out.load_ok)
    err << " bank_rsp active/swap_pending/load_ok " << active << swap_pending << load_ok << " model "
        << out.active << out.swap_pending << out.load_ok << ";";
  if ((eq_valid != 0) != out.eq_valid) {
    err << " eq valid " << eq_valid << " model " << out.eq_valid << ";";
  } else if (out.eq_valid) {
    if (eq_tag != pack_tag(out.eq.tag)) err << " eq tag " << eq_tag << " model " << pack_tag(out.eq.tag) << ";";
    for (int j = 0; j < p; j++) {
      if (!(field(eq_xs, j, 12) == out.eq.x[j]))
        err << " X[" << j << "] " << cplx(field(eq_xs, j, 12)) << " model " << cplx(out.eq.x[j]) << ";";
      if (!(field(eq_ys, j, 12) == out.eq.y[j]))
        err << " Y[" << j << "] " << cplx(field(eq_ys, j, 12)) << " model " << cplx(out.eq.y[j]) << ";";
    }
  }
  if ((win_valid != 0) != out.win_valid) {
    err << " win valid " << win_valid << " model " << out.win_valid << ";";
  } else if (out.win_valid) {
    if (win_tag != pack_tag(out.win.tag)) err << " win tag " << win_tag << " model " << pack_tag(out.win.tag) << ";";
    for (int pick = 0; pick < 2; pick++)
      for (int pol = 0; pol < 2; pol++)
        for (int k = 0; k < ntaps; k++) {
          osd_model::Cplx v = field(win, (pick * 2 + pol) * ntaps + k, 10);
          if (!(v == out.win.win[pick][pol][k]))
            err << " win[" << pick << "][" << pol << "][" << k << "] " << cplx(v) << " model "
                << cplx(out.win.win[pick][pol][k]) << ";";
        }
  }
  message = err.str();
  return message.empty() ? 0 : 1;
}

}  // extern "C"

// -----------------------------------------------------------------------------
// osd_tr model, one per lane, stepped and compared by the probe
// -----------------------------------------------------------------------------
namespace {

struct TrLane {
  std::unique_ptr<osd_model::Tr> model;
  int p = 0;
};

TrLane tr_lanes[4];

}  // namespace

extern "C" {

void osd_tr_attach(int lane, int p) {
  tr_lanes[lane].model = std::make_unique<osd_model::Tr>(p);
  tr_lanes[lane].p = p;
}

void osd_tr_reset(int lane) {
  if (tr_lanes[lane].model) tr_lanes[lane].model->reset();
}

int osd_tr_step(int lane, int valid, const svBitVecVal* xs, const svBitVecVal* ys, int kp, int ki, int kp_acq,
                int ki_acq, int cent_kp, int cent_ki, int ted_window, int ted_det_shift, int cfg_epoch, int watchdog_limit, int state, int clear, int cma_entry,
                int parity_flip, int nco_wr, int nco_word, int cent_valid, int centroid, int ft_word, int sync_valid,
                int sync_beat_idx, int sync_offset, int out_valid, int out_tag, const svBitVecVal* out_xs,
                const svBitVecVal* out_ys, int sf_boundary, int buf_error, int wd_expired, int framed,
                int out_nco_word, int out_ted_parity) {
  TrLane& tl = tr_lanes[lane];
  int p = tl.p;
  osd_model::TrIn in;
  in.valid = valid != 0;
  for (int i = 0; i < 2 * p; i++) {
    in.x[i] = field(xs, i, 9);
    in.y[i] = field(ys, i, 9);
  }
  in.cfg.tr_kp = static_cast<uint32_t>(kp);
  in.cfg.tr_ki = static_cast<uint32_t>(ki);
  in.cfg.tr_kp_acq = static_cast<uint32_t>(kp_acq);
  in.cfg.tr_ki_acq = static_cast<uint32_t>(ki_acq);
  in.cfg.cent_kp = static_cast<uint32_t>(cent_kp);
  in.cfg.cent_ki = static_cast<uint32_t>(cent_ki);
  in.cfg.ted_window = static_cast<uint32_t>(ted_window);
  in.cfg.ted_det_shift = static_cast<uint32_t>(ted_det_shift);
  in.cfg_epoch = cfg_epoch != 0;
  in.watchdog_limit = static_cast<uint32_t>(watchdog_limit);
  in.state = static_cast<uint32_t>(state);
  in.clear = clear != 0;
  in.cma_entry = cma_entry != 0;
  in.parity_flip = parity_flip != 0;
  in.nco_wr = nco_wr != 0;
  in.nco_word = static_cast<uint32_t>(nco_word);
  in.cent_valid = cent_valid != 0;
  in.centroid = static_cast<int32_t>(osd_model::sext(static_cast<uint32_t>(centroid), 12));
  in.ft_word = ft_word;
  in.sync_valid = sync_valid != 0;
  in.sync_beat_idx = static_cast<uint32_t>(sync_beat_idx);
  in.sync_offset = static_cast<uint32_t>(sync_offset);

  osd_model::TrOut out = tl.model->step(in);
  std::ostringstream err;
  if ((buf_error != 0) != out.buf_error) err << " buf_error " << buf_error << " model " << out.buf_error << ";";
  if ((wd_expired != 0) != out.wd_expired) err << " wd_expired " << wd_expired << " model " << out.wd_expired << ";";
  if ((framed != 0) != out.framed) err << " framed " << framed << " model " << out.framed << ";";
  if (static_cast<uint32_t>(out_nco_word) != out.nco_word)
    err << " nco_word " << static_cast<uint32_t>(out_nco_word) << " model " << out.nco_word << ";";
  if ((out_ted_parity != 0) != out.ted_parity)
    err << " ted_parity " << out_ted_parity << " model " << out.ted_parity << ";";
  if ((sf_boundary != 0) != out.sf_boundary) err << " sf_boundary " << sf_boundary << " model " << out.sf_boundary << ";";
  if ((out_valid != 0) != out.valid) {
    err << " valid " << out_valid << " model " << out.valid << ";";
  } else if (out.valid) {
    if (out_tag != pack_tag(out.beat.tag)) err << " tag " << std::hex << out_tag << " model " << pack_tag(out.beat.tag) << std::dec << ";";
    int shown = 0;
    for (int i = 0; i < 2 * p && shown < 4; i++) {
      if (!(field(out_xs, i, 10) == out.beat.x[i])) {
        err << " x[" << i << "] " << cplx(field(out_xs, i, 10)) << " model " << cplx(out.beat.x[i]) << ";";
        shown++;
      }
      if (!(field(out_ys, i, 10) == out.beat.y[i])) {
        err << " y[" << i << "] " << cplx(field(out_ys, i, 10)) << " model " << cplx(out.beat.y[i]) << ";";
        shown++;
      }
    }
  }
  message = err.str();
  return message.empty() ? 0 : 1;
}

}  // extern "C"

// =============================================================================
// Shared units: osd_ctx, osd_upd and osd_acq models stepped by their probes
// =============================================================================
// The probes pass the fields of the unit ports as int arrays in the layouts
// below, so that the C++ side does not depend on packed struct bit order.

#include "osd_ctx_model.h"

namespace {

// -----------------------------------------------------------------------------
// Field layouts of the shared-unit probes
// -----------------------------------------------------------------------------
enum GlbField : int {
  G_TABLE = 0,
  G_CAP = 16,
  G_BACKOFF_BASE = 20,
  G_BACKOFF_LIMIT = 21,
  G_ACQ_WINDOW = 22,
  G_FOE_LIMIT = 23,
  G_FOE_THRESH = 24,
  G_SING_THRESH = 25,
  G_COUNT = 32
};

enum CfgField : int {
  C_ENABLE = 0,
  C_MOD16,
  C_STEP_CMA,
  C_STEP_RDE,
  C_STEP_DD,
  C_MISS_LIMIT,
  C_CMA_THRESH,
  C_CMA_UPDATES,
  C_RDE_UPDATES,
  C_DD_UPDATES,
  C_COUNT = 10
};

osd_model::GlbCfg decode_glb(const int* v) {
  osd_model::GlbCfg g;
  for (int s = 0; s < osd_model::ROUND_SLOTS; s++) {
    g.slot_table[s].reserved = (v[G_TABLE + s] >> 2) & 1;
    g.slot_table[s].ctx = v[G_TABLE + s] & 3;
  }
  for (int c = 0; c < osd_model::MAX_NSC; c++) g.cap[c] = static_cast<uint32_t>(v[G_CAP + c]);
  g.backoff_base = static_cast<uint32_t>(v[G_BACKOFF_BASE]);
  g.backoff_limit = static_cast<uint32_t>(v[G_BACKOFF_LIMIT]);
  g.acq_window = static_cast<uint32_t>(v[G_ACQ_WINDOW]);
  g.foe_limit = static_cast<uint32_t>(v[G_FOE_LIMIT]);
  g.foe_thresh = static_cast<uint32_t>(v[G_FOE_THRESH]);
  g.sing_thresh = static_cast<uint32_t>(v[G_SING_THRESH]);
  return g;
}

osd_model::CtxCfg decode_cfg(const int* v) {
  osd_model::CtxCfg c;
  c.enable = v[C_ENABLE] != 0;
  c.mod16 = v[C_MOD16] != 0;
  c.step_cma = static_cast<uint32_t>(v[C_STEP_CMA]);
  c.step_rde = static_cast<uint32_t>(v[C_STEP_RDE]);
  c.step_dd = static_cast<uint32_t>(v[C_STEP_DD]);
  c.miss_limit = static_cast<uint32_t>(v[C_MISS_LIMIT]);
  c.cma_thresh = static_cast<uint32_t>(v[C_CMA_THRESH]);
  c.cma_updates = static_cast<uint32_t>(v[C_CMA_UPDATES]);
  c.rde_updates = static_cast<uint32_t>(v[C_RDE_UPDATES]);
  c.dd_updates = static_cast<uint32_t>(v[C_DD_UPDATES]);
  return c;
}

// Field names left out of the comparison, set by a diagnostic plusarg
std::string shared_skip;

// Compares one field and appends "name expected E seen S" on a difference
struct Diff {
  std::ostringstream text;
  int count = 0;
  void check(const std::string& name, long long expected, long long seen) {
    if (expected == seen) return;
    if (!shared_skip.empty() && name.find(shared_skip) != std::string::npos) return;
    count++;
    if (count <= 12) text << " " << name << " expected " << expected << " seen " << seen << ";";
  }
  void check_u32(const std::string& name, uint32_t expected, int seen) {
    check(name, static_cast<long long>(expected), static_cast<long long>(static_cast<uint32_t>(seen)));
  }
};

std::string shared_message;

// -----------------------------------------------------------------------------
// osd_ctx
// -----------------------------------------------------------------------------
enum CtxInField : int {
  CI_FOE_VALID = G_COUNT,
  CI_FOE_CTX,
  CI_FOE_OK,
  CI_FOE_EDGE,
  CI_FOE_FREQ,
  CI_CTX = 40,
  CI_STRIDE = 32
};

enum CtxInCtxField : int {
  CI_RESET_REQ = C_COUNT,
  CI_SF_CLOSED,
  CI_LLR_OPEN,
  CI_HDR_MISS,
  CI_SNR_LOW,
  CI_WIN_DONE,
  CI_WIN_PASS,
  CI_BUF_ERROR,
  CI_WD_EXPIRED,
  CI_SLOT_DONE,
  CI_ERR_ENERGY,
  CI_UPDATES,
  CI_FREQ_DONE,
  CI_SYNC_VALID,
  CI_HDR_SF_MISS,
  CI_HDR_SHIFT,
  CI_SING_DONE,
  CI_SING_FLAG,
  CI_SPREAD
};

enum CtxOutField : int {
  CO_TABLE_TAKE = 0,
  CO_SLOT_START,
  CO_SLOT_IDX,
  CO_NEXT_VALID,
  CO_NEXT_CTX,
  CO_NOW_VALID,
  CO_NOW_CTX,
  CO_CTX = 8,
  CO_STRIDE = 20,
  CO_SEARCH_HOLD = 104,  // [context]
  CO_CTL_LOL = 108       // [context]
};

enum CtxOutCtxField : int {
  CO_STATE = 0,
  CO_MODE,
  CO_CLEAR,
  CO_CMA_ENTRY,
  CO_WIN_START,
  CO_INIT,
  CO_ORTH,
  CO_APPLY_FREQ,
  CO_FREQ,
  CO_SHIFT_ROW,
  CO_FOE_REQ,
  CO_SING_CHECK,
  CO_LOCK_COUNT,
  CO_LOL_COUNT,
  CO_ATTEMPTS,
  CO_FAILURES,
  CO_FOE_WORD,
  CO_LOL,
  CO_CLEAR_PENDING,
  CO_PARITY_FLIP
};

std::unique_ptr<osd_model::Ctx> ctx_model;
int ctx_nsc = 0;

}  // namespace

extern "C" {

const char* osd_shared_message() { return shared_message.c_str(); }

void osd_shared_skip(const char* field) { shared_skip = field ? field : ""; }

void osd_ctx_attach(int nsc, int slot_cycles, int lead) {
  ctx_model = std::make_unique<osd_model::Ctx>(nsc, slot_cycles, lead);
  ctx_nsc = nsc;
}

void osd_ctx_reset() {
  if (ctx_model) ctx_model->reset();
}

// Steps the model one cycle with the unit inputs iv and compares the unit
// outputs ov. Returns the number of fields that differ.
int osd_ctx_step(const int* iv, const int* ov) {
  osd_model::CtxIn in;
  in.glb = decode_glb(iv);
  in.foe_rsp.valid = iv[CI_FOE_VALID] != 0;
  in.foe_rsp.ctx = iv[CI_FOE_CTX];
  in.foe_rsp.ok = iv[CI_FOE_OK] != 0;
  in.foe_rsp.at_edge = iv[CI_FOE_EDGE] != 0;
  in.foe_rsp.freq = static_cast<uint32_t>(iv[CI_FOE_FREQ]);
  for (int c = 0; c < ctx_nsc; c++) {
    const int* v = iv + CI_CTX + CI_STRIDE * c;
    in.cfg[c] = decode_cfg(v);
    in.reset_req[c] = v[CI_RESET_REQ] != 0;
    in.evt[c].sf_closed = v[CI_SF_CLOSED] != 0;
    in.evt[c].llr_open = v[CI_LLR_OPEN] != 0;
    in.evt[c].hdr_miss = v[CI_HDR_MISS] != 0;
    in.evt[c].snr_low = v[CI_SNR_LOW] != 0;
    in.evt[c].snr_win_done = v[CI_WIN_DONE] != 0;
    in.evt[c].snr_win_pass = v[CI_WIN_PASS] != 0;
    in.evt[c].buf_error = v[CI_BUF_ERROR] != 0;
    in.evt[c].wd_expired = v[CI_WD_EXPIRED] != 0;
    in.slot_done[c] = v[CI_SLOT_DONE] != 0;
    in.err_energy[c] = static_cast<uint32_t>(v[CI_ERR_ENERGY]);
    in.updates[c] = static_cast<uint32_t>(v[CI_UPDATES]);
    in.freq_done[c] = v[CI_FREQ_DONE] != 0;
    in.sync_valid[c] = v[CI_SYNC_VALID] != 0;
    in.hdr_sf_miss[c] = v[CI_HDR_SF_MISS] != 0;
    in.hdr_shift[c] = static_cast<uint32_t>(v[CI_HDR_SHIFT]) & 3;
    in.sing_done[c] = v[CI_SING_DONE] != 0;
    in.sing_flag[c] = v[CI_SING_FLAG] != 0;
    in.spread[c] = static_cast<uint32_t>(v[CI_SPREAD]) & 3;
  }

  osd_model::CtxOut out = ctx_model->step(in);
  Diff d;
  d.check("table_take", out.table_take, ov[CO_TABLE_TAKE]);
  d.check("sched.slot_start", out.sched.slot_start, ov[CO_SLOT_START]);
  d.check("sched.slot_idx", out.sched.slot_idx, ov[CO_SLOT_IDX]);
  d.check("sched.next_valid", out.sched.next_valid, ov[CO_NEXT_VALID]);
  // next_ctx of an idle decision is not specified
  if (out.sched.next_valid) d.check("sched.next_ctx", out.sched.next_ctx, ov[CO_NEXT_CTX]);
  d.check("sched.now_valid", out.sched.now_valid, ov[CO_NOW_VALID]);
  d.check("sched.now_ctx", out.sched.now_ctx, ov[CO_NOW_CTX]);
  for (int c = 0; c < ctx_nsc; c++) {
    const int* v = ov + CO_CTX + CO_STRIDE * c;
    std::string p = "[" + std::to_string(c) + "]";
    d.check("ctl" + p + ".state", out.ctl[c].state, v[CO_STATE]);
    d.check("ctl" + p + ".mode", out.ctl[c].mode, v[CO_MODE]);
    d.check("ctl" + p + ".clear", out.ctl[c].clear, v[CO_CLEAR]);
    d.check("ctl" + p + ".clear_pending", out.ctl[c].clear_pending, v[CO_CLEAR_PENDING]);
    d.check("ctl" + p + ".cma_entry", out.ctl[c].cma_entry, v[CO_CMA_ENTRY]);
    d.check("ctl" + p + ".parity_flip", out.ctl[c].parity_flip, v[CO_PARITY_FLIP]);
    d.check("ctl" + p + ".snr_win_start", out.ctl[c].snr_win_start, v[CO_WIN_START]);
    d.check("ctl" + p + ".search_hold", out.ctl[c].search_hold, ov[CO_SEARCH_HOLD + c]);
    d.check("cmd" + p + ".init", out.cmd[c].init, v[CO_INIT]);
    d.check("cmd" + p + ".orth", out.cmd[c].orth, v[CO_ORTH]);
    d.check("cmd" + p + ".apply_freq", out.cmd[c].apply_freq, v[CO_APPLY_FREQ]);
    if (out.cmd[c].apply_freq) d.check_u32("cmd" + p + ".freq", out.cmd[c].freq, v[CO_FREQ]);
    d.check("cmd" + p + ".shift_row", out.cmd[c].shift_row, v[CO_SHIFT_ROW]);
    d.check("foe_req" + p, out.foe_req[c], v[CO_FOE_REQ]);
    d.check("sing_check" + p, out.sing_check[c], v[CO_SING_CHECK]);
    d.check("cnt" + p + ".lock_count", out.cnt[c].lock_count, v[CO_LOCK_COUNT]);
    d.check("cnt" + p + ".lol_count", out.cnt[c].lol_count, v[CO_LOL_COUNT]);
    d.check("cnt" + p + ".attempts", out.cnt[c].attempts, v[CO_ATTEMPTS]);
    d.check("cnt" + p + ".failures", out.cnt[c].failures, v[CO_FAILURES]);
    d.check_u32("foe_word" + p, out.foe_word[c], v[CO_FOE_WORD]);
    d.check("lol" + p, out.lol[c], v[CO_LOL]);
    d.check("ctl" + p + ".lol", out.lol[c], ov[CO_CTL_LOL + c]);
  }
  if (d.count) {
    d.text << " (states";
    for (int c = 0; c < ctx_nsc; c++) d.text << " " << out.ctl[c].state;
    d.text << ")";
  }
  shared_message = d.text.str();
  return d.count;
}

}  // extern "C"

// -----------------------------------------------------------------------------
// osd_upd
// -----------------------------------------------------------------------------
#include "osd_upd_model.h"

namespace {

enum UpdInField : int {
  UI_SCHED = 0,  // slot_start, slot_idx, next_valid, next_ctx, now_valid, now_ctx
  UI_CTX = 8,
  UI_STRIDE = 48
};

enum UpdInCtxField : int {
  UI_STATE = C_COUNT,
  UI_MODE,
  UI_CLEAR,
  UI_CMA_ENTRY,
  UI_INIT,
  UI_ORTH,
  UI_APPLY_FREQ,
  UI_FREQ,
  UI_SHIFT_ROW,
  UI_WIN_VALID,
  UI_WIN_TAG,
  UI_REF_VALID,
  UI_REF_TAG,
  UI_REF,  // [pick][pol] re, im: 8 values
  UI_ACTIVE = UI_REF + 8,
  UI_SWAP_PENDING,
  UI_LOAD_OK,
  UI_TED_PARITY,
  UI_STEP_CMA_16QAM = 40,
  UI_STEP_DD_16QAM
};

enum UpdOutField : int {
  UO_LOAD = 0,
  UO_SWAP,
  UO_NCO_WR,
  UO_NCO_WORD,
  UO_CENT_VALID,
  UO_CENTROID,
  UO_DC,  // [filter] re, im: 8 values
  UO_SLOT_DONE = UO_DC + 8,
  UO_ERR_ENERGY,
  UO_UPDATES,
  UO_CMD_DONE,
  UO_FREQ_DONE,
  UO_SPREAD,
  UO_STRIDE = 24
};

constexpr int UPD_DATA_STRIDE = 200;

std::unique_ptr<osd_model::Upd> upd_model;
int upd_nsc = 0;
int upd_ntaps = 0;

osd_model::Tag tag_of(int v) {
  osd_model::Tag t;
  t.beat_idx = v & 0xfff;
  t.sof = (v >> 12) & 1;
  t.cfg_epoch = (v >> 13) & 1;
  t.nco_epoch = (v >> 14) & 7;
  t.framed = (v >> 17) & 1;
  t.track = (v >> 18) & 1;
  t.bank = (v >> 19) & 1;
  return t;
}

}  // namespace

extern "C" {

void osd_upd_attach(int nsc, int p, int ntaps, int slot_cycles, int lead) {
  upd_model = std::make_unique<osd_model::Upd>(nsc, p, ntaps, slot_cycles, lead);
  upd_nsc = nsc;
  upd_ntaps = ntaps;
}

void osd_upd_reset() {
  if (upd_model) upd_model->reset();
}

void osd_upd_counts(long long* issued, long long* landed, long long* loads, long long* commands) {
  *issued = upd_model ? static_cast<long long>(upd_model->issued) : 0;
  *landed = upd_model ? static_cast<long long>(upd_model->landed) : 0;
  *loads = upd_model ? static_cast<long long>(upd_model->loads) : 0;
  *commands = upd_model ? static_cast<long long>(upd_model->commands) : 0;
}

// iv: scalar inputs, wv: windows [ctx][pick][pol][tap] re, im, ov: scalar
// outputs, tv: bank taps [ctx][filter][tap] re, im. Returns the number of
// fields that differ.
int osd_upd_step(const int* iv, const int* wv, const int* ov, const int* tv) {
  const int n = upd_ntaps;
  osd_model::UpdIn in;
  in.sched.slot_start = iv[UI_SCHED + 0] != 0;
  in.sched.slot_idx = iv[UI_SCHED + 1];
  in.sched.next_valid = iv[UI_SCHED + 2] != 0;
  in.sched.next_ctx = iv[UI_SCHED + 3];
  in.sched.now_valid = iv[UI_SCHED + 4] != 0;
  in.sched.now_ctx = iv[UI_SCHED + 5];
  for (int c = 0; c < upd_nsc; c++) {
    const int* v = iv + UI_CTX + UI_STRIDE * c;
    osd_model::UpdCtxIn& ci = in.ctx[c];
    ci.cfg = decode_cfg(v);
    ci.cfg.step_cma_16qam = static_cast<uint32_t>(v[UI_STEP_CMA_16QAM]);
    ci.cfg.step_dd_16qam = static_cast<uint32_t>(v[UI_STEP_DD_16QAM]);
    ci.ctl.state = v[UI_STATE];
    ci.ctl.mode = v[UI_MODE];
    ci.ctl.clear = v[UI_CLEAR] != 0;
    ci.ctl.cma_entry = v[UI_CMA_ENTRY] != 0;
    ci.cmd.init = v[UI_INIT] != 0;
    ci.cmd.orth = v[UI_ORTH] != 0;
    ci.cmd.apply_freq = v[UI_APPLY_FREQ] != 0;
    ci.cmd.freq = static_cast<uint32_t>(v[UI_FREQ]);
    ci.cmd.shift_row = static_cast<uint32_t>(v[UI_SHIFT_ROW]);
    ci.win_valid = v[UI_WIN_VALID] != 0;
    ci.win_tag = tag_of(v[UI_WIN_TAG]);
    ci.ref_valid = v[UI_REF_VALID] != 0;
    ci.ref_tag = tag_of(v[UI_REF_TAG]);
    for (int q = 0; q < 2; q++)
      for (int o = 0; o < 2; o++)
        ci.ref[q][o] = osd_model::Cplx(v[UI_REF + 2 * (2 * q + o)], v[UI_REF + 2 * (2 * q + o) + 1]);
    ci.load_ok = v[UI_LOAD_OK] != 0;
    ci.bank_active = v[UI_ACTIVE] != 0;
    ci.ted_parity = v[UI_TED_PARITY] != 0;
    const int* w = wv + UPD_DATA_STRIDE * c;
    for (int q = 0; q < 2; q++)
      for (int pol = 0; pol < 2; pol++)
        for (int k = 0; k < n; k++) {
          int idx = ((q * 2 + pol) * n + k) * 2;
          ci.win[q][pol][k] = osd_model::Cplx(w[idx], w[idx + 1]);
        }
  }

  osd_model::UpdOut out = upd_model->step(in);
  Diff d;
  for (int c = 0; c < upd_nsc; c++) {
    const int* v = ov + UO_STRIDE * c;
    const int* taps = tv + UPD_DATA_STRIDE * c;
    const osd_model::UpdCtxOut& o = out.ctx[c];
    std::string p = "[" + std::to_string(c) + "]";
    d.check("bank_req" + p + ".load", o.load, v[UO_LOAD]);
    d.check("bank_req" + p + ".swap", o.swap, v[UO_SWAP]);
    if (o.load)
      for (int f = 0; f < 4; f++)
        for (int k = 0; k < n; k++) {
          int idx = (f * n + k) * 2;
          std::string name = "bank_req" + p + ".taps[" + std::to_string(f) + "][" + std::to_string(k) + "]";
          d.check(name + ".re", o.taps[f][k].re, taps[idx]);
          d.check(name + ".im", o.taps[f][k].im, taps[idx + 1]);
        }
    d.check("tr_ctl" + p + ".nco_wr", o.nco_wr, v[UO_NCO_WR]);
    if (o.nco_wr) d.check_u32("tr_ctl" + p + ".nco_word", o.nco_word, v[UO_NCO_WORD]);
    d.check("tr_ctl" + p + ".cent_valid", o.cent_valid, v[UO_CENT_VALID]);
    d.check("tr_ctl" + p + ".centroid", o.centroid, v[UO_CENTROID]);
    for (int f = 0; f < 4; f++) {
      d.check("rpt" + p + ".dc[" + std::to_string(f) + "].re", o.dc[f].re, v[UO_DC + 2 * f]);
      d.check("rpt" + p + ".dc[" + std::to_string(f) + "].im", o.dc[f].im, v[UO_DC + 2 * f + 1]);
    }
    d.check("rpt" + p + ".slot_done", o.slot_done, v[UO_SLOT_DONE]);
    d.check("rpt" + p + ".err_energy", o.err_energy, v[UO_ERR_ENERGY]);
    d.check("rpt" + p + ".updates", o.updates, v[UO_UPDATES]);
    d.check("rpt" + p + ".cmd_done", o.cmd_done, v[UO_CMD_DONE]);
    d.check("rpt" + p + ".freq_done", o.freq_done, v[UO_FREQ_DONE]);
    d.check("rpt" + p + ".spread", o.spread, v[UO_SPREAD]);
  }
  shared_message = d.text.str();
  return d.count;
}

}  // extern "C"

// -----------------------------------------------------------------------------
// osd_acq
// -----------------------------------------------------------------------------
#include "osd_acq_model.h"

namespace {

enum AcqInCtxField : int {
  AI_CTX = 32,
  AI_STRIDE = 48,
  AI_STATE = 0,
  AI_MODE,
  AI_CLEAR,
  AI_CMA_ENTRY,
  AI_FOE_REQ,
  AI_EQ_VALID,
  AI_EQ_TAG,
  AI_CPR_VALID,
  AI_CPR_TAG,
  AI_QUAD_X,
  AI_QUAD_Y,
  AI_SING_CHECK,
  AI_DC,     // [filter] re, im: 8 values
  AI_EQ_X = AI_DC + 8,  // [lane] re, im: 2P values
  AI_SYNC_THRESH = 40,
  AI_NCO_EPOCH = 41,
  AI_SEARCH_HOLD = 42
};

enum AcqOutField : int {
  AO_FOE_VALID = 0,
  AO_FOE_CTX,
  AO_FOE_OK,
  AO_FOE_EDGE,
  AO_FOE_FREQ,
  AO_CTX = 8,
  AO_STRIDE = 16,
  AO_SYNC_VALID = 0,
  AO_SYNC_BEAT,
  AO_SYNC_OFFSET,
  AO_SYNC_SWAP,
  AO_SYNC_QUAD_X,
  AO_SYNC_QUAD_Y,
  AO_SF_MISS,
  AO_SHIFT,
  AO_SING_DONE,
  AO_SING_FLAG
};

std::unique_ptr<osd_model::Acq> acq_model;
int acq_nsc = 0;
int acq_p = 0;

}  // namespace

extern "C" {

void osd_acq_attach(int nsc, int p) {
  acq_model = std::make_unique<osd_model::Acq>(nsc, p);
  acq_nsc = nsc;
  acq_p = p;
}

void osd_acq_reset() {
  if (acq_model) acq_model->reset();
}

void osd_acq_counts(long long* syncs, long long* shifts, long long* misses, long long* services,
                    long long* responses, long long* checks) {
  osd_model::Acq* m = acq_model.get();
  *syncs = m ? static_cast<long long>(m->syncs) : 0;
  *shifts = m ? static_cast<long long>(m->shifts) : 0;
  *misses = m ? static_cast<long long>(m->misses) : 0;
  *services = m ? static_cast<long long>(m->services) : 0;
  *responses = m ? static_cast<long long>(m->responses) : 0;
  *checks = m ? static_cast<long long>(m->checks) : 0;
}

int osd_acq_step(const int* iv, const int* ov) {
  osd_model::AcqIn in;
  in.glb = decode_glb(iv);
  for (int c = 0; c < acq_nsc; c++) {
    const int* v = iv + AI_CTX + AI_STRIDE * c;
    osd_model::AcqCtxIn& ci = in.ctx[c];
    ci.ctl.state = v[AI_STATE];
    ci.ctl.mode = v[AI_MODE];
    ci.ctl.clear = v[AI_CLEAR] != 0;
    ci.ctl.cma_entry = v[AI_CMA_ENTRY] != 0;
    ci.foe_req = v[AI_FOE_REQ] != 0;
    ci.eq_valid = v[AI_EQ_VALID] != 0;
    ci.cpr_valid = v[AI_CPR_VALID] != 0;
    ci.cpr_beat_idx = tag_of(v[AI_CPR_TAG]).beat_idx;
    ci.cpr_nco_epoch = tag_of(v[AI_CPR_TAG]).nco_epoch;
    ci.nco_epoch = v[AI_NCO_EPOCH] & 7;
    ci.ctl.search_hold = v[AI_SEARCH_HOLD] != 0;
    for (int j = 0; j < acq_p; j++) {
      ci.quad_x[j] = static_cast<uint8_t>((v[AI_QUAD_X] >> (2 * j)) & 3);
      ci.quad_y[j] = static_cast<uint8_t>((v[AI_QUAD_Y] >> (2 * j)) & 3);
      ci.eq_x[j] = osd_model::Cplx(v[AI_EQ_X + 2 * j], v[AI_EQ_X + 2 * j + 1]);
    }
    ci.sing_check = v[AI_SING_CHECK] != 0;
    ci.sync_thresh = static_cast<uint32_t>(v[AI_SYNC_THRESH]);
    for (int f = 0; f < 4; f++) ci.dc[f] = osd_model::Cplx(v[AI_DC + 2 * f], v[AI_DC + 2 * f + 1]);
  }

  osd_model::AcqOut out = acq_model->step(in);
  Diff d;
  d.check("foe_rsp.valid", out.foe_rsp.valid, ov[AO_FOE_VALID]);
  if (out.foe_rsp.valid) {
    d.check("foe_rsp.ctx", out.foe_rsp.ctx, ov[AO_FOE_CTX]);
    d.check("foe_rsp.ok", out.foe_rsp.ok, ov[AO_FOE_OK]);
    d.check("foe_rsp.at_edge", out.foe_rsp.at_edge, ov[AO_FOE_EDGE]);
    d.check_u32("foe_rsp.freq", out.foe_rsp.freq, ov[AO_FOE_FREQ]);
  }
  for (int c = 0; c < acq_nsc; c++) {
    const int* v = ov + AO_CTX + AO_STRIDE * c;
    std::string p = "[" + std::to_string(c) + "]";
    const osd_model::SyncOut& s = out.sync[c];
    d.check("sync" + p + ".valid", s.valid, v[AO_SYNC_VALID]);
    if (s.valid) {
      d.check("sync" + p + ".beat_idx", s.beat_idx, v[AO_SYNC_BEAT]);
      d.check("sync" + p + ".offset", s.offset, v[AO_SYNC_OFFSET]);
      d.check("sync" + p + ".swap", s.swap, v[AO_SYNC_SWAP]);
      d.check("sync" + p + ".quad_x", s.quad_x, v[AO_SYNC_QUAD_X]);
      d.check("sync" + p + ".quad_y", s.quad_y, v[AO_SYNC_QUAD_Y]);
    }
    d.check("hdr_sf_miss" + p, out.hdr_sf_miss[c], v[AO_SF_MISS]);
    d.check("hdr_shift" + p, out.hdr_shift[c], v[AO_SHIFT]);
    d.check("sing_done" + p, out.sing_done[c], v[AO_SING_DONE]);
    if (out.sing_done[c]) d.check("sing_flag" + p, out.sing_flag[c], v[AO_SING_FLAG]);
    else d.check("sing_flag" + p, 0, v[AO_SING_FLAG]);
  }
  shared_message = d.text.str();
  return d.count;
}

}  // extern "C"


// =============================================================================
// Chained model of osd_top, stepped by the scoreboard
// =============================================================================
#include "osd_top_model.h"

extern "C" {

void* osd_chain_new(int nsc, int p, int ntaps, int slot_cycles, int lead) {
  return new osd_model::Top(nsc, p, ntaps, slot_cycles, lead);
}

void osd_chain_free(void* handle) { delete static_cast<osd_model::Top*>(handle); }

// One cycle: the ports as sampled at the rising edge that ends it. Input
// sample s of lane c is at bit 18 * (16 * c + s).
void osd_chain_step(void* handle, int in_reset, int in_valid, const svBitVecVal* in_x, const svBitVecVal* in_y,
                    int psel, int penable, int pwrite, int paddr, int pwdata, int pstrb) {
  osd_model::Top* top = static_cast<osd_model::Top*>(handle);
  osd_model::TopIn in;
  in.in_reset = in_reset != 0;
  for (int c = 0; c < top->nsc(); c++) {
    osd_model::InBeat& b = in.beat[c];
    b.valid = (in_valid >> c) & 1;
    for (int s = 0; s < 2 * top->p(); s++) {
      uint32_t wx = get_bits(in_x, 18 * (16 * c + s), 18);
      uint32_t wy = get_bits(in_y, 18 * (16 * c + s), 18);
      b.x[s] = osd_model::Cplx(osd_model::sext(wx >> 9, 9), osd_model::sext(wx & 0x1ff, 9));
      b.y[s] = osd_model::Cplx(osd_model::sext(wy >> 9, 9), osd_model::sext(wy & 0x1ff, 9));
    }
  }
  in.apb.psel = psel != 0;
  in.apb.penable = penable != 0;
  in.apb.pwrite = pwrite != 0;
  in.apb.paddr = static_cast<uint32_t>(paddr);
  in.apb.pwdata = static_cast<uint32_t>(pwdata);
  in.apb.pstrb = static_cast<uint32_t>(pstrb);
  top->step(in);
}

// LLR beat of the last cycle stepped, 1 when valid
int osd_chain_llr(void* handle, int lane, svBitVecVal* tdata, svBitVecVal* tuser, svBit* tlast) {
  osd_model::Top* top = static_cast<osd_model::Top*>(handle);
  const osd_model::DemapOut& o = top->out(lane);
  pack_llr(o.llr_valid ? o.llr : osd_model::LlrBeat(), top->p(), tdata, tuser, tlast);
  return o.llr_valid ? 1 : 0;
}

// status beat of the last cycle stepped, 1 when valid
int osd_chain_sts(void* handle, int lane, svBitVecVal* tdata) {
  osd_model::Top* top = static_cast<osd_model::Top*>(handle);
  const osd_model::DemapOut& o = top->out(lane);
  uint32_t words[4] = {0, 0, 0, 0};
  if (o.sts_valid) osd_model::pack_status(o.sts, words);
  for (int w = 0; w < 4; w++) tdata[w] = words[w];
  return o.sts_valid ? 1 : 0;
}

// lock state of a context in the last cycle stepped
int osd_chain_state(void* handle, int lane) { return static_cast<osd_model::Top*>(handle)->state(lane); }

}  // extern "C"


// =============================================================================
// Rule hits of the probe models, for tests that must reach a rule
// =============================================================================
extern "C" {

// Counter n of the list in the testbench's reach check, -1 when its probe
// model is not in the build.
long long osd_rule_hits(int n) {
  switch (n) {
    case 0:
      return ctx_model ? static_cast<long long>(ctx_model->hold_ignored) : -1;
    case 1:
      return acq_model ? static_cast<long long>(acq_model->hold_drops) : -1;
    case 2:
      return acq_model ? static_cast<long long>(acq_model->marks_reported) : -1;
    case 3:
      return acq_model ? static_cast<long long>(acq_model->marks_flushed) : -1;
    case 4:
      return upd_model ? static_cast<long long>(upd_model->entry_drops) : -1;
    case 5: {
      long long hits = -1;
      for (const DemapLane& lane : demap_lanes)
        if (lane.model) hits = (hits < 0 ? 0 : hits) + static_cast<long long>(lane.model->sof_closing);
      return hits;
    }
    default:
      return -1;
  }
}

}  // extern "C"

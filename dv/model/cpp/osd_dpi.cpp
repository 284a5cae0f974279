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

using osd_model::Lane;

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

extern "C" {

int osd_model_coverage() { return osd_model::coverage(); }

void* osd_model_lane_new(int p, int ntaps) { return new Lane(p, ntaps); }

void osd_model_lane_free(void* lane) { delete static_cast<Lane*>(lane); }

void osd_model_lane_input(void* handle, int valid, const svBitVecVal* x, const svBitVecVal* y) {
  Lane* lane = static_cast<Lane*>(handle);
  osd_model::InBeat beat;
  beat.valid = valid != 0;
  for (int s = 0; s < 2 * lane->p(); s++) {
    uint32_t wx = get_bits(x, 18 * s, 18);
    uint32_t wy = get_bits(y, 18 * s, 18);
    beat.x[s] = osd_model::Cplx(osd_model::sext(wx >> 9, 9), osd_model::sext(wx & 0x1ff, 9));
    beat.y[s] = osd_model::Cplx(osd_model::sext(wy >> 9, 9), osd_model::sext(wy & 0x1ff, 9));
  }
  lane->input(beat);
}

int osd_model_lane_llr(void* handle, svBitVecVal* tdata, svBitVecVal* tuser, svBit* tlast) {
  Lane* lane = static_cast<Lane*>(handle);
  osd_model::LlrBeat beat;
  for (int w = 0; w < 12; w++) tdata[w] = 0;
  tuser[0] = 0;
  *tlast = 0;
  if (!lane->pop_llr(beat)) return 0;
  int p = lane->p();
  for (int j = 0; j < p; j++)
    for (int q = 0; q < 2; q++)
      for (int b = 0; b < 4; b++)
        put_bits(tdata, 48 * j + 24 * q + 6 * b, 6, static_cast<uint32_t>(beat.llr[j][q][b]) & 0x3f);
  uint32_t user = beat.payload | (uint32_t(beat.mod16) << p) | (uint32_t(beat.sof) << (p + 1)) |
                  (uint32_t(beat.cut) << (p + 2));
  put_bits(tuser, 0, 11, user);
  *tlast = beat.last ? 1 : 0;
  return 1;
}

int osd_model_lane_sts(void* handle, svBitVecVal* tdata) {
  Lane* lane = static_cast<Lane*>(handle);
  osd_model::StatusRecord rec;
  for (int w = 0; w < 4; w++) tdata[w] = 0;
  if (!lane->pop_status(rec)) return 0;
  osd_model::pack_status(rec, tdata);
  return 1;
}

}  // extern "C"

// -----------------------------------------------------------------------------
// osd_demap model, one per lane, stepped by the probe bound to osd_demap
// -----------------------------------------------------------------------------
namespace {

struct DemapLane {
  std::unique_ptr<osd_model::Demap> model;
  std::deque<osd_model::LlrBeat> llr;
  std::deque<osd_model::StatusRecord> sts;
  int p = 0;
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
}

int osd_dm_attached(int lane) { return demap_lanes[lane].model ? 1 : 0; }

void osd_dm_reset(int lane) {
  if (demap_lanes[lane].model) demap_lanes[lane].model->reset();
  demap_lanes[lane].llr.clear();
  demap_lanes[lane].sts.clear();
}

void osd_dm_step(int lane, int valid, int beat_idx, int sof, int cfg_epoch, int framed, int track, int slip,
                 const svBitVecVal* xs, const svBitVecVal* ys, int mod16, int llr_scale, int snr_thresh,
                 int hdr_thresh, int state, int clear, int snr_win_start, int lock_count, int lol_count,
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
  for (int j = 0; j < dl.p; j++) {
    uint32_t wx = get_bits(xs, 24 * j, 24);
    uint32_t wy = get_bits(ys, 24 * j, 24);
    in.beat.x[j] = osd_model::Cplx(osd_model::sext(wx >> 12, 12), osd_model::sext(wx & 0xfff, 12));
    in.beat.y[j] = osd_model::Cplx(osd_model::sext(wy >> 12, 12), osd_model::sext(wy & 0xfff, 12));
  }
  in.cfg.mod16 = mod16 != 0;
  in.cfg.llr_scale = static_cast<uint32_t>(llr_scale) & 0xff;
  in.cfg.snr_thresh = static_cast<int32_t>(osd_model::sext(static_cast<uint32_t>(snr_thresh), 16));
  in.cfg.hdr_thresh = static_cast<uint32_t>(hdr_thresh) & 0xff;
  in.state = static_cast<uint32_t>(state);
  in.clear = clear != 0;
  in.snr_win_start = snr_win_start != 0;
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
                 int trk_step, int ft_gain, int slip_pilots, int state, int clear, int cma_entry, int sync_valid, int sync_swap,
                 int sync_quad_x, int sync_quad_y, int out_valid, int out_tag, const svBitVecVal* out_xs,
                 const svBitVecVal* out_ys, int out_quad_x, int out_quad_y, int out_slip, int ref_valid,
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
  if ((out_valid != 0) != out.valid || (ref_valid != 0) != out.valid) {
    err << " valid " << out_valid << "/" << ref_valid << " model " << out.valid << ";";
  } else if (out.valid) {
    int exp_tag = pack_tag(out.beat.tag);
    if (out_tag != exp_tag || ref_tag != exp_tag) err << " tag " << out_tag << " model " << exp_tag << ";";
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
                  int swap, const svBitVecVal* taps, int eq_valid, int eq_tag, const svBitVecVal* eq_xs,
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
                int ki_acq, int cent_gain, int cfg_epoch, int watchdog_limit, int state, int clear, int cma_entry,
                int nco_wr, int nco_word, int cent_valid, int centroid, int ft_word, int sync_valid,
                int sync_beat_idx, int sync_offset, int out_valid, int out_tag, const svBitVecVal* out_xs,
                const svBitVecVal* out_ys, int sf_boundary, int buf_error, int wd_expired, int framed,
                int out_nco_word) {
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
  in.cfg.cent_gain = static_cast<uint32_t>(cent_gain);
  in.cfg_epoch = cfg_epoch != 0;
  in.watchdog_limit = static_cast<uint32_t>(watchdog_limit);
  in.state = static_cast<uint32_t>(state);
  in.clear = clear != 0;
  in.cma_entry = cma_entry != 0;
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

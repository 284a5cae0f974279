// =============================================================================
// test_model.cpp : self-test of the model against hand-worked values
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <vector>

#include "osd_acq_model.h"
#include "osd_ctx_model.h"
#include "osd_demap_model.h"
#include "osd_mimo_model.h"
#include "osd_tr_model.h"
#include "osd_upd_model.h"

using namespace osd_model;

namespace {

int failures = 0;

void expect(bool ok, const char* what, long got, long want) {
  if (!ok) {
    std::printf("FAIL %s: got %ld, expected %ld\n", what, got, want);
    failures++;
  }
}

#define EXPECT_EQ(a, b) expect((a) == (b), #a, static_cast<long>(a), static_cast<long>(b))

// point of symbol code {b_i, b_q} scaled by level
Cplx corner(uint8_t code) { return Cplx(code & 2 ? -384 : 384, code & 1 ? -384 : 384); }

// Engine of 16-cycle slots all owned by context 0. The initialise command
// is given in cycle 1 and the row shifts 160 cycles apart, so every command
// sees the report of the one before it. Returns the one nonzero bank tap of
// filters xx and yy (-1 when there is not exactly one) and the held centroid
// seen by the last shift.
struct ShiftResult {
  int x = -1;
  int y = -1;
  int32_t centroid = 0;
};

int single_tap(const TapRow& row, int ntaps) {
  int at = -1;
  for (int k = 0; k < ntaps; k++) {
    if (row[k] == Cplx()) continue;
    if (at >= 0) return -1;
    at = k;
  }
  return at;
}

ShiftResult run_shifts(int ntaps, bool parity, const std::vector<uint32_t>& shifts) {
  Upd upd(2, 4, ntaps, 16, 4);
  ShiftResult r;
  UpdOut out;
  uint64_t end = 160 * (shifts.size() + 1);
  for (uint64_t t = 0; t < end; t++) {
    UpdIn in;
    in.sched.slot_start = t % 16 == 0;
    in.sched.now_valid = in.sched.slot_start;
    in.ctx[0].ted_parity = parity;
    if (t == 1) in.ctx[0].cmd.init = true;
    for (size_t i = 0; i < shifts.size(); i++)
      if (t == 160 * (i + 1) + 1) {
        in.ctx[0].cmd.shift_row = shifts[i];
        r.centroid = out.ctx[0].centroid;
      }
    out = upd.step(in);
  }
  r.x = single_tap(out.ctx[0].taps[0], ntaps);
  r.y = single_tap(out.ctx[0].taps[3], ntaps);
  return r;
}

// Context 0 enabled in cycle 0 with CMA_UPDATES 8 (H = 4) and every
// report below threshold. Reports of 3 updates come every 20 cycles from
// cycle 10, with the spread flags given per report. Returns the cycles that
// show parity_flip, init and sing_check, each as the report number that
// caused it (report i in cycle 10 + 20 i shows its pulses in cycle 11 + 20 i).
struct RestartResult {
  std::vector<int> flips;
  std::vector<int> inits;
  std::vector<int> checks;
};

RestartResult run_restart(const std::vector<uint32_t>& spread) {
  Ctx ctx(2, 16, 4);
  GlbCfg glb;
  glb.acq_window = 1000;
  std::array<CtxCfg, MAX_NSC> cfg{};
  cfg[0].enable = true;
  cfg[0].cma_thresh = 1000;
  cfg[0].cma_updates = 8;
  std::array<bool, MAX_NSC> reset_req{};
  RestartResult r;
  for (int t = 0; t < 20 * static_cast<int>(spread.size()) + 20; t++) {
    CtxOut out = ctx.begin(glb, cfg, reset_req);
    int report = (t - 11) / 20;
    if (t > 11 && (t - 11) % 20 == 0) {
      if (out.ctl[0].parity_flip) r.flips.push_back(report);
      if (out.cmd[0].init) r.inits.push_back(report);
      if (out.sing_check[0]) r.checks.push_back(report);
    }
    CtxIn in;
    in.glb = glb;
    in.cfg = cfg;
    if (t >= 10 && (t - 10) % 20 == 0 && (t - 10) / 20 < static_cast<int>(spread.size())) {
      in.slot_done[0] = true;
      in.updates[0] = 3;
      in.spread[0] = spread[(t - 10) / 20];
    }
    ctx.advance(in);
  }
  return r;
}

bool same(const std::vector<int>& a, const std::vector<int>& b) { return a == b; }

// Header search of one lane at P = 4 in SYNC from cycle 0, one beat per
// cycle with beat_idx = t mod 2048 and pseudo-random quadrants. The search
// hold is high in the given cycles, and with header set the beats of cycles
// 2048 to 2063 carry both headers. Returns the cycles of the miss pulses
// and of the syncs.
struct SearchResult {
  std::vector<int> misses;
  std::vector<int> syncs;
  int sync_beat = -1;
};

SearchResult run_search(const std::vector<int>& hold, bool header) {
  Acq acq(1, 4);
  SearchResult r;
  uint32_t seed = 12345;
  for (int t = 0; t < 6000; t++) {
    AcqIn in;
    AcqCtxIn& c = in.ctx[0];
    c.ctl.state = LOCK_SYNC;
    for (int h : hold) c.ctl.search_hold = c.ctl.search_hold || h == t;
    c.cpr_valid = true;
    c.cpr_beat_idx = t % 2048;
    for (int j = 0; j < 4; j++) {
      seed = seed * 1103515245u + 12345u;
      c.quad_x[j] = static_cast<uint8_t>((seed >> 16) & 3);
      c.quad_y[j] = static_cast<uint8_t>((seed >> 20) & 3);
      int n = (t - 2048) * 4 + j;
      if (header && n >= 0 && n < 64) {
        c.quad_x[j] = HDR_X[n];
        c.quad_y[j] = HDR_Y[n];
      }
    }
    AcqOut out = acq.step(in);
    if (out.hdr_sf_miss[0]) r.misses.push_back(t);
    if (out.sync[0].valid) {
      r.syncs.push_back(t);
      r.sync_beat = out.sync[0].beat_idx;
    }
  }
  return r;
}

// Header search of one lane at P = 4 as in run_search, with the X header
// from beat 1000 on output X and the Y header one symbol later on output Y,
// so the evaluation of beat 1016 drives hdr_shift in cycle 1023. With step
// set the NCO epoch steps to 1 in cycle 1023, and the beats of that cycle on
// carry the new epoch. Returns the cycles of the shifts and miss pulses.
struct ShiftRestartResult {
  std::vector<int> shifts;
  std::vector<int> misses;
};

ShiftRestartResult run_shift_restart(bool step) {
  Acq acq(1, 4);
  ShiftRestartResult r;
  uint32_t seed = 12345;
  for (int t = 0; t < 6000; t++) {
    AcqIn in;
    AcqCtxIn& c = in.ctx[0];
    c.ctl.state = LOCK_SYNC;
    c.nco_epoch = step && t >= 1023 ? 1 : 0;
    c.cpr_nco_epoch = c.nco_epoch;
    c.cpr_valid = true;
    c.cpr_beat_idx = t % 2048;
    for (int j = 0; j < 4; j++) {
      seed = seed * 1103515245u + 12345u;
      c.quad_x[j] = static_cast<uint8_t>((seed >> 16) & 3);
      c.quad_y[j] = static_cast<uint8_t>((seed >> 20) & 3);
      int n = (t - 1000) * 4 + j;
      if (n >= 0 && n < 64) c.quad_x[j] = HDR_X[n];
      if (n >= 1 && n < 65) c.quad_y[j] = HDR_Y[n - 1];
    }
    AcqOut out = acq.step(in);
    if (out.hdr_shift[0] != 0) r.shifts.push_back(t);
    if (out.hdr_sf_miss[0]) r.misses.push_back(t);
  }
  return r;
}

// Context 0 taken to SYNC with an estimate at the Rs/8 edge, then an edge
// retry at the miss of cycle 50 whose word lands with the freq_done of
// cycle 60. A sync and two misses in the hold are ignored, the sync of
// cycle 70 sets frame lock, and a buffer error in cycle 80 fails the
// attempt.
struct HoldResult {
  std::vector<int> hold;   // cycles with search_hold
  int retry = -1;          // cycle of the retry's apply_freq
  uint32_t word = 0;
  int win_start = -1;      // first snr_win_start
  int state_79 = -1;
  int state_81 = -1;
  CntOut cnt;
};

HoldResult run_hold() {
  Ctx ctx(2, 16, 4);
  GlbCfg glb;
  glb.acq_window = 1000;
  glb.backoff_base = 1;
  glb.backoff_limit = 4;
  std::array<CtxCfg, MAX_NSC> cfg{};
  cfg[0].enable = true;
  cfg[0].cma_thresh = 1000;
  cfg[0].cma_updates = 2;
  std::array<bool, MAX_NSC> reset_req{};
  HoldResult r;
  for (int t = 0; t < 90; t++) {
    CtxOut out = ctx.begin(glb, cfg, reset_req);
    if (out.ctl[0].search_hold) r.hold.push_back(t);
    if (out.cmd[0].apply_freq && t > 40) {
      r.retry = t;
      r.word = out.cmd[0].freq;
    }
    if (out.ctl[0].snr_win_start && r.win_start < 0) r.win_start = t;
    if (t == 79) r.state_79 = out.ctl[0].state;
    if (t == 81) {
      r.state_81 = out.ctl[0].state;
      r.cnt = out.cnt[0];
    }
    CtxIn in;
    in.glb = glb;
    in.cfg = cfg;
    in.slot_done[0] = t == 10;
    in.updates[0] = 3;
    in.sing_done[0] = t == 20;
    if (t == 30) {
      in.foe_rsp.valid = true;
      in.foe_rsp.ok = true;
      in.foe_rsp.at_edge = true;
      in.foe_rsp.freq = 0x1000;
    }
    in.freq_done[0] = t == 40 || t == 60;
    in.hdr_sf_miss[0] = t == 50 || t == 56 || t == 58;
    in.sync_valid[0] = t == 55 || t == 70;
    in.evt[0].buf_error = t == 80;
    ctx.advance(in);
  }
  return r;
}

// Engine slots all owned by context 0 at N = 7 with the odd parity, so the
// initialise spike sits on tap 3. A row shift requested in cycle 20 waits
// for the slot of cycle 32, and an entry to CMA in cycle 21 drops it when
// drop is set. Returns the spike taps of filters xx and yy.
std::pair<int, int> run_cma_drop(bool drop) {
  Upd upd(2, 4, 7, 16, 4);
  UpdOut out;
  for (int t = 0; t < 160; t++) {
    UpdIn in;
    in.sched.slot_start = t % 16 == 0;
    in.sched.now_valid = in.sched.slot_start;
    in.ctx[0].ted_parity = true;
    in.ctx[0].cmd.init = t == 1 || (drop && t == 21);
    in.ctx[0].ctl.cma_entry = drop && t == 21;
    in.ctx[0].cmd.shift_row = t == 20 ? 1 : 0;
    out = upd.step(in);
  }
  return {single_tap(out.ctx[0].taps[0], 7), single_tap(out.ctx[0].taps[3], 7)};
}

// Two superframes at P = 4, one beat per cycle. With cut set, an entry to
// CMA in cycle 1000 cuts the first one; otherwise ctl.lol in cycle 2055,
// the stage 7 cycle of the second sof beat, and the entry to CMA in 2056
// leave the second one unopened. Counts the LLR beats, the closing beats,
// the superframe ends and the status records, and keeps the snr_low flags.
struct CutResult {
  int beats = 0;
  int closing = 0;
  int ends = 0;
  int records = 0;
  std::vector<bool> snr_low;
};

CutResult run_cut(bool cut, bool framed_second) {
  const int p = 4;
  const int beats = SF_SYMBOLS / p;
  Demap dm(p);
  CutResult r;
  for (int t = 0; t < 2 * beats + 12; t++) {
    DemapIn in;
    int cma_at = cut ? 1000 : 2056;
    in.state = t < cma_at ? 4 : 1;
    in.cma_entry = t == cma_at;
    in.lol = !cut && t == 2055;
    in.cfg.snr_thresh = 0x7f00;
    if (t < 2 * beats) {
      int b = t % beats;
      in.valid = true;
      in.beat.tag.beat_idx = b;
      in.beat.tag.sof = b == 0;
      in.beat.tag.framed = t < beats || framed_second;
      in.beat.tag.track = true;
      for (int j = 0; j < p; j++) {
        int n = b * p + j;
        in.beat.x[j] = n < 64 ? corner(HDR_X[n]) : Cplx(384, 384);
        in.beat.y[j] = n < 64 ? corner(HDR_Y[n]) : Cplx(384, -384);
      }
    }
    DemapOut out = dm.step(in);
    if (out.llr_valid && out.llr.cut) r.closing++;
    else if (out.llr_valid) r.beats++;
    if (out.sf_closed) {
      r.ends++;
      r.snr_low.push_back(out.snr_low);
    }
    if (out.sts_valid) r.records++;
  }
  return r;
}

// One superframe at P = 4 opened in TRACK and cut by an entry to CMA in
// cycle 500, then SYNC from cycle 600 and TRACK from cycle 1500. The count
// runs on through the tail and is preset at beat 700 to beat_idx preset,
// framed, with no sof beat after it. Counts the closing beats and the
// superframe ends with their cycles.
struct PresetResult {
  int closing = 0;
  int records = 0;
  std::vector<int> ends;
};

PresetResult run_preset(int preset) {
  const int p = 4;
  const int beats = SF_SYMBOLS / p;
  Demap dm(p);
  PresetResult r;
  int b = 0;
  for (int t = 0; t < 2 * beats + 12; t++) {
    DemapIn in;
    in.state = t < 500 ? 4 : (t < 600 ? 1 : (t < 1500 ? 3 : 4));
    in.cma_entry = t == 500;
    if (t < 2 * beats) {
      if (t == 700) b = preset;
      in.valid = true;
      in.beat.tag.beat_idx = b;
      in.beat.tag.sof = b == 0;
      in.beat.tag.framed = t < 500 || t >= 700;
      in.beat.tag.track = t < 500 || t >= 1500;
      b = (b + 1) % beats;
    }
    DemapOut out = dm.step(in);
    if (out.llr_valid && out.llr.cut) r.closing++;
    if (out.sf_closed) r.ends.push_back(t);
    if (out.sts_valid) r.records++;
  }
  return r;
}

// Engine of 16-cycle slots all owned and decided for context 0 at P = 4,
// N = 7, LEAD 4, in the given mode from cycle 0. A window of beat t comes
// in every cycle t with the bank of the beat's entry one cycle before, and
// its reference 20 cycles later. The lane's bank flips at the end of every
// cycle with a swap. A row shift requested in cycle 200 executes in the slot
// of cycle 208. Returns the cycles from 200 to 320 in which an update issues.
std::vector<int> run_stale(int mode) {
  Upd upd(2, 4, 7, 16, 4);
  std::vector<int> issues;
  bool active = false;
  bool entered = false;  // bank of the beat that entered in the previous cycle
  for (int t = 0; t < 320; t++) {
    UpdIn in;
    in.sched.slot_start = t % 16 == 0;
    in.sched.now_valid = in.sched.slot_start;
    in.sched.next_valid = in.sched.slot_start;
    UpdCtxIn& c = in.ctx[0];
    c.ctl.state = LOCK_SYNC;
    c.ctl.mode = mode;
    c.cmd.init = t == 1;
    c.cmd.shift_row = t == 200 ? 1 : 0;
    c.load_ok = true;
    c.bank_active = active;
    c.win_valid = true;
    c.win_tag.beat_idx = t % 2048;
    c.win_tag.bank = entered;
    for (int q = 0; q < 2; q++)
      for (int k = 0; k < 7; k++) c.win[q][0][k] = Cplx(k == 3 ? 384 : 0, 0);
    if (t >= 20) {
      c.ref_valid = true;
      c.ref_tag.beat_idx = (t - 20) % 2048;
      c.ref_tag.bank = false;
    }
    uint64_t before = upd.issued;
    UpdOut out = upd.step(in);
    if (upd.issued != before && t >= 200) issues.push_back(t);
    entered = active;
    if (out.ctx[0].swap) active = !active;
  }
  return issues;
}

}  // namespace

int main() {
  // -------------------------------------------------------------------------
  // Metrics and rounding, section 4 of the osd_demap document
  // -------------------------------------------------------------------------
  EXPECT_EQ(Demap::metric(100, false, 0), 300);
  EXPECT_EQ(Demap::metric(-7, false, 1), -21);
  EXPECT_EQ(Demap::metric(55, false, 2), 0);
  EXPECT_EQ(Demap::metric(300, true, 0), 344);
  EXPECT_EQ(Demap::metric(-300, true, 1), -344);
  EXPECT_EQ(Demap::metric(256, true, 0), 256);
  EXPECT_EQ(Demap::metric(-10, true, 2), -246);
  EXPECT_EQ(Demap::metric(384, true, 3), 128);

  // gain-scaled boundary, section 4.3: T = (G + 32) >> 6
  EXPECT_EQ(Demap::boundary_of(0x4000), 256u);
  EXPECT_EQ(Demap::boundary_of(0x3d1f), 244u);  // 0.955: (15647 + 32) >> 6
  EXPECT_EQ(Demap::metric(300, true, 0, 245), 355);
  EXPECT_EQ(Demap::metric(-245, true, 1, 245), -245);
  EXPECT_EQ(Demap::metric(-246, true, 1, 245), -247);
  EXPECT_EQ(Demap::metric(245, true, 2, 245), 0);

  // gain update: on the QPSK grid at gain g, A = 3 * 384 g * n and B = 9 n
  // per dimension, S = B * (2^14 g - G), a step of B / 2^18 of the error
  EXPECT_EQ(Demap::gain_update(0x4000, 3 * 384 * 100, 9 * 100, false), 0x4000u);
  // B = 2^18 removes the whole error: 128 A = G_true B
  EXPECT_EQ(Demap::gain_update(0x4000, 0x3d00 * 2048, 1u << 18, false), 0x3d00u);
  // 16QAM halves the denominator
  EXPECT_EQ(Demap::gain_update(0x4000, 0x3d00 * 1024, 1u << 17, true), 0x3d00u);
  // clamped at zero
  EXPECT_EQ(Demap::gain_update(0x0010, 0, 1u << 20, false), 0u);

  bool sat = false;
  EXPECT_EQ(Demap::llr_value(344, 32, &sat), 3);   // 11008 + 2048 >> 12
  EXPECT_EQ(sat, false);
  EXPECT_EQ(Demap::llr_value(64, 32, nullptr), 1);  // 2048 + 2048 = 4096, tie up
  EXPECT_EQ(Demap::llr_value(-64, 32, nullptr), -1);  // -2048 + 2047 >> 12 = -1, tie away
  // a non-zero metric rounds to +-1, never to zero
  EXPECT_EQ(Demap::llr_value(-63, 32, nullptr), -1);
  EXPECT_EQ(Demap::llr_value(63, 32, nullptr), 1);
  EXPECT_EQ(Demap::llr_value(1, 32, nullptr), 1);
  EXPECT_EQ(Demap::llr_value(0, 128, nullptr), 0);
  EXPECT_EQ(Demap::llr_value(5, 0, nullptr), 0);
  EXPECT_EQ(Demap::llr_value(3 * 2047, 255, &sat), 31);
  EXPECT_EQ(sat, true);
  EXPECT_EQ(Demap::llr_value(-3 * 2048, 255, &sat), -31);
  EXPECT_EQ(sat, true);
  EXPECT_EQ(Demap::llr_value(31 * 128, 32, &sat), 31);
  EXPECT_EQ(sat, false);
  EXPECT_EQ(Demap::llr_value(32 * 128, 32, &sat), 31);
  EXPECT_EQ(sat, true);

  // -------------------------------------------------------------------------
  // Logarithm, section 6.2: Es 2 units per symbol, Ee 1 per symbol gives
  // 10 log10(2 D^2) which is 45.15 dB, ETAB and MTAB by hand
  // -------------------------------------------------------------------------
  // Es = 2: e 1, f 0 -> ETAB[15] + MTAB[0], ETAB[15] = round(770.64 * 15)
  // = 11560; Ee = 1: e 0, f 0 -> ETAB[0] + MTAB[0], MTAB cancels
  EXPECT_EQ(Demap::snr_db(1, 2), 11560);
  // Ee = 0 is taken as 1
  EXPECT_EQ(Demap::snr_db(0, 2), 11560);
  // Ee = 2^14 * 2, Es = 2: 0 dB
  EXPECT_EQ(Demap::snr_db(1u << 15, 2), 0);
  // Ee = 3 * 2^20: e 21, f 64: 256*10*log10(1.50390625) = 453.7 -> 454
  // Es = 3 * 2^6: e 7, f 64 -> same mantissa, so SNR = ETAB[21] - ETAB[21] = 0
  EXPECT_EQ(Demap::snr_db(3u << 20, 3u << 6), 0);

  // -------------------------------------------------------------------------
  // One clean superframe at P = 4, one beat per cycle: header matched,
  // QPSK, sent with TLAST, status one cycle after TLAST
  // -------------------------------------------------------------------------
  const int p = 4;
  Demap dm(p);
  std::vector<LlrBeat> llrs;
  std::vector<StatusRecord> records;
  long last_cycle = -1;
  long status_cycle = -1;
  for (int cycle = 0; cycle < SF_SYMBOLS / p + 12; cycle++) {
    DemapIn in;
    in.state = 4;
    int b = cycle;
    if (b < SF_SYMBOLS / p) {
      in.valid = true;
      in.beat.tag.beat_idx = b;
      in.beat.tag.sof = b == 0;
      in.beat.tag.framed = true;
      in.beat.tag.track = true;
      for (int j = 0; j < p; j++) {
        int n = b * p + j;
        in.beat.x[j] = n < 64 ? corner(HDR_X[n]) : Cplx(390, -380);
        in.beat.y[j] = n < 64 ? corner(HDR_Y[n]) : Cplx(-384, 384);
      }
    }
    DemapOut out = dm.step(in);
    if (out.llr_valid) {
      llrs.push_back(out.llr);
      if (out.llr.last) last_cycle = cycle;
    }
    if (out.sts_valid) {
      records.push_back(out.sts);
      status_cycle = cycle;
    }
  }
  EXPECT_EQ(llrs.size(), static_cast<size_t>(SF_SYMBOLS / p));
  EXPECT_EQ(records.size(), 1u);
  EXPECT_EQ(last_cycle, SF_SYMBOLS / p - 1 + 8);   // DEMAP_LAT
  EXPECT_EQ(status_cycle, last_cycle + 1);
  if (!llrs.empty()) {
    EXPECT_EQ(llrs.front().sof, true);
    EXPECT_EQ(llrs.front().payload, 0u);
    EXPECT_EQ(llrs.back().last, true);
    // 3 * 390 * 32 / 4096 = 9.14 -> 9, 3 * -380 * 32 / 4096 = -8.9 -> -9
    EXPECT_EQ(llrs.back().llr[0][0][0], 9);
    EXPECT_EQ(llrs.back().llr[0][0][1], -9);
    EXPECT_EQ(llrs.back().payload, 0xfu);
  }
  if (!records.empty()) {
    const StatusRecord& r = records.front();
    EXPECT_EQ(r.sf_count, 1u);
    EXPECT_EQ(r.hdr_matches, 128u);
    EXPECT_EQ(r.hdr_miss, false);
    EXPECT_EQ(r.framed, true);
    EXPECT_EQ(r.cut, false);
    // payload symbols 8192 - 64 - 254 = 7874 per output; Es 18 per symbol,
    // Ee 36 + 16 on X and 0 on Y
    int64_t es = 7874 * 2 * 18;
    int64_t ee = 7874 * 52;
    EXPECT_EQ(r.snr, Demap::snr_db(static_cast<uint64_t>(ee), static_cast<uint64_t>(es)));
  }

  // -------------------------------------------------------------------------
  // Input rotator of osd_mimo, sections 3.1 and 4 of its document
  // -------------------------------------------------------------------------
  {
    // P = 8, 11 taps, centre tap C = 4 of 256 on hxx and hyy
    Mimo mimo(8, 11);
    const int centre = 4;
    Cplx rot_seen[40];
    Cplx eq_x[40][8];
    bool eq_valid[40] = {};
    for (int c = 0; c < 40; c++) {
      MimoIn in;
      in.state = 3;
      in.cfg.rot_step = 1;
      in.cfg.rot_leak = 0;
      in.load = c == 0;
      in.swap = c == 1;
      in.taps[0][centre] = Cplx(256, 0);
      in.taps[3][centre] = Cplx(256, 0);
      // beats 0 to 2 in cycles 2 to 4, beat 3 in cycle 25 after the update
      int beat = c >= 2 && c <= 4 ? c - 2 : (c == 25 ? 3 : -1);
      if (beat >= 0) {
        in.valid = true;
        in.beat.tag.beat_idx = beat;
        in.beat.tag.sof = beat == 0;
        for (int i = 0; i < 16; i++) in.beat.x[i] = Cplx(400, 0);
      }
      // references of beat 1 (eq_beat in cycle 13): X of both picks plus 200
      if (c == 14) {
        in.ref_valid = true;
        in.ref_tag.beat_idx = 1;
        in.ref[0][0] = Cplx(600, 0);
        in.ref[1][0] = Cplx(600, 0);
      }
      in.cma_entry = c == 30;
      MimoOut out = mimo.step(in);
      rot_seen[c] = out.rot[0][0];
      eq_valid[c] = out.eq_valid;
      for (int j = 0; j < 8; j++) eq_x[c][j] = out.eq.x[j];
    }
    // identity and ROT_LAT + MIMO_LAT = 10 cycles
    EXPECT_EQ(eq_valid[12], true);
    EXPECT_EQ(eq_x[12][0].re, 0);
    EXPECT_EQ(eq_x[12][2].re, 400);
    EXPECT_EQ(eq_x[13][0].re, 400);
    // Taps C - 1 and C + 1 are zero, so only tap C carries the error:
    // eps = (256 * 200 + 128) >>> 8 = 200, G = 2 * 200 * 400 = 160000,
    // Acc = 2^20 + (160000 >>> 1) = 1128576, R = (Acc + 128) >>> 8 = 4409
    // at the end of cycle d + 10 = 24
    EXPECT_EQ(rot_seen[24].re, 4096);
    EXPECT_EQ(rot_seen[25].re, 4409);
    EXPECT_EQ(rot_seen[25].im, 0);
    // beat 3 rotated: (4409 * 400 + 2048) >>> 12 = 431, history of beat 2 at 400
    EXPECT_EQ(eq_valid[35], true);
    EXPECT_EQ(eq_x[35][1].re, 400);
    EXPECT_EQ(eq_x[35][2].re, 431);
    // entry to CMA returns R to identity at the end of its cycle
    EXPECT_EQ(rot_seen[30].re, 4409);
    EXPECT_EQ(rot_seen[31].re, 4096);
  }

  // -------------------------------------------------------------------------
  // Row shift direction, section 7.2 of the osd_upd document: the held
  // centroid m against D = 64 ((N - 1) / 2 - C), a tie delays
  // -------------------------------------------------------------------------
  {
    struct ShiftCase {
      int ntaps;
      bool parity;
      std::vector<uint32_t> shifts;
      int32_t centroid;  // held centroid seen by the last shift
      int x;
      int y;
    };
    const ShiftCase cases[] = {
        {7, true, {1}, 64, 5, 3},      // N = 7, C = 2, D = 64: tie, row X delayed
        {7, true, {3, 1}, 192, 5, 3},  // both delayed, then m > D advances row Y
        {7, true, {3, 3}, 192, 3, 3},  // both named with m > D, both advanced
        {7, false, {2}, 0, 2, 4},      // m = 0, row Y delayed
        {9, true, {1}, 64, 5, 3},      // N = 9, C = 4, D = 0: row Y advanced
        {9, false, {1}, 0, 6, 4},      // tie, row X delayed
        {11, true, {2}, 64, 5, 7},     // N = 11, C = 4, D = 64: tie, row Y delayed
    };
    for (const ShiftCase& sc : cases) {
      ShiftResult r = run_shifts(sc.ntaps, sc.parity, sc.shifts);
      EXPECT_EQ(r.centroid, sc.centroid);
      EXPECT_EQ(r.x, sc.x);
      EXPECT_EQ(r.y, sc.y);
    }
  }

  // -------------------------------------------------------------------------
  // Spread flag, section 8.5 of the osd_upd document: 4 MX < 3 ES per row
  // -------------------------------------------------------------------------
  {
    TapSet taps{};
    EXPECT_EQ(Upd::spread_of(taps, 7), 0u);  // zero rows are never spread
    taps[0][2] = Cplx(256, 0);
    taps[3][3] = Cplx(0, -256);
    EXPECT_EQ(Upd::spread_of(taps, 7), 0u);
    taps[0][3] = Cplx(256, 0);  // X: MX 65536, ES 131072
    EXPECT_EQ(Upd::spread_of(taps, 7), 1u);
    // Y: MX 768 on tap 1, ES 1024, exactly three quarters, not spread
    taps[2] = TapRow{};
    taps[3] = TapRow{};
    taps[2][1] = Cplx(16, 0);
    taps[3][1] = Cplx(16, 16);
    taps[2][5] = Cplx(16, 0);
    EXPECT_EQ(Upd::spread_of(taps, 7), 1u);
    taps[2][5] = Cplx(16, 1);  // ES 1025
    EXPECT_EQ(Upd::spread_of(taps, 7), 3u);
  }

  // -------------------------------------------------------------------------
  // Parity restart, section 4.4 of the osd_ctx document: u 3, 6, 9, ...
  // -------------------------------------------------------------------------
  {
    // spread at the report that reaches H: restart, then the count starts
    // again and the later spread flag is not checked
    RestartResult a = run_restart({0, 1, 1, 1, 1});
    expect(same(a.flips, {1}), "restart at report 1", a.flips.empty() ? -1 : a.flips[0], 1);
    expect(same(a.inits, {1}), "init with the restart", a.inits.empty() ? -1 : a.inits[0], 1);
    expect(same(a.checks, {4}), "singularity check at u = 9", a.checks.empty() ? -1 : a.checks[0], 4);
    // no spread at H: the check is spent, a later spread flag does nothing
    RestartResult b = run_restart({1, 0, 1, 1});
    EXPECT_EQ(b.flips.size(), 0u);
    expect(same(b.checks, {2}), "singularity check at u = 9", b.checks.empty() ? -1 : b.checks[0], 2);
  }

  // -------------------------------------------------------------------------
  // Miss period and search hold, sections 3.2 and 3.5 of the osd_acq
  // document: MP = 2048 + 16 + 1 = 2065 beats at P = 4, the pulse 7 cycles
  // after the period's last beat
  // -------------------------------------------------------------------------
  {
    SearchResult plain = run_search({}, false);
    expect(same(plain.misses, {2071, 4136}), "miss pulses", plain.misses.empty() ? -1 : plain.misses[0], 2071);
    // a hold over cycles 2066 to 2075 drops the mark of beat 2064, and the
    // search restarts in 2076
    SearchResult held = run_search({2066, 2067, 2068, 2069, 2070, 2071, 2072, 2073, 2074, 2075}, false);
    expect(same(held.misses, {4147}), "miss pulse after a hold", held.misses.empty() ? -1 : held.misses[0], 4147);
    // a hold over cycles 3000 to 3009 restarts the count in 3010
    SearchResult later = run_search({3000, 3001, 3002, 3003, 3004, 3005, 3006, 3007, 3008, 3009}, false);
    expect(same(later.misses, {2071, 5081}), "miss pulses around a hold", later.misses.size() > 1 ? later.misses[1] : -1,
           5081);
    // a header starting in beat 2048 is evaluated with beat 2064, the
    // period's last, and its sync takes the place of the pulse
    SearchResult found = run_search({}, true);
    EXPECT_EQ(found.misses.size(), 0u);
    expect(same(found.syncs, {2071}), "sync at the period end", found.syncs.empty() ? -1 : found.syncs[0], 2071);
    EXPECT_EQ(found.sync_beat, 0);
  }

  // -------------------------------------------------------------------------
  // Report beside a search restart, section 3.5 of the osd_acq document
  // -------------------------------------------------------------------------
  {
    // the shift alone: beat 1023 is not counted, so the period runs over
    // beats 1024 to 3088 and pulses in 3095
    ShiftRestartResult kept = run_shift_restart(false);
    expect(same(kept.shifts, {1023}), "row shift", kept.shifts.empty() ? -1 : kept.shifts[0], 1023);
    expect(same(kept.misses, {3095, 5160}), "miss pulses after a shift", kept.misses.empty() ? -1 : kept.misses[0],
           3095);
    // an epoch step in the cycle of the shift restarts the search, and
    // beat 1023 is the first of the period: beats 1023 to 3087, pulse 3094
    ShiftRestartResult stepped = run_shift_restart(true);
    expect(same(stepped.shifts, {1023}), "row shift at the step", stepped.shifts.empty() ? -1 : stepped.shifts[0],
           1023);
    expect(same(stepped.misses, {3094, 5159}), "miss pulses after a shift at a step",
           stepped.misses.empty() ? -1 : stepped.misses[0], 3094);
  }

  // -------------------------------------------------------------------------
  // Edge retry and buffer error in SYNC, section 4.6 of the osd_ctx document
  // -------------------------------------------------------------------------
  {
    HoldResult h = run_hold();
    EXPECT_EQ(h.retry, 51);
    EXPECT_EQ(h.word, 0xe0001000u);  // 0x1000 - 2^29
    EXPECT_EQ(h.hold.size(), 10u);   // 51 to 60, through the freq_done
    if (!h.hold.empty()) {
      EXPECT_EQ(h.hold.front(), 51);
      EXPECT_EQ(h.hold.back(), 60);
    }
    EXPECT_EQ(h.win_start, 72);  // frame lock from the sync of cycle 70
    EXPECT_EQ(h.state_79, LOCK_SYNC);
    EXPECT_EQ(h.state_81, LOCK_BACKOFF);
    EXPECT_EQ(h.cnt.attempts, 1u);
    EXPECT_EQ(h.cnt.failures, 1u);
    EXPECT_EQ(h.cnt.lol_count, 0u);
  }

  // -------------------------------------------------------------------------
  // Pending commands dropped at an entry to CMA, section 7.1 of the osd_upd
  // document
  // -------------------------------------------------------------------------
  {
    std::pair<int, int> kept = run_cma_drop(false);
    EXPECT_EQ(kept.first, 5);  // row X delayed by two taps
    EXPECT_EQ(kept.second, 3);
    std::pair<int, int> dropped = run_cma_drop(true);
    EXPECT_EQ(dropped.first, 3);
    EXPECT_EQ(dropped.second, 3);
  }

  // -------------------------------------------------------------------------
  // Cut superframe, loss of lock beside a sof beat and snr_low, sections
  // 6.2, 7.1 and 7.2 of the osd_demap document
  // -------------------------------------------------------------------------
  {
    // cut in cycle 1000: beats 0 to 992 sent, one closing beat, the tail's
    // LAST beat ends nothing, the second superframe ends unsent
    CutResult c = run_cut(true, true);
    EXPECT_EQ(c.beats, 993);
    EXPECT_EQ(c.closing, 1);
    EXPECT_EQ(c.ends, 2);
    EXPECT_EQ(c.records, 2);
    // loss of lock beside the second sof beat: the first is sent whole, the
    // second is neither opened nor cut
    CutResult l = run_cut(false, true);
    EXPECT_EQ(l.beats, SF_SYMBOLS / 4);
    EXPECT_EQ(l.closing, 0);
    EXPECT_EQ(l.ends, 2);
    EXPECT_EQ(l.records, 2);
    // the SNR threshold is above every result, so only framed superframes
    // are low
    if (l.snr_low.size() == 2) {
      EXPECT_EQ(l.snr_low[0], true);
      EXPECT_EQ(l.snr_low[1], true);
    }
    CutResult u = run_cut(false, false);
    if (u.snr_low.size() == 2) {
      EXPECT_EQ(u.snr_low[0], true);
      EXPECT_EQ(u.snr_low[1], false);
    }
  }

  // -------------------------------------------------------------------------
  // Frame-lock preset inside the tail of a cut superframe, section 7.2 of
  // the osd_demap document: the preset beat begins a count and ends the
  // tail, so the LAST beat of the preset count ends a superframe
  // -------------------------------------------------------------------------
  {
    // preset to 1000 in cycle 700: LAST (2047) reaches stage 8 in cycle
    // 700 + 1047 + 8, and the next count opens and ends a whole superframe
    PresetResult a = run_preset(1000);
    EXPECT_EQ(a.closing, 1);
    EXPECT_EQ(static_cast<int>(a.ends.size()), 3);
    if (a.ends.size() == 3) {
      EXPECT_EQ(a.ends[0], 501);
      EXPECT_EQ(a.ends[1], 700 + 1047 + 8);
      EXPECT_EQ(a.ends[2], 700 + 1047 + 8 + SF_SYMBOLS / 4);
    }
    EXPECT_EQ(a.records, 3);
    // preset onto LAST itself: that beat begins the count and ends a
    // superframe in its own stage 8 cycle
    PresetResult l = run_preset(SF_SYMBOLS / 4 - 1);
    EXPECT_EQ(static_cast<int>(l.ends.size()), 3);
    if (l.ends.size() == 3) {
      EXPECT_EQ(l.ends[1], 708);
      EXPECT_EQ(l.ends[2], 708 + SF_SYMBOLS / 4);
    }
  }

  // -------------------------------------------------------------------------
  // Windows after a tap change, sections 5.1 and 7.5 of the osd_upd
  // document: in DD the shift at 208 stops the updates from every buffered
  // window and from the windows of the old bank. The load of cycle 223
  // carries the shifted taps and arms B, the swap of 224 gives the new bank
  // to the beats entering from 225, so the window of 226 is the first
  // current one, and it is served LEAD slots later in cycle 290.
  // -------------------------------------------------------------------------
  {
    std::vector<int> dd = run_stale(MODE_DD);
    int first = -1;
    for (int t : dd)
      if (t > 208) {
        first = t;
        break;
      }
    EXPECT_EQ(first, 290);
    // before the shift every slot cycle issues, the command's own cycle not
    expect(!dd.empty() && dd.front() == 200, "DD issue before the shift", dd.empty() ? -1 : dd.front(), 200);
    // CMA takes every entry, the command's slot cycle 0 excepted
    std::vector<int> cma = run_stale(MODE_CMA);
    int after = -1;
    for (int t : cma)
      if (t >= 208) {
        after = t;
        break;
      }
    EXPECT_EQ(after, 209);
  }

  // -------------------------------------------------------------------------
  // Timing integrator at a CMA entry, section 7.8 of the osd_tr document:
  // a centroid report in TRACK moves INTEG, and the entry restarts INTEG
  // and DELTA from zero
  // -------------------------------------------------------------------------
  {
    Tr tr(4);
    int64_t integ_track = 0;
    int64_t integ_after = -1;
    int64_t delta_after = -1;
    for (int t = 0; t < 20; t++) {
      TrIn in;
      in.state = t < 10 ? LOCK_TRACK : LOCK_CMA;
      in.cma_entry = t == 10;
      in.cent_valid = t == 5;
      in.centroid = 16;  // a quarter tap off the centre
      tr.step(in);
      if (t == 9) integ_track = tr.integ();
      if (t == 10) {
        integ_after = tr.integ();
        delta_after = tr.delta();
      }
    }
    expect(integ_track != 0, "INTEG after a centroid report", static_cast<long>(integ_track), 1);
    EXPECT_EQ(integ_after, 0);
    EXPECT_EQ(delta_after, 0);
  }

  if (failures != 0) {
    std::printf("model self-test: %d failures\n", failures);
    return 1;
  }
  std::printf("model self-test passed\n");
  return 0;
}

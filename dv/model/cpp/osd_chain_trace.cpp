// =============================================================================
// osd_chain_trace.cpp : acquisition events of the chained model
// =============================================================================

// Every standard header of the models is included first, so that the
// define below reaches only the models' own classes.
#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

// The trace reads registers of the unit models that have no accessor, so
// their private members are opened for this file alone. The models
// themselves are linked unchanged.
#define private public
#include "osd_top_model.h"
#undef private

using namespace osd_model;

namespace {

constexpr uint32_t PAGE = 0x100;
constexpr uint32_t CTRL = 0x00;
constexpr uint32_t APPLY = 0x04;

struct Write {
  uint32_t addr;
  uint32_t data;
  long from;  // first stimulus line of the setup phase
};

// one stimulus line: the valid flag, then 2P X and 2P Y words
bool next_beat(FILE* file, int p, InBeat& beat) {
  unsigned flag = 0;
  beat.valid = false;
  if (fscanf(file, "%x", &flag) != 1) return false;
  for (int k = 0; k < 4 * p; k++) {
    unsigned word = 0;
    if (fscanf(file, "%x", &word) != 1) return false;
    Cplx sample(sext(word >> 9, 9), sext(word & 0x1ff, 9));
    (k < 2 * p ? beat.x[k] : beat.y[k - 2 * p]) = sample;
  }
  beat.valid = flag == 1;
  return true;
}

// the APB signals of one phase of a write
ApbIn phase(const Write& w, bool access) {
  ApbIn apb;
  apb.psel = true;
  apb.penable = access;
  apb.pwrite = true;
  apb.paddr = w.addr;
  apb.pwdata = w.data;
  apb.pstrb = 0xf;
  return apb;
}

// last values printed per context, so that only changes are printed
struct Seen {
  int state = -1;
  uint32_t foe_word = 0;
  bool framed = false;
  bool check_out = false;
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 6) {
    fprintf(stderr,
            "usage: osd_chain_trace NSC P NTAPS MOD16_MASK STIM0 [STIM1 ...] [ARG ...]\n"
            "       OFFSET=VALUE  writes a context register (page offset in hex) of every context\n"
            "       reset=N       holds reset for the first N stimulus lines (at least 1)\n"
            "       C@LINE        starts the writes of context C at stimulus line LINE\n"
            "       lines=N       stops after N stimulus lines\n"
            "       slot=N lead=N sets the slot cycles (16) and the lead (4) of the build\n"
            "       llr=FILE      writes every LLR beat to FILE in the format of the LLR dump\n");
    return 2;
  }
  const int nsc = atoi(argv[1]);
  const int p = atoi(argv[2]);
  const int ntaps = atoi(argv[3]);
  const int mod16 = atoi(argv[4]);
  if (argc < 5 + nsc) {
    fprintf(stderr, "osd_chain_trace: %d stimulus files for %d subcarriers\n", argc - 5, nsc);
    return 2;
  }
  std::vector<FILE*> files;
  for (int c = 0; c < nsc; c++) {
    FILE* file = fopen(argv[5 + c], "r");
    if (file == nullptr) {
      fprintf(stderr, "osd_chain_trace: no stimulus file %s\n", argv[5 + c]);
      return 2;
    }
    files.push_back(file);
  }
  std::vector<Write> settings;
  long reset_lines = 0;
  long last_line = -1;
  int slot_cycles = 16;
  int lead = 4;
  std::vector<long> start(static_cast<size_t>(nsc), 0);
  FILE* llr_file = nullptr;
  for (int a = 5 + nsc; a < argc; a++) {
    std::string arg = argv[a];
    size_t eq = arg.find('=');
    size_t at = arg.find('@');
    if (arg.rfind("reset=", 0) == 0) {
      reset_lines = std::stol(arg.substr(6));
    } else if (arg.rfind("lines=", 0) == 0) {
      last_line = std::stol(arg.substr(6));
    } else if (arg.rfind("llr=", 0) == 0) {
      llr_file = fopen(arg.substr(4).c_str(), "w");
      if (llr_file == nullptr) {
        fprintf(stderr, "osd_chain_trace: cannot write %s\n", arg.substr(4).c_str());
        return 2;
      }
      fprintf(llr_file, "# cycle ctx cut sof mod16 payload tlast");
      for (int j = 0; j < p; j++)
        for (int q = 0; q < 2; q++)
          for (int b = 0; b < 4; b++) fprintf(llr_file, " s%d%c%d", j, q ? 'y' : 'x', b);
      fprintf(llr_file, "\n");
    } else if (arg.rfind("slot=", 0) == 0) {
      slot_cycles = std::stoi(arg.substr(5));
    } else if (arg.rfind("lead=", 0) == 0) {
      lead = std::stoi(arg.substr(5));
    } else if (at != std::string::npos && std::stoi(arg.substr(0, at)) < nsc) {
      start[static_cast<size_t>(std::stoi(arg.substr(0, at)))] = std::stol(arg.substr(at + 1));
    } else if (eq != std::string::npos) {
      settings.push_back({static_cast<uint32_t>(std::stoul(arg.substr(0, eq), nullptr, 16)),
                          static_cast<uint32_t>(std::stoul(arg.substr(eq + 1), nullptr, 0)), 0});
    } else {
      fprintf(stderr, "osd_chain_trace: argument %s not understood\n", argv[a]);
      return 2;
    }
  }

  Top top(nsc, p, ntaps, slot_cycles, lead);
  TopIn in;

  // the settings, then CTRL and APPLY, of every context
  std::vector<Write> writes;
  for (int c = 0; c < nsc; c++) {
    uint32_t page = PAGE * static_cast<uint32_t>(c + 1);
    long from = start[static_cast<size_t>(c)];
    for (const Write& w : settings) writes.push_back({page + w.addr, w.data, from});
    writes.push_back({page + CTRL, 1u | ((static_cast<uint32_t>(mod16) >> c & 1u) << 1), from});
    writes.push_back({page + APPLY, 1u, from});
  }

  // a context started later never holds back one started earlier
  std::stable_sort(writes.begin(), writes.end(), [](const Write& a, const Write& b) { return a.from < b.from; });

  std::vector<Seen> seen(static_cast<size_t>(nsc));
  size_t next = 0;
  bool access = false;
  bool idle = false;
  for (long cycle = 0;; cycle++) {
    bool any = false;
    for (int c = 0; c < nsc; c++) any = next_beat(files[static_cast<size_t>(c)], p, in.beat[c]) || any;
    if (!any || cycle == last_line) break;
    in.in_reset = cycle < std::max(reset_lines, 1L);
    in.apb = ApbIn();
    // every write is a setup cycle, an access cycle and an idle cycle, as
    // the testbench's APB master drives them
    if (idle) {
      idle = false;
    } else if (!in.in_reset && next < writes.size() && (access || cycle >= writes[next].from)) {
      in.apb = phase(writes[next], access);
      if (access) {
        next++;
        idle = true;
      }
      access = !access;
    }

    // engine reports that land in this cycle
    std::vector<bool> report(static_cast<size_t>(nsc), false);
    for (const auto& post : top.upd_.posts_)
      if (post.p0 + 17 + static_cast<uint64_t>(top.upd_.ns_) == top.upd_.cycle_) report[static_cast<size_t>(post.ctx)] = true;
    const std::vector<int> dd_before = [&] {
      std::vector<int> v;
      for (int c = 0; c < nsc; c++) v.push_back(static_cast<int>(top.ctx_.fsm_[c].dd));
      return v;
    }();

    top.step(in);

    for (int c = 0; c < nsc; c++) {
      size_t i = static_cast<size_t>(c);
      const auto& fsm = top.ctx_.fsm_[c];
      const auto& upd = top.upd_.ctx_[c];
      const auto& cmd = top.ctx_out_.cmd[c];
      const DemapOut& out = top.out(c);
      if (fsm.state != seen[i].state) {
        printf("TRACE %ld %d state %d dd %d rde %u\n", cycle, c, fsm.state, dd_before[i], fsm.rde);
        seen[i].state = fsm.state;
      }
      if (report[i]) {
        // sampling instant of the next beat in input samples, modulo one symbol
        const auto& tr = top.lanes_[i].tr_;
        double instant = static_cast<double>(tr.rd_ + 1) + static_cast<double>(tr.mu_) / (1 << 21);
        printf("TRACE %ld %d report %u %u settle %u parity %d instant %.3f taps", cycle, c, upd.report.energy,
               upd.report.updates, fsm.u, top.lanes_[i].tr().ted_parity ? 1 : 0, instant - 2.0 * std::floor(instant / 2.0));
        for (int row = 0; row < 2; row++)
          for (int k = 0; k < top.upd_.n_; k++) {
            double e = 0;
            for (int f = 2 * row; f < 2 * row + 2; f++)
              e += static_cast<double>(upd.h[f][k].re) * upd.h[f][k].re + static_cast<double>(upd.h[f][k].im) * upd.h[f][k].im;
            printf(" %.3f", e / (1024.0 * 1024.0 * 1024.0 * 1024.0));
          }
        printf("\n");
      }
      if (fsm.check_out != seen[i].check_out) {
        if (!fsm.check_out) printf("TRACE %ld %d sing_done orth %d\n", cycle, c, cmd.orth ? 1 : 0);
        seen[i].check_out = fsm.check_out;
      }
      if (cmd.orth) printf("TRACE %ld %d orth\n", cycle, c);
      if (cmd.apply_freq) printf("TRACE %ld %d freq %d\n", cycle, c, static_cast<int32_t>(cmd.freq));
      if (cmd.shift_row) printf("TRACE %ld %d shift %u\n", cycle, c, cmd.shift_row);
      if (fsm.framed != seen[i].framed) {
        const auto& cpr = top.lanes_[i].cpr_;
        printf("TRACE %ld %d framed %d swap %d quad %d %d\n", cycle, c, fsm.framed ? 1 : 0,
               cpr.swap_ ? 1 : 0, cpr.quad_[0], cpr.quad_[1]);
        seen[i].framed = fsm.framed;
      }
      if (out.sts_valid) {
        const StatusRecord& r = out.sts;
        printf("TRACE %ld %d status %u %u %d %d %d %d %u %d %u %u %u %u %u\n", cycle, c, r.sf_count, r.state,
               r.framed ? 1 : 0, r.cut ? 1 : 0, r.hdr_miss ? 1 : 0, r.mod16 ? 1 : 0, r.hdr_matches, r.snr,
               r.slip_count, r.slips, r.err_flags, r.lock_count, r.lol_count);
      }
      if (llr_file != nullptr && out.llr_valid) {
        const LlrBeat& b = out.llr;
        fprintf(llr_file, "%ld %d %d %d %d %u %d", cycle, c, b.cut ? 1 : 0, b.sof ? 1 : 0, b.mod16 ? 1 : 0,
                b.payload, b.last ? 1 : 0);
        for (int j = 0; j < p; j++)
          for (int q = 0; q < 2; q++)
            for (int k = 0; k < 4; k++) fprintf(llr_file, " %d", b.llr[j][q][k]);
        fprintf(llr_file, "\n");
      }
      if (out.win_done) {
        const auto& win = top.lanes_[i].demap_.win_;
        printf("TRACE %ld %d window %.2f pass %d\n", cycle, c, Demap::snr_db(win.ee, win.es) / 256.0,
               out.win_pass ? 1 : 0);
      }
    }
  }
  for (FILE* file : files) fclose(file);
  if (llr_file != nullptr) fclose(llr_file);
  return 0;
}

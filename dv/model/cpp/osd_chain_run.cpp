// =============================================================================
// osd_chain_run.cpp : chained model alone on channel stimulus files
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "osd_top_model.h"

using namespace osd_model;

namespace {

constexpr int RESET_CYCLES = 5;
constexpr uint32_t PAGE = 0x100;
constexpr uint32_t APPLY = 0x04;

// one stimulus line: valid flag, 2P X words and 2P Y words
bool read_beat(std::ifstream& file, int p, InBeat& beat) {
  std::string line;
  beat.valid = false;
  if (!std::getline(file, line)) return false;
  std::istringstream fields(line);
  std::string word;
  fields >> word;
  beat.valid = word == "1";
  for (int pol = 0; pol < 2; pol++)
    for (int k = 0; k < 2 * p; k++) {
      fields >> word;
      uint32_t v = static_cast<uint32_t>(std::stoul(word, nullptr, 16));
      Cplx s(sext(v >> 9, 9), sext(v & 0x1ff, 9));
      if (pol == 0) beat.x[k] = s;
      else beat.y[k] = s;
    }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 7) {
    fprintf(stderr, "usage: osd_chain_run NSC P NTAPS ENABLE_MASK MOD16_MASK STIM0 [STIM1 ...]\n");
    return 2;
  }
  int nsc = atoi(argv[1]);
  int p = atoi(argv[2]);
  int ntaps = atoi(argv[3]);
  int enable = atoi(argv[4]);
  int mod16 = atoi(argv[5]);
  if (argc != 6 + nsc) {
    fprintf(stderr, "osd_chain_run: %d stimulus files for %d subcarriers\n", argc - 6, nsc);
    return 2;
  }
  std::vector<std::ifstream> files;
  for (int c = 0; c < nsc; c++) {
    files.emplace_back(argv[6 + c]);
    if (!files.back()) {
      fprintf(stderr, "osd_chain_run: cannot read %s\n", argv[6 + c]);
      return 2;
    }
  }

  // reset, then CTRL of every enabled context and its APPLY, one APB write each
  Top top(nsc, p, ntaps, 16, 4);
  TopIn in;
  in.in_reset = true;
  for (int i = 0; i < RESET_CYCLES; i++) top.step(in);
  in.in_reset = false;
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (int c = 0; c < nsc; c++)
    if ((enable >> c) & 1) writes.push_back({PAGE * (c + 1), 1u | (((mod16 >> c) & 1u) << 1)});
  for (int c = 0; c < nsc; c++)
    if ((enable >> c) & 1) writes.push_back({PAGE * (c + 1) + APPLY, 1u});

  // lock state changes with the input symbols since the context's APPLY
  std::vector<long> beats(static_cast<size_t>(nsc), 0);
  std::vector<long> start(static_cast<size_t>(nsc), -1);
  std::vector<int> last(static_cast<size_t>(nsc), -1);
  size_t next = 0;
  bool access = false;
  for (long cycle = 0;; cycle++) {
    bool any = false;
    for (int c = 0; c < nsc; c++) any = read_beat(files[static_cast<size_t>(c)], p, in.beat[c]) || any;
    if (!any) break;
    in.apb = ApbIn();
    if (next < writes.size()) {
      in.apb.psel = true;
      in.apb.pwrite = true;
      in.apb.paddr = writes[next].first;
      in.apb.pwdata = writes[next].second;
      in.apb.pstrb = 0xf;
      in.apb.penable = access;
      if (access) {
        if ((writes[next].first & 0xff) == APPLY) {
          int c = static_cast<int>(writes[next].first / PAGE) - 1;
          start[static_cast<size_t>(c)] = beats[static_cast<size_t>(c)];
        }
        next++;
      }
      access = !access;
    }
    top.step(in);
    for (int c = 0; c < nsc; c++) {
      const DemapOut& o = top.out(c);
      if (!o.sts_valid) continue;
      printf("status cycle %ld context %d sf_count %u state %u framed %d slips %u slip_count %u err_flags %u\n",
             cycle, c, o.sts.sf_count, o.sts.state, o.sts.framed ? 1 : 0, o.sts.slips, o.sts.slip_count,
             o.sts.err_flags);
    }
    for (int c = 0; c < nsc; c++) {
      size_t i = static_cast<size_t>(c);
      if (in.beat[c].valid) beats[i]++;
      int state = top.state(c);
      if (state == last[i]) continue;
      long symbols = start[i] < 0 ? 0 : (beats[i] - start[i]) * p;
      printf("cycle %ld context %d state %d after %ld symbols\n", cycle, c, state, symbols);
      last[i] = state;
    }
  }
  return 0;
}

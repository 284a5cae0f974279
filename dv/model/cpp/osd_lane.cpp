// =============================================================================
// osd_lane.cpp : subcarrier chain of the model
// =============================================================================

#include "osd_model.h"

namespace osd_model {

int coverage() { return 0; }

Lane::Lane(int p, int ntaps) : p_(p), ntaps_(ntaps) {}

Lane::~Lane() = default;

void Lane::input(const InBeat& beat) { (void)beat; }

bool Lane::pop_llr(LlrBeat& beat) {
  if (llr_.empty()) return false;
  beat = llr_.front();
  llr_.pop_front();
  return true;
}

bool Lane::pop_status(StatusRecord& rec) {
  if (sts_.empty()) return false;
  rec = sts_.front();
  sts_.pop_front();
  return true;
}

void pack_status(const StatusRecord& r, uint32_t out[4]) {
  uint32_t w0 = (r.sf_count & 0xffff) | ((r.state & 7) << 16) | (uint32_t(r.framed) << 19) |
                (uint32_t(r.cut) << 20) | (uint32_t(r.hdr_miss) << 21) | (uint32_t(r.mod16) << 22) |
                ((r.hdr_matches & 0xff) << 24);
  uint32_t w1 = (uint32_t(r.snr) & 0xffff) | ((r.slip_count & 0xffff) << 16);
  uint32_t w2 = (r.slips & 0xff) | ((r.err_flags & 0xff) << 8) | ((r.lock_count & 0xffff) << 16);
  uint32_t w3 = r.lol_count & 0xffff;
  out[0] = w0;
  out[1] = w1;
  out[2] = w2;
  out[3] = w3;
}

}  // namespace osd_model

// =============================================================================
// osd_model.h : bit-exact transaction-level model of one subcarrier
// =============================================================================

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <memory>

namespace osd_model {

// -----------------------------------------------------------------------------
// Integers and complex integers
// -----------------------------------------------------------------------------
struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
  Cplx() = default;
  Cplx(int64_t r, int64_t i) : re(r), im(i) {}
  bool operator==(const Cplx& o) const { return re == o.re && im == o.im; }
};

inline int64_t sext(uint64_t value, int width) {
  uint64_t m = 1ull << (width - 1);
  value &= (width == 64) ? ~0ull : ((1ull << width) - 1);
  return static_cast<int64_t>((value ^ m) - m);
}

inline int64_t sat(int64_t v, int width) {
  int64_t hi = (int64_t(1) << (width - 1)) - 1;
  int64_t lo = -(int64_t(1) << (width - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}

inline int64_t sat_sym(int64_t v, int64_t limit) { return v > limit ? limit : (v < -limit ? -limit : v); }

// arithmetic shift right with round half up: (v + 2^(s-1)) >> s
inline int64_t round_shift(int64_t v, int s) {
  if (s <= 0) return v << (-s);
  return (v + (int64_t(1) << (s - 1))) >> s;
}

// -----------------------------------------------------------------------------
// Frame format
// -----------------------------------------------------------------------------
constexpr int SF_SYMBOLS = 8192;
constexpr int HDR_SYMBOLS = 64;
constexpr int PILOT_SPACING = 32;
constexpr int NUM_PILOTS = 254;

extern const uint8_t HDR_X[HDR_SYMBOLS];
extern const uint8_t HDR_Y[HDR_SYMBOLS];
extern const uint8_t PILOT_X[NUM_PILOTS];
extern const uint8_t PILOT_Y[NUM_PILOTS];

inline bool is_header(int n) { return n < HDR_SYMBOLS; }
inline bool is_pilot(int n) { return n >= HDR_SYMBOLS && n % PILOT_SPACING == 0; }
inline bool is_payload(int n) { return !is_header(n) && !is_pilot(n); }

// -----------------------------------------------------------------------------
// Beats
// -----------------------------------------------------------------------------
constexpr int MAX_P = 8;

struct Tag {
  int beat_idx = 0;
  bool sof = false;
  bool cfg_epoch = false;
  int nco_epoch = 0;
  bool framed = false;
  bool track = false;
  bool bank = false;
};

struct InBeat {
  bool valid = false;
  std::array<Cplx, 2 * MAX_P> x{};
  std::array<Cplx, 2 * MAX_P> y{};
};

// osd_mimo output beat
struct EqBeat {
  Tag tag;
  std::array<Cplx, MAX_P> x{};
  std::array<Cplx, MAX_P> y{};
};

// osd_cpr output beat, the input of osd_demap
struct CprBeat {
  Tag tag;
  std::array<Cplx, MAX_P> x{};
  std::array<Cplx, MAX_P> y{};
  std::array<uint8_t, MAX_P> quad_x{};
  std::array<uint8_t, MAX_P> quad_y{};
  bool slip = false;
  bool slip_repaired = false;
};

struct LlrBeat {
  int llr[MAX_P][2][4] = {};
  uint32_t payload = 0;
  bool mod16 = false;
  bool sof = false;
  bool cut = false;
  bool last = false;
};

struct StatusRecord {
  uint32_t sf_count = 0;
  uint32_t state = 0;
  bool framed = false;
  bool cut = false;
  bool hdr_miss = false;
  bool mod16 = false;
  uint32_t hdr_matches = 0;
  int32_t snr = 0;
  uint32_t slip_count = 0;
  uint32_t slips = 0;
  uint32_t err_flags = 0;
  uint32_t lock_count = 0;
  uint32_t lol_count = 0;
  uint32_t gain = 0x4000;
};

void pack_status(const StatusRecord& rec, uint32_t out[4]);

}  // namespace osd_model

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "eu_model_common.h"
#include "eu_model_fp.h"

namespace eu {

constexpr int kRelayResultWords = 9;
constexpr int kStsTapsMax = 256;
constexpr int kStsTapBits = 25;

// Verdict word
constexpr unsigned kVerdictEvaluated = 0;  // 4 bits
constexpr unsigned kVerdictFailed = 4;     // 4 bits
constexpr unsigned kVerdictNoStsFp = 1u << 8;
constexpr unsigned kVerdictLowGain = 1u << 9;
constexpr unsigned kVerdictAliased = 1u << 10;
constexpr unsigned kVerdictPass = 1u << 11;
constexpr unsigned kVerdictSfdLate = 1u << 12;
constexpr unsigned kVerdictSfdMissing = 1u << 13;
constexpr unsigned kVerdictStsShort = 1u << 14;
constexpr unsigned kVerdictPreLate = 1u << 15;

constexpr int kVouchOctaves = 3;  // VOUCH, fixed

enum RelayCheck { kCheckFpDiff = 0, kCheckGain = 1, kCheckEarly = 2, kCheckPower = 3 };

struct RelayConfig {
  unsigned fp_diff = 128;     // time units
  unsigned peak_frac = 64;    // u0.8
  unsigned early_len = 16;    // taps
  unsigned early_guard = 8;   // taps
  unsigned early_mult = 64;   // u12.4
  unsigned power_lo = 4;      // u4.4
  unsigned power_hi = 64;     // u4.4
  unsigned min_pnr = 16;
  unsigned alias_mult = 255;  // u4.4
  unsigned alias_guard = 16;  // samples
  unsigned space_margin = 4;  // octaves
  unsigned space_count = 8;   // pulse spacings per side
  bool space_early = true;
  bool space_late = false;
  unsigned space_mult = 160;   // u4.4
  unsigned floor_noise = 128;  // u12.4
  unsigned floor_side = 512;   // u12.4
  unsigned depth = 512;        // u12.4
};

struct RelayFrame {
  bool pre_valid = false;  // a preamble result counts for the frame
  FpResult pre;
  FpResult sts;
  uint64_t boundary_time = 0;  // T(B)
  unsigned lead = 0;           // w, samples
  unsigned pulses = 0;
  unsigned acc_syms = 0;
  unsigned sym_samples = 0;  // N
  bool spacing8 = true;      // 256-tap window, else 128
  std::vector<int> code;     // L elements, +1, -1 or 0
  unsigned rx_ant_dly = 0;
  std::vector<Cplx> taps;  // STS taps, the window
  bool taps_err = false;   // every tap read is refused
  int err_read = -1;       // the read of this place in the job is refused
  bool sfd_offset_hit = false;  // the search per chip offset found the SFD
  unsigned sfd_offset = 0;      // chips from the reference path to that SFD
};

// Value m * 2^e with m in [2^15, 2^16), or zero when m is 0
struct Scaled {
  uint32_t m = 0;
  int e = 0;
};

Scaled scaled_of(unsigned __int128 x);
Scaled scaled_mul(const Scaled &a, const Scaled &b);
Scaled scaled_shift(const Scaled &a, int k);
Scaled scaled_add(const Scaled &a, const Scaled &b);
bool scaled_less(const Scaled &a, const Scaled &b);

struct RelayTrace {
  int instant = 0;  // c, the STS tap nearest the preamble first path
  std::vector<int> addresses;  // every tap read, in order
  uint64_t p_at = 0, p_nb = 0;
  int region_lo = 0;
  int region_hi = 0;
  int alias_limit = 0;
  int reads = 0;
  unsigned __int128 energy = 0;
  bool alias_hit = false;
  bool read_err = false;
  unsigned weight = 0;
  int outside = 0;  // instant taps outside the window, one cycle each
  bool vouched = false;
};

struct RelayResult {
  std::array<uint32_t, kRelayResultWords> words{};
  uint32_t verdict() const { return words[0]; }
};

RelayResult relay_model(const RelayFrame &frame, const RelayConfig &cfg, RelayTrace *trace = nullptr);

// Verdict of a frame that ends without an STS job, every other word zero
RelayResult relay_frame_end(bool sfd_found);

}  // namespace eu

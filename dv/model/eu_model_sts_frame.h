#pragma once

#include <complex>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "eu_sts_frame.h"

namespace eu {

constexpr int kStsD0 = 48;  // samples from the reference RMARKER to B

// STS WINDOW
// Lead w = min(2E + MARGIN, W - 1) samples, with the reference path at tap w
inline int sts_window_lead(int early_chips, int margin, int taps) {
  return 2 * early_chips + margin < taps - 1 ? 2 * early_chips + margin : taps - 1;
}

// RELAY_PRE_FP from the PRE_FP word (f 10.6, peak p): f - 64N + 64 D0, or
// f - 128N + 64 D0 when f > 64p + 32 (wrapped back-search)
int32_t relay_pre_fp(uint32_t first_path, int sym_samples);

// RELAY_STS_FP from the STS first path g (8.6): g - 64w
int32_t relay_sts_fp(uint32_t first_path, int lead);

// Reference RMARKER T(B) - 64 D0, taken back out of RX_TS and the preamble
// first path
uint64_t reference_from_rx_ts(uint64_t rx_ts, uint32_t rx_ant_dly, uint32_t first_path, int sym_samples);

// STS timestamp, the STS first path's RMARKER less the RX antenna delay
uint64_t sts_timestamp(uint64_t reference, int32_t relay_sts, uint32_t rx_ant_dly);

// Double-precision STS CIR, sts[t] = sum over pulses of pol_n x(p_n - w + t),
// where sample(p) gives the receive stream p samples after the reference
// RMARKER.
std::vector<std::complex<double>> sts_correlation(const std::function<std::complex<double>(double)>& sample,
                                                  const StsFormat& layout, const std::vector<int8_t>& polarities,
                                                  int lead);

// VERDICT
enum class Verdict {
  Pass,          // benign frame
  Relay,         // at least one relay reason
  Aliased,       // channel longer than the preamble symbol
  RelayAliased,  // relay reason and aliasing reason together
  NoSts,         // no STS gain at all
  NotPass,       // anything but a pass
  PassOrStsShort,  // a pass, or STS_SHORT without a relay reason
};

// Rules every verdict word obeys, whatever the frame
bool verdict_consistent(uint32_t word, std::string& why);

// Verdict of a frame that ends without an STS job: SFD_MISSING when its SFD
// was not found, NO_STS_FP when it was, every other bit clear. Every result
// word but the verdict is then zero.
inline uint32_t frame_end_verdict(bool sfd_found) { return sfd_found ? 1u << 8 : 1u << 13; }

bool verdict_expected(uint32_t word, Verdict expected, std::string& why);

// PASS clear and at least one relay reason, a failed check or SFD_LATE
inline bool relay_flagged(uint32_t word) { return !(word & (1u << 11)) && (word & 0x10F0u) != 0; }
inline bool verdict_pass(uint32_t word) { return (word & (1u << 11)) != 0; }
// a failed check or SFD_LATE
inline bool relay_reason(uint32_t word) { return (word & 0x10F0u) != 0; }

std::string verdict_text(uint32_t word);

}  // namespace eu

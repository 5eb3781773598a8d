#include "eu_model_sts_frame.h"

#include <cstdio>

namespace eu {

namespace {
constexpr uint32_t kEvaluated = 0xFu;
constexpr uint32_t kFailed = 0xF0u;
constexpr uint32_t kNoStsFp = 1u << 8;
constexpr uint32_t kLowGain = 1u << 9;
constexpr uint32_t kAliased = 1u << 10;
constexpr uint32_t kPass = 1u << 11;
constexpr uint32_t kSfdLate = 1u << 12;
constexpr uint32_t kSfdMissing = 1u << 13;
constexpr uint32_t kStsShort = 1u << 14;
constexpr uint32_t kPreLate = 1u << 15;
constexpr uint64_t kMask40 = (uint64_t(1) << 40) - 1;
}  // namespace

// A first path after the peak of the PRE_FP word comes from a wrapped
// back-search and stands one symbol earlier.
static int64_t pre_symbols(uint32_t pre_fp_word) {
  const uint32_t f = pre_fp_word & 0xFFFF;
  const uint32_t peak = (pre_fp_word >> 16) & 0x3FF;
  return f > 64 * peak + 32 ? 2 : 1;
}

int32_t relay_pre_fp(uint32_t first_path, int sym_samples) {
  return int32_t(int64_t(first_path & 0xFFFF) - pre_symbols(first_path) * 64 * sym_samples + 64 * kStsD0);
}

int32_t relay_sts_fp(uint32_t first_path, int lead) { return int32_t(first_path & 0xFFFF) - 64 * lead; }

uint64_t reference_from_rx_ts(uint64_t rx_ts, uint32_t rx_ant_dly, uint32_t first_path, int sym_samples) {
  return (rx_ts + rx_ant_dly - (first_path & 0xFFFF) + uint64_t(pre_symbols(first_path)) * 64 * uint64_t(sym_samples) -
          64 * uint64_t(kStsD0)) &
         kMask40;
}

uint64_t sts_timestamp(uint64_t reference, int32_t relay_sts, uint32_t rx_ant_dly) {
  return (reference + uint64_t(int64_t(relay_sts)) - rx_ant_dly) & kMask40;
}

std::vector<std::complex<double>> sts_correlation(const std::function<std::complex<double>(double)>& sample,
                                                  const StsFormat& layout, const std::vector<int8_t>& polarities,
                                                  int lead) {
  const size_t taps = layout.window_taps();
  std::vector<std::complex<double>> cir(taps);
  for (size_t n = 0; n < layout.pulses(); ++n) {
    const double position = 2.0 * double(layout.pulse_chip(n)) - lead;
    for (size_t t = 0; t < taps; ++t) cir[t] += double(polarities[n]) * sample(position + double(t));
  }
  return cir;
}

bool verdict_consistent(uint32_t word, std::string& why) {
  const uint32_t evaluated = word & kEvaluated;
  const uint32_t failed = (word & kFailed) >> 4;
  const bool pass_rule =
      evaluated == kEvaluated && failed == 0 && !(word & (kAliased | kSfdLate | kSfdMissing | kStsShort));
  if (word >> 16) why = "bits 31:16 set";
  else if (failed & ~evaluated) why = "a check failed without being evaluated";
  else if (bool(word & kPass) != pass_rule) why = "PASS does not follow EVALUATED, FAILED and ALIASED";
  else if ((word & kSfdMissing) && word != kSfdMissing) why = "SFD_MISSING with another bit";
  else if ((word & kNoStsFp) && (word & kLowGain)) why = "NO_STS_FP with LOW_GAIN";
  else if ((word & (kNoStsFp | kLowGain)) && evaluated) why = "a check evaluated with NO_STS_FP or LOW_GAIN";
  else if ((word & kStsShort) && (evaluated & 0x9u)) why = "STS_SHORT with check 0 or 3 evaluated";
  else if ((word & kPreLate) && (!(evaluated & 0x1u) || (failed & 0x1u)))
    why = "PRE_LATE without an evaluated first-path check or with a failed one";
  else return true;
  return false;
}

bool verdict_expected(uint32_t word, Verdict expected, std::string& why) {
  if (!verdict_consistent(word, why)) return false;
  const bool pass = word & kPass;
  const bool failed = word & kFailed;
  const bool aliased = word & kAliased;
  switch (expected) {
    case Verdict::Pass:
      if (!pass || (word & (kNoStsFp | kLowGain))) why = "benign frame did not pass";
      else return true;
      return false;
    case Verdict::Relay:
      if (!relay_flagged(word)) why = "relay carries no failed check";
      else return true;
      return false;
    case Verdict::Aliased:
      if (!aliased || pass) why = "long channel without ALIASED";
      else return true;
      return false;
    case Verdict::RelayAliased:
      if (!aliased || !(failed || (word & kSfdLate)) || pass) why = "relay with a late echo lacks ALIASED or its relay reason";
      else return true;
      return false;
    case Verdict::NoSts:
      if (pass || !(word & (kNoStsFp | kLowGain))) why = "frame with no STS gain lacks NO_STS_FP and LOW_GAIN";
      else return true;
      return false;
    case Verdict::NotPass:
      if (pass) why = "frame passed";
      else return true;
      return false;
    case Verdict::PassOrStsShort:
      if (relay_reason(word)) why = "benign frame with a relay reason";
      else if (!pass && !(word & kStsShort)) why = "benign frame neither passed nor STS_SHORT";
      else if (pass && (word & (kNoStsFp | kLowGain))) why = "pass without STS gain";
      else return true;
      return false;
  }
  return false;
}

std::string verdict_text(uint32_t word) {
  char text[160];
  std::snprintf(text, sizeof text, "0x%04x (evaluated %x failed %x%s%s%s%s%s%s%s%s)", word, word & kEvaluated,
                (word & kFailed) >> 4, word & kNoStsFp ? " NO_STS_FP" : "", word & kLowGain ? " LOW_GAIN" : "",
                word & kAliased ? " ALIASED" : "", word & kPass ? " PASS" : "", word & kSfdLate ? " SFD_LATE" : "",
                word & kSfdMissing ? " SFD_MISSING" : "", word & kStsShort ? " STS_SHORT" : "",
                word & kPreLate ? " PRE_LATE" : "");
  return text;
}

}  // namespace eu

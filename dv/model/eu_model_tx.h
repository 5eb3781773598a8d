#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace eu {

// TIME BASE
constexpr int kTsBits = 40;
constexpr uint64_t kTsMask = (uint64_t(1) << kTsBits) - 1;
constexpr uint64_t kUnitsPerChip = 128;
constexpr uint64_t kUnitsPerCycle = 256;
constexpr uint64_t kChipTimeMask = kTsMask & ~uint64_t(0x7F);
constexpr uint64_t kCycleTimeMask = kTsMask & ~uint64_t(0xFF);
constexpr int kTxPortLatency = 3;
constexpr int kRxPortLatency = 14;
constexpr int kTxLateCheckCycles = 3;  // command pulse to late rule

inline uint64_t ts_wrap(uint64_t value) { return value & kTsMask; }
inline uint64_t ts_add(uint64_t a, int64_t b) { return ts_wrap(a + uint64_t(b)); }

// 40-bit difference read as two's complement
inline int64_t ts_signed(uint64_t value) {
  value &= kTsMask;
  return (value >> (kTsBits - 1)) ? int64_t(value) - (int64_t(1) << kTsBits) : int64_t(value);
}

// REGISTER TABLES
// Element j sits in word j/16 at bits 2(j%16)+1:2(j%16). The unused encoding
// 10 reads as zero.
std::vector<int> decode_trits(const std::vector<uint32_t>& words, int count);
std::vector<uint32_t> encode_trits(const std::vector<int>& values, int words);

// FRAME
struct TxFrameConfig {
  std::vector<int> code;  // c_0 .. c_{L-1}, values -1, 0, +1
  int delta_log2 = 2;
  int pre_syms = 64;
  std::vector<int> sfd;  // p_0 .. p_{S-1}
  uint64_t tx_time = 0;  // TX_TIME as written, bits 6:0 ignored
  uint32_t tx_ant_dly = 0;
  uint32_t tx_lead = 64;  // cycles

  int code_len() const { return int(code.size()); }
  int delta() const { return 1 << delta_log2; }
  int sfd_len() const { return int(sfd.size()); }
  int symbol_chips() const { return code_len() * delta(); }
  int sym_samples() const { return 2 * symbol_chips(); }
};

bool pair_legal(int code_len, int delta_log2);

// Preamble then SFD, element 0 and pattern value 0 first.
std::vector<int> tx_chip_sequence(const TxFrameConfig& config);

struct TxSchedule {
  uint64_t rmarker = 0;      // chip-exact RMARKER time
  uint64_t span_chips = 0;   // (P + S) L delta
  uint64_t first_chip = 0;   // time of the first preamble chip
  uint64_t start = 0;        // start pulse time
  int lane = 0;              // chip lane of the first chip
  uint64_t first_cycle = 0;  // counter of the cycle carrying the first chip
  uint64_t port_cycles = 0;  // cycles with tx_en high
  uint64_t tx_ts = 0;
};

TxSchedule tx_schedule(const TxFrameConfig& config);

// The start is late when start - counter - 256 TX_LEAD is negative, with
// counter the value in the cycle of the check.
bool tx_late(const TxSchedule& schedule, uint64_t check_counter, uint32_t tx_lead);

struct PortCycle {
  uint64_t counter;
  std::array<int, 2> chip;
};

// Every cycle with tx_en high, in order
std::vector<PortCycle> tx_port_cycles(const TxFrameConfig& config);

// RX TIMESTAMP
// T(B) from the latched counter, lane, interpolator phase and skipped origin
uint64_t boundary_time(uint64_t counter, int lane, int phase, bool origin_skipped);

// first_path is the 10.6 CIR index of the preamble first path
uint64_t rx_timestamp(uint64_t boundary, uint32_t first_path, int sym_samples, uint32_t rx_ant_dly);

// RMARKER of the reference path, D0 samples before B
uint64_t reference_rmarker(uint64_t boundary);

// Expected timestamp of a frame whose RMARKER reaches the antenna at time
// arrival (units, fractional)
double rx_truth(double arrival, uint32_t rx_ant_dly);

// Signed error of a 40-bit timestamp against a real-valued time, both mod 2^40
double ts_error(uint64_t seen, double expected);

}  // namespace eu

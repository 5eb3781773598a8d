#pragma once

#include <openssl/evp.h>

#include <array>
#include <cstdint>
#include <stdexcept>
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

// STS LAYOUT
// Gaps keep bits 15:3 only, as the registers do.
struct StsLayout {
  int segs = 0;  // 0 is a frame without STS
  bool spacing8 = false;
  int seg_kchips = 1;
  int gap0 = 256;
  int gap = 0;

  int spacing() const { return spacing8 ? 8 : 4; }
  int gap0_chips() const { return gap0 & 0xFFF8; }
  int gap_chips() const { return gap & 0xFFF8; }
  int seg_chips() const { return seg_kchips * 1024; }
  int pulses() const { return segs * seg_chips() / spacing(); }
  int blocks() const { return pulses() / 128; }
  int64_t chips() const {
    return segs == 0 ? 0 : int64_t(gap0_chips()) + int64_t(segs) * seg_chips() + int64_t(segs - 1) * gap_chips();
  }
};

bool sts_legal(const StsLayout& layout);

// Chips from RMARKER to the last chip of the last segment, with pulse n
// taking polarity pulses[n] (+1 or -1).
std::vector<int> sts_chip_sequence(const StsLayout& layout, const std::vector<int>& pulses);

// AES-128 REFERENCE (OpenSSL)
// Byte 0 is bits 127:120 of the register value, as in FIPS-197.
using AesBlock = std::array<uint8_t, 16>;

inline AesBlock aes128_encrypt(const AesBlock& key, const AesBlock& plain) {
  AesBlock cipher{};
  int length = 0;
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  const bool good = context && EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), nullptr, key.data(), nullptr) == 1 &&
                    EVP_CIPHER_CTX_set_padding(context, 0) == 1 &&
                    EVP_EncryptUpdate(context, cipher.data(), &length, plain.data(), 16) == 1 && length == 16;
  EVP_CIPHER_CTX_free(context);
  if (!good) throw std::runtime_error("OpenSSL AES-128 failed");
  return cipher;
}

// (block + step) mod 2^128
inline AesBlock aes_block_add(AesBlock block, uint64_t step) {
  unsigned carry = 0;
  for (int byte = 15; byte >= 0; --byte) {
    const unsigned sum = block[size_t(byte)] + unsigned(step & 0xFF) + carry;
    block[size_t(byte)] = uint8_t(sum);
    carry = sum >> 8;
    step >>= 8;
  }
  return block;
}

// Register word w holds bits 32w+31:32w.
inline uint32_t aes_block_word(const AesBlock& block, int word) {
  const size_t top = size_t(12 - 4 * word);
  return uint32_t(block[top]) << 24 | uint32_t(block[top + 1]) << 16 | uint32_t(block[top + 2]) << 8 |
         block[top + 3];
}

// Pulse n takes bit 7 - n % 8 of byte (n % 128) / 8 of AES_K(C + n / 128).
inline std::vector<int> sts_polarities(const AesBlock& key, const AesBlock& counter, size_t pulses) {
  std::vector<int> values(pulses);
  AesBlock stream{};
  for (size_t n = 0; n < pulses; ++n) {
    if (n % 128 == 0) stream = aes128_encrypt(key, aes_block_add(counter, n / 128));
    values[n] = (stream[(n % 128) / 8] >> (7 - n % 8)) & 1 ? 1 : -1;
  }
  return values;
}

// FRAME
struct TxFrameConfig {
  std::vector<int> code;  // c_0 .. c_{L-1}, values -1, 0, +1
  int delta_log2 = 2;
  int pre_syms = 64;
  std::vector<int> sfd;  // p_0 .. p_{S-1}
  uint64_t tx_time = 0;  // TX_TIME as written, bits 6:0 ignored
  uint32_t tx_ant_dly = 0;
  uint32_t tx_lead = 64;  // cycles
  StsLayout sts;
  std::vector<int> sts_pulses;  // polarity of every STS pulse in order

  int code_len() const { return int(code.size()); }
  int delta() const { return 1 << delta_log2; }
  int sfd_len() const { return int(sfd.size()); }
  int symbol_chips() const { return code_len() * delta(); }
  int sym_samples() const { return 2 * symbol_chips(); }
};

bool pair_legal(int code_len, int delta_log2);

// Preamble, SFD and STS, element 0 and pattern value 0 first.
std::vector<int> tx_chip_sequence(const TxFrameConfig& config);

struct TxSchedule {
  uint64_t rmarker = 0;      // chip-exact RMARKER time
  uint64_t span_chips = 0;   // (P + S) L delta
  uint64_t sts_chips = 0;    // RMARKER to the end of the last segment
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

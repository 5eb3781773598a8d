#include "eu_model_tx.h"

#include <cmath>

namespace eu {

namespace {
constexpr int kTritsPerWord = 16;
constexpr int kD0 = 48;
constexpr int kUnitsPerSample = 64;

int trit_of(uint32_t bits) {
  bits &= 3;
  return bits == 1 ? 1 : bits == 3 ? -1 : 0;
}
}  // namespace

std::vector<int> decode_trits(const std::vector<uint32_t>& words, int count) {
  std::vector<int> values(static_cast<size_t>(count), 0);
  for (int j = 0; j < count; ++j) {
    const size_t word = size_t(j / kTritsPerWord);
    if (word < words.size()) values[size_t(j)] = trit_of(words[word] >> (2 * (j % kTritsPerWord)));
  }
  return values;
}

std::vector<uint32_t> encode_trits(const std::vector<int>& values, int words) {
  std::vector<uint32_t> encoded(static_cast<size_t>(words), 0);
  for (size_t j = 0; j < values.size() && j / kTritsPerWord < size_t(words); ++j) {
    const uint32_t bits = values[j] > 0 ? 1u : values[j] < 0 ? 3u : 0u;
    encoded[j / kTritsPerWord] |= bits << (2 * (j % kTritsPerWord));
  }
  return encoded;
}

bool pair_legal(int code_len, int delta_log2) {
  return code_len >= 15 && code_len <= 128 && delta_log2 >= 1 && delta_log2 <= 5 &&
         (code_len << delta_log2) <= 512;
}

std::vector<int> tx_chip_sequence(const TxFrameConfig& config) {
  const int delta = config.delta();
  std::vector<int> symbol(static_cast<size_t>(config.symbol_chips()), 0);
  for (int m = 0; m < config.code_len(); ++m) symbol[size_t(m * delta)] = config.code[size_t(m)];

  std::vector<int> chips;
  chips.reserve(size_t(config.pre_syms + config.sfd_len()) * symbol.size());
  for (int k = 0; k < config.pre_syms; ++k) chips.insert(chips.end(), symbol.begin(), symbol.end());
  for (int value : config.sfd)
    for (int chip : symbol) chips.push_back(chip * value);
  const std::vector<int> sts = sts_chip_sequence(config.sts, config.sts_pulses);
  chips.insert(chips.end(), sts.begin(), sts.end());
  return chips;
}

bool sts_legal(const StsLayout& layout) {
  return layout.segs == 0 || (layout.segs >= 0 && layout.segs <= 4 && layout.seg_kchips >= 1 &&
                              layout.seg_kchips <= 128 && layout.gap0 >= 256);
}

std::vector<int> sts_chip_sequence(const StsLayout& layout, const std::vector<int>& pulses) {
  std::vector<int> chips(static_cast<size_t>(layout.chips()), 0);
  size_t pulse = 0;
  size_t position = size_t(layout.gap0_chips());
  for (int segment = 0; segment < layout.segs; ++segment) {
    for (int chip = 0; chip < layout.seg_chips(); chip += layout.spacing()) {
      chips[position + size_t(chip)] = pulse < pulses.size() ? pulses[pulse] : 0;
      ++pulse;
    }
    position += size_t(layout.seg_chips() + layout.gap_chips());
  }
  return chips;
}

TxSchedule tx_schedule(const TxFrameConfig& config) {
  TxSchedule schedule;
  schedule.rmarker = config.tx_time & kChipTimeMask;
  schedule.span_chips = uint64_t(config.pre_syms + config.sfd_len()) * uint64_t(config.symbol_chips());
  schedule.sts_chips = uint64_t(config.sts.chips());
  schedule.first_chip = ts_wrap(schedule.rmarker - kUnitsPerChip * schedule.span_chips);
  schedule.start = ts_wrap(schedule.first_chip - kUnitsPerCycle * kTxPortLatency);
  schedule.lane = int((schedule.first_chip >> 7) & 1);
  schedule.first_cycle = schedule.first_chip & kCycleTimeMask;
  schedule.port_cycles = (uint64_t(schedule.lane) + schedule.span_chips + schedule.sts_chips + 1) / 2;
  schedule.tx_ts = ts_wrap(schedule.rmarker + config.tx_ant_dly);
  return schedule;
}

bool tx_late(const TxSchedule& schedule, uint64_t check_counter, uint32_t tx_lead) {
  const uint64_t margin = schedule.start - check_counter - kUnitsPerCycle * uint64_t(tx_lead);
  return ts_signed(margin) < 0;
}

std::vector<PortCycle> tx_port_cycles(const TxFrameConfig& config) {
  const TxSchedule schedule = tx_schedule(config);
  const std::vector<int> chips = tx_chip_sequence(config);
  std::vector<PortCycle> cycles(static_cast<size_t>(schedule.port_cycles));
  for (size_t n = 0; n < cycles.size(); ++n) {
    cycles[n].counter = ts_wrap(schedule.first_cycle + kUnitsPerCycle * n);
    for (int lane = 0; lane < 2; ++lane) {
      const int64_t index = int64_t(2 * n) + lane - schedule.lane;
      cycles[n].chip[size_t(lane)] =
          (index >= 0 && index < int64_t(chips.size())) ? chips[size_t(index)] : 0;
    }
  }
  return cycles;
}

uint64_t boundary_time(uint64_t counter, int lane, int phase, bool origin_skipped) {
  const int64_t offset = -int64_t(kUnitsPerCycle) * kRxPortLatency + kUnitsPerSample * lane + phase -
                         (origin_skipped ? kUnitsPerSample : 0);
  return ts_add(counter, offset);
}

uint64_t rx_timestamp(uint64_t boundary, uint32_t first_path, int sym_samples, uint32_t rx_ant_dly) {
  return ts_wrap(boundary + first_path - uint64_t(kUnitsPerSample) * uint64_t(sym_samples) - rx_ant_dly);
}

uint64_t reference_rmarker(uint64_t boundary) {
  return ts_wrap(boundary - uint64_t(kUnitsPerSample * kD0));
}

double rx_truth(double arrival, uint32_t rx_ant_dly) {
  const double modulus = double(uint64_t(1) << kTsBits);
  const double value = std::fmod(arrival - double(rx_ant_dly), modulus);
  return value < 0 ? value + modulus : value;
}

double ts_error(uint64_t seen, double expected) {
  const double modulus = double(uint64_t(1) << kTsBits);
  double error = std::fmod(double(seen & kTsMask) - expected, modulus);
  if (error >= modulus / 2) error -= modulus;
  if (error < -modulus / 2) error += modulus;
  return error;
}

}  // namespace eu

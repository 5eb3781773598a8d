#pragma once

#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "eu_model_tx.h"
#include "eu_regs.h"
#include "eu_top_bench.h"

namespace eu {

// Clock-accurate access to eu_top through its ports: counter calibration,
// frame setup over APB and a chip monitor for the cycles stepped here.
class TsBench {
 public:
  TsBench(uint64_t seed, uint64_t watchdog_cycles, const std::string& name)
      : bench_(seed, false, watchdog_cycles), name_(name) {
    bench_.watchdog().arm(watchdog_cycles, name);
  }

  TopBench& bench() { return bench_; }
  Veu_top& top() { return bench_.top(); }
  ApbDriver& apb() { return bench_.apb(); }
  Random& random() { return bench_.random(); }
  uint64_t cycle() const { return bench_.cycle(); }

  // REPORTING
  bool fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    std::fprintf(stderr, "%s: ", name_.c_str());
    std::vfprintf(stderr, format, args);
    std::fprintf(stderr, "\n");
    va_end(args);
    ++errors_;
    return false;
  }
  int errors() const { return errors_; }
  bool healthy() {
    if (bench_.hung()) fail("watchdog expired");
    if (bench_.assertion_failed()) fail("assertion failed");
    if (apb().errors()) fail("%d APB errors", apb().errors());
    return errors_ == 0 && !bench_.hung() && !bench_.assertion_failed() && apb().errors() == 0;
  }

  // CLOCKING
  // One cycle with the quiet-port check: chips must be zero while tx_en is low.
  void step() {
    bench_.eval();
    if (!top().tx_en && top().tx_chip != 0 && quiet_errors_ < 4) {
      ++quiet_errors_;
      fail("tx_chip 0x%x with tx_en low in cycle %llu", unsigned(top().tx_chip),
           (unsigned long long)cycle());
    }
    if (monitor_) monitor_();
    bench_.tick();
  }
  void run(uint64_t cycles) {
    for (uint64_t n = 0; n < cycles && !bench_.hung(); ++n) step();
  }
  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t n = 0; n < limit && !bench_.hung(); ++n) {
      bench_.eval();
      if (done()) return true;
      step();
    }
    bench_.eval();
    return done();
  }
  void set_monitor(std::function<void()> monitor) { monitor_ = std::move(monitor); }

  void reset(int cycles = 8) {
    bench_.reset(cycles);
    calibrated_ = false;
  }

  // APB
  uint32_t read(uint16_t address) {
    const ApbResult result = apb().read(address);
    if (result.slverr || result.timeout) fail("read 0x%04x errored", address);
    return result.data;
  }
  void write(uint16_t address, uint32_t data) {
    const ApbResult result = apb().write(address, data);
    if (result.slverr || result.timeout) fail("write 0x%04x errored", address);
  }
  // Cycle in which the last transfer completed
  uint64_t last_access_cycle() const { return bench_.cycle() - 1; }
  // first access cycle of the last transfer, whose state a read returns
  uint64_t last_read_cycle() const { return bench_.cycle() - 1 - kRegisterWaits; }

  // COUNTER
  uint64_t read_counter() {
    const uint32_t low = read(EU_REG_TIMER_LO);
    const uint64_t access = last_read_cycle();
    const uint32_t high = read(EU_REG_TIMER_HI);
    counter_base_ = ts_wrap((uint64_t(high & 0xFF) << 32) | low);
    cycle_base_ = access;
    calibrated_ = true;
    return counter_base_;
  }
  uint64_t counter_at(uint64_t cycle) const {
    return ts_wrap(counter_base_ + kUnitsPerCycle * (cycle - cycle_base_));
  }
  int64_t cycle_of(uint64_t counter) const {
    return int64_t(cycle_base_) + ts_signed(counter - counter_base_) / int64_t(kUnitsPerCycle);
  }
  bool calibrated() const { return calibrated_; }

  void load_counter(uint64_t value) {
    write(EU_REG_TIMER_LO, uint32_t(value));
    write(EU_REG_TIMER_HI, uint32_t(value >> 32) & 0xFF);
    write(EU_REG_CTRL, EU_CTRL_TIMER_LOAD);
    run(2);
    calibrated_ = false;
  }

  // FRAME SETUP
  void write_frame(const TxFrameConfig& config, uint8_t zero_bits = 0) {
    write(EU_REG_FRAME_CFG, uint32_t(config.code_len()) | uint32_t(config.delta_log2) << 8 |
                                uint32_t(config.sfd_len()) << 16);
    write(EU_REG_PRE_LEN, uint32_t(config.pre_syms));
    write_table(EU_REG_CODE_BASE, EU_CODE_WORDS, config.code, zero_bits);
    write_table(EU_REG_SFD_PATTERN_BASE, EU_SFD_PATTERN_WORDS, config.sfd, zero_bits);
    write(EU_REG_TX_ANT_DLY, config.tx_ant_dly);
    write(EU_REG_TX_LEAD, config.tx_lead);
    write_sts(config.sts);
  }

  // STS
  void write_sts(const StsLayout& layout, uint32_t margin = 0x40) {
    write(EU_REG_STS_CFG, uint32_t(layout.segs) << EU_STS_CFG_SEGS_SHIFT |
                              (layout.spacing8 ? EU_STS_CFG_SPACING8 : 0u) |
                              uint32_t(layout.seg_kchips) << EU_STS_CFG_KCHIPS_SHIFT |
                              margin << EU_STS_CFG_MARGIN_SHIFT);
    write(EU_REG_STS_GAP, uint32_t(layout.gap0) << EU_STS_GAP_GAP0_SHIFT |
                              uint32_t(layout.gap) << EU_STS_GAP_GAP_SHIFT);
  }
  void write_counter(const AesBlock& counter) {
    for (int w = 0; w < int(EU_STS_CTR_WORDS); ++w) write(uint16_t(EU_REG_STS_CTR(w)), aes_block_word(counter, w));
  }
  void write_key(const AesBlock& key, int words = 4) {
    for (int w = 0; w < words; ++w) write(uint16_t(EU_REG_KEY(w)), aes_block_word(key, w));
  }

  // Unused elements stay zero. A zero element inside the table is written
  // as 10 when zero_bits says so, which must also read as zero.
  void write_table(uint16_t base, unsigned words, const std::vector<int>& values, uint8_t zero_bits) {
    std::vector<uint32_t> encoded = encode_trits(values, int(words));
    for (size_t j = 0; j < values.size(); ++j)
      if (values[j] == 0 && zero_bits && random().chance(0.5)) encoded[j / 16] |= 2u << (2 * (j % 16));
    for (unsigned w = 0; w < words; ++w) write(uint16_t(base + 4 * w), encoded[w]);
  }

  void write_tx_time(uint64_t time) {
    write(EU_REG_TX_TIME_LO, uint32_t(time));
    write(EU_REG_TX_TIME_HI, uint32_t(time >> 32) & 0xFF);
  }

  // Returns the cycle in which the command pulse reaches the units, the
  // completing cycle of the write.
  uint64_t command(uint32_t bits) {
    write(EU_REG_CTRL, bits);
    return last_access_cycle();
  }

  uint64_t read_ts(uint16_t low_address) {
    const uint32_t low = read(low_address);
    const uint32_t high = read(uint16_t(low_address + 4));
    return (uint64_t(high & 0xFF) << 32) | low;
  }

  uint32_t irq_status() { return read(EU_REG_IRQ_STATUS); }
  void clear_irq() { write(EU_REG_IRQ_STATUS, EU_IRQ_ALL); }

 private:
  TopBench bench_;
  std::string name_;
  int errors_ = 0;
  int quiet_errors_ = 0;
  std::function<void()> monitor_;
  uint64_t counter_base_ = 0;
  uint64_t cycle_base_ = 0;
  bool calibrated_ = false;
};

inline int chip_value(unsigned bits) {
  bits &= 3;
  return bits == 1 ? 1 : bits == 3 ? -1 : 0;
}

// Random code of L elements with a few zeros, and an SFD pattern of S values
inline std::vector<int> random_trits(Random& random, int count, double zero_chance) {
  std::vector<int> values(static_cast<size_t>(count));
  for (auto& value : values) value = random.chance(zero_chance) ? 0 : (random.bits(1) ? 1 : -1);
  return values;
}

}  // namespace eu

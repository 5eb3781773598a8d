#pragma once

#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "eu_air.h"
#include "eu_frame.h"
#include "eu_model_round.h"
#include "eu_model_tx.h"
#include "eu_regs.h"

namespace eu {

// ROUND AND FIFO REGISTERS
constexpr uint16_t kRoundCfg = 0x0400;
constexpr uint16_t kRoundCmd = 0x0404;
constexpr uint16_t kRoundStatus = 0x0408;
constexpr uint16_t kRoundNum = 0x040C;
constexpr uint16_t kRoundTimeLo = 0x0410;
constexpr uint16_t kRoundTimeHi = 0x0414;
constexpr uint16_t kRespOffset = 0x0418;
constexpr uint16_t kSlotSpacing = 0x041C;
constexpr uint16_t kFinalOffset = 0x0420;
constexpr uint16_t kRxLead = 0x0424;
constexpr uint16_t kRemoteRLo = 0x0440;
constexpr uint16_t kRemoteRHi = 0x0444;
constexpr uint16_t kRemoteDLo = 0x0448;
constexpr uint16_t kRemoteDHi = 0x044C;
constexpr uint16_t kRemoteCommit = 0x0450;
constexpr uint16_t kRemoteStatus = 0x0454;
constexpr uint16_t kFifoData = 0x0600;
constexpr uint16_t kFifoLevel = 0x0604;

constexpr uint32_t kRoundStart = 1u << 0;
constexpr uint32_t kRoundAbort = 1u << 1;
constexpr uint32_t kRoundCfgResponder = 1u << 4;
constexpr int kRoundCfgOwnSlotShift = 8;
constexpr uint32_t kRoundActive = 1u << 0;
constexpr int kRoundIndexShift = 4;
constexpr int kRoundNumberShift = 8;
constexpr int kRoundEndShift = 16;
constexpr int kRoundMissedShift = 24;
constexpr uint32_t kCommitRValid = 1u << 16;
constexpr uint32_t kCommitDValid = 1u << 17;

enum RoundEnd : uint32_t { kEndNone = 0, kEndDone, kEndRoundAbort, kEndCtrlAbort, kEndPllLoss, kEndPollLate, kEndNoPoll };

constexpr uint32_t kIrqRoundDone = 1u << 13;
constexpr uint32_t kIrqRecord = 1u << 14;
constexpr uint32_t kFifoOverflow = 1u << 3;
constexpr int kFifoRecords = 16;

// One instance with its own clock calibration and error count
class TwrNode {
 public:
  TwrNode(Air& air, int index) : air_(air), index_(index) {}

  AirNode& node() { return air_.node(index_); }
  Veu_top& top() { return node().top(); }
  int index() const { return index_; }
  const std::string& name() { return node().config().name; }

  bool fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    std::fprintf(stderr, "%s: ", name().c_str());
    std::vfprintf(stderr, format, args);
    std::fprintf(stderr, "\n");
    va_end(args);
    ++errors_;
    return false;
  }
  int errors() const { return errors_; }
  bool healthy() {
    if (node().hung()) fail("watchdog expired");
    if (node().apb().errors() > apb_errors_) {
      fail("%d APB protocol errors", node().apb().errors() - apb_errors_);
      apb_errors_ = node().apb().errors();
    }
    if (node().assertion_failed() && !assertion_reported_) {
      assertion_reported_ = true;
      fail("assertion failed");
    }
    return errors_ == 0;
  }

  // APB
  ApbResult access(bool write, uint16_t address, uint32_t data = 0, uint8_t prot = 0) {
    return write ? node().apb().write(address, data, 0xF, prot) : node().apb().read(address, prot);
  }
  uint32_t read(uint16_t address) {
    const ApbResult result = access(false, address);
    if (result.slverr || result.timeout) fail("read 0x%04x errored", address);
    return result.data;
  }
  void write(uint16_t address, uint32_t data, uint8_t prot = 0) {
    const ApbResult result = access(true, address, data, prot);
    if (result.slverr || result.timeout) fail("write 0x%04x errored", address);
  }
  bool expect(uint16_t address, uint32_t expected, uint32_t mask, const char* what) {
    const ApbResult result = access(false, address);
    if (result.slverr || result.timeout || ((result.data ^ expected) & mask))
      return fail("%s: 0x%04x reads 0x%08x%s, expected 0x%08x under mask 0x%08x", what, address, result.data,
                  result.slverr ? " with PSLVERR" : "", expected, mask);
    return true;
  }
  bool refused(bool write, uint16_t address, uint32_t data, const char* what) {
    const ApbResult result = access(write, address, data);
    if (!result.slverr || result.data != 0)
      return fail("%s: %s 0x%04x without PSLVERR (prdata 0x%08x)", what, write ? "write" : "read", address,
                  result.data);
    return true;
  }
  uint64_t read_time(uint16_t low) {
    const uint32_t lo = read(low);
    const uint32_t hi = read(uint16_t(low + 4));
    return (uint64_t(hi & 0xFF) << 32) | lo;
  }
  void write_time(uint16_t low, uint64_t time) {
    write(low, uint32_t(time));
    write(uint16_t(low + 4), uint32_t(time >> 32) & 0xFF);
  }

  // COUNTER
  void load_counter(uint64_t value) {
    write(EU_REG_TIMER_LO, uint32_t(value));
    write(EU_REG_TIMER_HI, uint32_t(value >> 32) & 0xFF);
    write(EU_REG_CTRL, EU_CTRL_TIMER_LOAD);
    air_.run(index_, 2);
    calibrate();
  }
  void calibrate() {
    const uint32_t low = read(EU_REG_TIMER_LO);
    const uint64_t access_cycle = node().cycle() - 1 - kRegisterWaits;
    const uint32_t high = read(EU_REG_TIMER_HI);
    counter_base_ = ts_wrap((uint64_t(high & 0xFF) << 32) | low);
    cycle_base_ = access_cycle;
  }
  uint64_t counter_at(uint64_t cycle) const {
    return ts_wrap(counter_base_ + kUnitsPerCycle * (cycle - cycle_base_));
  }
  uint64_t now() { return counter_at(node().cycle()); }
  int64_t cycle_of(uint64_t counter) const {
    return int64_t(cycle_base_) + ts_signed(counter - counter_base_) / int64_t(kUnitsPerCycle);
  }

  void run(uint64_t cycles) { air_.run(index_, cycles); }
  bool run_until(const std::function<bool()>& done, uint64_t limit) { return air_.run_until(index_, done, limit); }

 private:
  Air& air_;
  int index_;
  int errors_ = 0;
  bool assertion_reported_ = false;
  int apb_errors_ = 0;
  uint64_t counter_base_ = 0;
  uint64_t cycle_base_ = 0;
};

inline AesBlock block_from_words(const CounterBlock& words) {
  AesBlock block{};
  for (int word = 0; word < 4; ++word)
    for (int byte = 0; byte < 4; ++byte) block[size_t(12 - 4 * word + byte)] = uint8_t(words[size_t(word)] >> (24 - 8 * byte));
  return block;
}

inline std::string record_text(const Record& record) {
  char text[160];
  std::snprintf(text, sizeof text, "%08x %08x %08x %08x %08x %08x %08x %08x", record[0], record[1], record[2],
                record[3], record[4], record[5], record[6], record[7]);
  return text;
}

}  // namespace eu

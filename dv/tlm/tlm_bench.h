#pragma once

#include <cstdarg>
#include <cstdio>
#include <functional>
#include <string>

#include "eu_regs.h"
#include "eu_tlm.h"
#include "eu_top_bench.h"

namespace eu {

struct ApbSeen {
  bool done = false;
  uint32_t data = 0;
  bool slverr = false;
  int waits = 0;              // access cycles with pready low, as the master counts them
  uint64_t first_access = 0;  // the block's first access cycle, where a write takes effect
  uint64_t cycle = 0;         // access cycle in which pready was high
};

// A register transfer from its setup cycle to its completing cycle
constexpr uint64_t kTransferCycles = 2 + kRegisterWaits;

// eu_top and the transaction-level model clocked together. Every cycle the
// ports are held against the model, and every completed access against the
// model's answer for that cycle.
class Lockstep {
 public:
  Lockstep(uint64_t seed, bool random_init, const std::string& name, uint64_t watchdog = 4000000)
      : bench_(seed, random_init, watchdog), random_(seed * 7919 + 17), name_(name) {
    bench_.watchdog().arm(watchdog, name);
    top().pll_lock = 1;
    top().adc_valid = 1;
    top().adc_i = 0;
    top().adc_q = 0;
    idle_pins();
  }

  Veu_top& top() { return bench_.top(); }
  TlmModel& model() { return model_; }
  Random& random() { return random_; }
  uint64_t cycle() const { return model_.cycle(); }
  int errors() const { return errors_; }
  uint64_t transfers() const { return transfers_; }
  bool healthy() {
    if (bench_.hung()) fail("watchdog expired");
    return errors_ == 0 && !bench_.hung() && !bench_.assertion_failed();
  }

  // REPORTING
  bool fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    ++errors_;
    if (errors_ > 24) return false;
    va_list args;
    va_start(args, format);
    std::fprintf(stderr, "%s: cycle %llu: ", name_.c_str(), (unsigned long long)model_.cycle());
    std::vfprintf(stderr, format, args);
    std::fprintf(stderr, "\n");
    va_end(args);
    if (errors_ == 1) history();
    return false;
  }

  // the last transfers, oldest first
  void history() {
    for (size_t n = 0; n < kHistory; ++n) {
      const Record& record = history_[(history_next_ + n) % kHistory];
      if (!record.cycle) continue;
      std::fprintf(stderr, "  %llu: %s 0x%04x data 0x%08x strobe 0x%x prot %d -> 0x%08x%s\n",
                   (unsigned long long)record.cycle, record.transfer.write ? "write" : "read", record.transfer.address,
                   record.transfer.data, unsigned(record.transfer.strobe), int(record.transfer.prot), record.data,
                   record.slverr ? " PSLVERR" : "");
    }
  }

  // LEVELS
  void set_pll(bool level) { pll_ = level; }
  void set_adc_valid(bool level) { adc_valid_ = level; }
  void set_monitor(std::function<void()> monitor) { monitor_ = std::move(monitor); }
  void set_tap_monitor(std::function<void(const ApbSeen&, const TlmTransfer&)> monitor) {
    tap_monitor_ = std::move(monitor);
  }

  // CLOCK
  void clock() {
    top().rst_n = rst_n_;
    top().pll_lock = pll_;
    top().adc_valid = adc_valid_;
    bench_.eval();
    check_response();
    // A write took effect at the end of the first access cycle, so the model
    // takes it before the ports of the completing cycle are compared.
    follow();
    check_ports();
    if (monitor_) monitor_();
    bench_.tick();
    if (!assertion_seen_ && bench_.assertion_failed()) {
      assertion_seen_ = true;
      fail("assertion failed");
    }
    model_.step(rst_n_, pll_);
    edge_in_reset_ = !rst_n_;
  }

  void idle(uint64_t cycles) {
    for (uint64_t n = 0; n < cycles && !bench_.hung(); ++n) clock();
  }

  void reset(int cycles) {
    idle_pins();
    rst_n_ = false;
    idle(uint64_t(cycles));
    rst_n_ = true;
  }

  // Wait until the model has no open window that touches busy, lock or key
  // state, so that a command or a locked write has one outcome.
  void settle(int ahead) {
    for (int n = 0; n < 100000 && !model_.settled(ahead) && !bench_.hung(); ++n) clock();
  }

  // APB
  ApbSeen transfer(const TlmTransfer& transfer, int gap = 0) {
    idle(uint64_t(gap));
    current_ = transfer;
    seen_ = ApbSeen{};
    top().psel = 1;
    top().penable = 0;
    top().pwrite = transfer.write;
    top().paddr = transfer.address;
    top().pwdata = transfer.write ? transfer.data : 0;
    top().pstrb = transfer.write ? transfer.strobe : 0;
    top().pprot = transfer.prot & 7;
    clock();
    top().penable = 1;
    abandoned_ = false;
    while (!seen_.done && !abandoned_ && !bench_.hung()) clock();
    idle_pins();
    return seen_;
  }
  ApbSeen read(uint16_t address, uint8_t prot = 0) { return transfer(TlmTransfer{false, address, 0, 0, prot}); }
  ApbSeen write(uint16_t address, uint32_t data, uint8_t strobe = 0xF, uint8_t prot = 0) {
    return transfer(TlmTransfer{true, address, data, strobe, prot});
  }

  // Reset falls into a transfer in its setup phase (phase 0), its first
  // access cycle (phase 1) or its second access cycle (phase 2), after the
  // write took effect. With chained set, the next transfer's setup phase is
  // driven in the last reset cycle and its access phase starts in the first
  // cycle after reset.
  ApbSeen reset_during(const TlmTransfer& lost, int phase, int hold, const TlmTransfer* chained) {
    current_ = lost;
    seen_ = ApbSeen{};
    top().psel = 1;
    top().penable = 0;
    top().pwrite = lost.write;
    top().paddr = lost.address;
    top().pwdata = lost.write ? lost.data : 0;
    top().pstrb = lost.write ? lost.strobe : 0;
    top().pprot = lost.prot & 7;
    if (phase >= 1) {
      clock();
      top().penable = 1;
      abandoned_ = false;
      if (seen_.done) fail("transfer completed in its setup phase");
    }
    if (phase >= 2) {
      clock();
      if (seen_.done) fail("transfer completed in its first access cycle");
    }
    rst_n_ = false;
    for (int n = 0; n < hold; ++n) {
      if (chained && n == hold - 1) {
        current_ = *chained;
        top().psel = 1;
        top().penable = 0;
        top().pwrite = chained->write;
        top().paddr = chained->address;
        top().pwdata = chained->write ? chained->data : 0;
        top().pstrb = chained->write ? chained->strobe : 0;
        top().pprot = chained->prot & 7;
      } else if (n == 1) {
        idle_pins();
      }
      clock();
      if (seen_.done) fail("transfer completed in reset");
    }
    rst_n_ = true;
    if (!chained) {
      idle_pins();
      return ApbSeen{};
    }
    seen_ = ApbSeen{};
    top().penable = 1;
    abandoned_ = false;
    while (!seen_.done && !abandoned_ && !bench_.hung()) clock();
    idle_pins();
    return seen_;
  }

 private:
  void idle_pins() {
    top().psel = 0;
    top().penable = 0;
    top().pwrite = 0;
    top().pstrb = 0;
  }

  // pready, pslverr and prdata only in a completing cycle
  void check_response() {
    const bool ready = top().pready;
    if (!ready && top().prdata) fail("prdata 0x%08x with pready low", top().prdata);
    if (!ready && top().pslverr) fail("pslverr with pready low");
    if (!ready) return;
    if (!rst_n_)
      fail("pready high in reset");
    else if (!top().psel || !top().penable)
      fail("pready high with psel %d penable %d", int(top().psel), int(top().penable));
    else if (phase_ != Phase::access)
      fail("pready high in the cycle the block takes as its setup cycle");
  }

  // The block takes the first cycle with psel high after reset or after a
  // completing cycle as the setup cycle, whatever penable shows.
  void follow() {
    if (!rst_n_) {
      phase_ = Phase::idle;
      return;
    }
    if (top().psel && top().penable && !top().pready) ++seen_.waits;
    if (phase_ == Phase::idle) {
      if (!top().psel) return;
      model_.setup(current_);
      phase_ = Phase::access;
      block_waits_ = 0;
      seen_.first_access = model_.cycle() + 1;
      return;
    }
    if (top().psel && top().penable) access();
  }

  void check_ports() {
    // The first cycle of a reset still shows the flops of the cycle before.
    if (!rst_n_ && !edge_in_reset_) return;
    const TlmPorts expected = model_.ports();
    if (expected.tx_known && (bool(top().tx_en) != expected.tx_en || top().tx_chip != expected.tx_chip))
      port_fail(tx_errors_, "tx_en %d tx_chip 0x%x, model tx_en %d tx_chip 0x%x", int(top().tx_en),
                unsigned(top().tx_chip), int(expected.tx_en), unsigned(expected.tx_chip));
    if (!top().tx_en && top().tx_chip) port_fail(tx_errors_, "tx_chip 0x%x with tx_en low", unsigned(top().tx_chip));
    if (expected.irq_known && bool(top().irq) != expected.irq)
      port_fail(irq_errors_, "irq %d, model %d", int(top().irq), int(expected.irq));
    if (expected.rx_known && bool(top().rx_en) != expected.rx_en)
      port_fail(rx_errors_, "rx_en %d, model %d", int(top().rx_en), int(expected.rx_en));
  }

  // A port that disagrees is reported in its first few cycles only.
  void port_fail(int& count, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    if (count++ >= 3) return;
    char text[256];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    fail("%s", text);
  }

  void access() {
    if (model_.cycle() == seen_.first_access) {
      answer_ = model_.access(current_);
      agc_at_access_ = top().agc_code;
    }
    const TlmAnswer& expected = answer_;
    const char* kind = current_.write ? "write" : "read";
    if (!top().pready) {
      if (++block_waits_ > expected.max_waits) {
        fail("%s 0x%04x: pready low for %d cycles, at most %d", kind, current_.address, block_waits_,
             expected.max_waits);
        abandoned_ = true;
        phase_ = Phase::idle;
      }
      return;
    }
    phase_ = Phase::idle;
    seen_.done = true;
    ++transfers_;
    seen_.data = top().prdata;
    seen_.slverr = top().pslverr;
    seen_.cycle = model_.cycle();
    if (block_waits_ < expected.min_waits)
      fail("%s 0x%04x: %d wait states, at least %d", kind, current_.address, block_waits_, expected.min_waits);
    if (expected.slverr_known && seen_.slverr != expected.slverr)
      fail("%s 0x%04x data 0x%08x strobe 0x%x prot %d: PSLVERR %d, model %d", kind, current_.address, current_.data,
           unsigned(current_.strobe), int(current_.prot), int(seen_.slverr), int(expected.slverr));
    if (seen_.slverr && seen_.data)
      fail("%s 0x%04x: prdata 0x%08x with PSLVERR", kind, current_.address, seen_.data);
    if (!current_.write && !seen_.slverr) check_data(expected);
    if (tap_monitor_) tap_monitor_(seen_, current_);
    history_[history_next_] = Record{model_.cycle(), current_, seen_.data, seen_.slverr};
    history_next_ = (history_next_ + 1) % kHistory;
    model_.complete(current_, seen_.slverr);
    if (model_.take_undecided()) fail("command 0x%08x whose outcome the model cannot decide", current_.data);
  }

  void check_data(const TlmAnswer& expected) {
    const uint32_t data = seen_.data;
    const uint16_t address = current_.address;
    if ((data ^ expected.data.value) & expected.data.known)
      fail("read 0x%04x: 0x%08x, model 0x%08x known 0x%08x", address, data, expected.data.value,
           expected.data.known);
    switch (expected.shape) {
      case TlmShape::exact:
        break;
      case TlmShape::tap28:
        if (((data >> 27) + 1) & 0x1E) fail("read 0x%04x: 0x%08x is not a 28-bit tap", address, data);
        break;
      case TlmShape::tap25:
        if (((data >> 24) + 1) & 0xFE) fail("read 0x%04x: 0x%08x is not a 25-bit tap", address, data);
        break;
      case TlmShape::agc:
        if ((data & 0x3F) != agc_at_access_)
          fail("FRONT_STATUS 0x%02x, agc_code port 0x%02x in the first access cycle", data & 0x3F,
               unsigned(agc_at_access_));
        break;
    }
  }

  struct Record {
    uint64_t cycle = 0;
    TlmTransfer transfer;
    uint32_t data = 0;
    bool slverr = false;
  };
  static constexpr size_t kHistory = 40;

  TopBench bench_;
  TlmModel model_;
  Record history_[kHistory];
  size_t history_next_ = 0;
  bool assertion_seen_ = false;
  Random random_;
  std::string name_;
  int errors_ = 0;
  uint64_t transfers_ = 0;
  int tx_errors_ = 0;
  int irq_errors_ = 0;
  int rx_errors_ = 0;
  bool rst_n_ = true;
  bool edge_in_reset_ = false;
  bool pll_ = true;
  bool adc_valid_ = true;
  bool abandoned_ = false;
  enum class Phase { idle, access };
  Phase phase_ = Phase::idle;  // the block's view of the current cycle
  int block_waits_ = 0;
  TlmAnswer answer_;
  uint8_t agc_at_access_ = 0;
  TlmTransfer current_;
  ApbSeen seen_;
  std::function<void(const ApbSeen&, const TlmTransfer&)> tap_monitor_;
  std::function<void()> monitor_;
};

}  // namespace eu

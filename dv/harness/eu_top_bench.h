#pragma once

#include <verilated.h>

#include <cstdint>
#include <memory>
#include <vector>

#include "Veu_top.h"
#include "eu_apb.h"
#include "eu_channel.h"
#include "eu_random.h"
#include "eu_watchdog.h"

namespace eu {

struct TxCycle {
  uint64_t cycle;
  uint8_t chips;  // two 2-bit chips, earlier in bits 1:0
};

class TopBench {
 public:
  // random_init fills every register and memory with seeded random values
  // before reset, to check that nothing depends on an initial value.
  TopBench(uint64_t seed, bool random_init, uint64_t watchdog_cycles)
      : context_(new VerilatedContext), random_(seed), watchdog_(watchdog_cycles) {
    context_->randReset(random_init ? 2 : 0);
    context_->randSeed(int(seed & 0x7FFFFFFF));
    context_->assertOn(true);
    context_->fatalOnError(false);
    top_.reset(new Veu_top(context_.get(), "top"));
    ApbPins pins{&top_->psel,   &top_->penable, &top_->pwrite, &top_->paddr,
                 &top_->pwdata, &top_->pstrb,   &top_->pprot,  &top_->prdata,
                 &top_->pready, &top_->pslverr};
    apb_.reset(new ApbDriver(pins, [this] { eval(); }, [this] { tick(); }));
    apb_->idle();
    top_->clk = 0;
    top_->rst_n = 0;
    top_->adc_valid = 0;
    top_->adc_i = 0;
    top_->adc_q = 0;
    top_->pll_lock = 1;
    top_->paddr = 0;
    top_->pwdata = 0;
    top_->pprot = 0;
    top_->eval();
  }

  ~TopBench() { top_->final(); }

  Veu_top& top() { return *top_; }
  ApbDriver& apb() { return *apb_; }
  Random& random() { return random_; }
  Watchdog& watchdog() { return watchdog_; }
  uint64_t cycle() const { return cycle_; }
  bool hung() const { return watchdog_.expired(); }
  bool assertion_failed() const { return context_->gotError(); }
  bool healthy() const { return !hung() && !assertion_failed() && apb_->errors() == 0; }

  void attach(Channel* channel, int64_t first_cycle) {
    channel_ = channel;
    channel_cycle_ = first_cycle;
  }
  void detach() { channel_ = nullptr; }

  void eval() { top_->eval(); }

  void tick() {
    if (channel_) {
      uint32_t adc_i = 0;
      uint32_t adc_q = 0;
      channel_->adc_cycle(int64_t(cycle_) - channel_cycle_, top_->agc_code, adc_i, adc_q);
      top_->adc_valid = 1;
      top_->adc_i = adc_i;
      top_->adc_q = adc_q;
    }
    top_->eval();
    if (top_->tx_en) tx_.push_back(TxCycle{cycle_, uint8_t(top_->tx_chip)});
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
    watchdog_.tick();
  }

  void run(uint64_t cycles) {
    for (uint64_t n = 0; n < cycles && !hung(); ++n) tick();
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    run(uint64_t(cycles));
    top_->rst_n = 1;
  }

  std::vector<TxCycle>& tx() { return tx_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Veu_top> top_;
  std::unique_ptr<ApbDriver> apb_;
  Random random_;
  Watchdog watchdog_;
  Channel* channel_ = nullptr;
  int64_t channel_cycle_ = 0;
  uint64_t cycle_ = 0;
  std::vector<TxCycle> tx_;
};

}  // namespace eu

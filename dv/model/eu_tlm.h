#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "eu_apb.h"
#include "eu_sts_frame.h"

namespace eu {

// A word the model knows only in part. Bits outside known can take any value.
struct TlmWord {
  uint32_t value = 0;
  uint32_t known = 0xFFFFFFFFu;
};

// How the bits of a read that the model cannot predict are still checked
enum class TlmShape {
  exact,
  tap28,  // 28-bit tap sign-extended to 32 bits
  tap25,  // 25-bit STS tap sign-extended to 32 bits
  agc     // FRONT_STATUS, checked against the agc_code port
};

struct TlmTransfer {
  bool write = false;
  uint16_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0;
  uint8_t prot = 0;
};

// Wait states count from the first access cycle that the block takes.
struct TlmAnswer {
  int min_waits = kRegisterWaits;  // access cycles with pready low, at least
  int max_waits = kRegisterWaits;  // and at most
  TlmWord data;
  TlmShape shape = TlmShape::exact;
  bool slverr = false;
  bool slverr_known = true;
};

struct TlmPorts {
  bool tx_en = false;
  uint8_t tx_chip = 0;
  bool tx_known = true;
  bool irq = false;
  bool irq_known = true;
  bool rx_en = false;
  bool rx_known = true;
};

// Frame events the model has predicted, to show what a run reached
struct TlmStats {
  uint64_t tx_sent = 0;
  uint64_t tx_late = 0;
  uint64_t tx_sts = 0;
  uint64_t tx_odd = 0;   // first chip in lane 1
  uint64_t tx_wrap = 0;  // frame across the counter wrap
  uint64_t rx_armed = 0;
  uint64_t rx_timeout = 0;
  uint64_t frames_aborted = 0;
  uint64_t pll_losses = 0;
  uint64_t resets = 0;
};

// Transaction-level model of eu_top on an idle receive channel, stepped once
// per clock. Events whose cycle the interface leaves open are given a window,
// and the bits they touch read as unknown inside it.
class TlmModel {
 public:
  TlmModel();

  // CLOCK
  // rst_n and pll_lock are the levels sampled at the coming edge.
  void step(bool rst_n, bool pll_lock);
  uint64_t cycle() const { return now_; }
  uint64_t counter() const { return counter_; }

  // PORTS AND APB
  TlmPorts ports() const;

  // A transfer is followed in the cycles that the block takes as its setup
  // cycle, its first access cycle and its completing cycle. The setup cycle
  // samples the lock and busy state, the first access cycle gives the answer
  // and is where a write takes effect, and the completing cycle carries the
  // command pulses. slverr_seen settles an answer the model could not decide,
  // so that later state follows the same branch.
  void setup(const TlmTransfer& transfer);
  TlmAnswer access(const TlmTransfer& transfer);
  void complete(const TlmTransfer& transfer, bool slverr_seen);

  // the answer in the current cycle, with the lock of the last setup cycle
  TlmAnswer answer(const TlmTransfer& transfer) const;

  // Nothing the model keeps open touches busy, lock or key state in cycles
  // now to now + ahead, so a command or a locked write has one outcome.
  bool settled(int ahead) const;

  // A command was decided on busy state the model keeps open, or started a
  // round, which the model does not follow. Reading clears it.
  bool take_undecided() {
    const bool value = undecided_;
    undecided_ = false;
    return value;
  }

  // FRAME VIEW FOR THE STIMULUS
  bool tx_active() const { return tx_.phase != TxPhase::idle; }
  bool rx_active() const { return rx_.searching; }
  bool key_valid() const;
  uint64_t tx_first_cycle() const { return tx_.first_cycle; }
  uint64_t tx_last_cycle() const { return tx_.last_cycle; }
  bool tx_late() const { return tx_.late; }
  uint32_t reg(uint16_t address) const;
  const TlmStats& stats() const { return stats_; }

  // frame figures from the register values
  static bool pair_legal(uint32_t frame_cfg);
  uint64_t span_chips() const;
  uint64_t sts_chips_count() const;

 private:
  enum class TxPhase { idle, checking, waiting, sending, ending };

  struct Window {
    uint32_t mask;  // IRQ_STATUS bits
    uint64_t first; // first cycle in which the bit may read set
    uint64_t last;  // last cycle by which it reads set
    bool maybe;     // the event may not happen at all
  };

  struct Tx {
    TxPhase phase = TxPhase::idle;
    uint64_t pulse = 0;     // command pulse cycle
    uint64_t rmarker = 0;
    uint64_t start = 0;     // start pulse time
    uint64_t start_cycle = 0;
    uint64_t first_cycle = 0;
    uint64_t last_cycle = 0;
    uint64_t end_first = 0;  // TX_BUSY may clear from here
    uint64_t end_last = 0;   // and is clear after this
    int lane = 0;
    bool late = false;
    std::vector<int8_t> chips;
  };

  struct Rx {
    bool searching = false;
    uint64_t end_first = UINT64_MAX;  // the search may end from here
    uint64_t end_last = UINT64_MAX;   // and has ended after this
    uint64_t timeout_cycle = UINT64_MAX;  // window cycle W
    uint64_t cir_clear = 0;  // CIR_BUSY unknown until this cycle
  };

  // REGISTER STATE
  void reset_registers();
  bool locked_known(bool& locked) const;
  bool busy_known(bool& busy) const;
  bool tx_busy_known(bool& busy) const;
  bool rx_busy_known(bool& busy) const;
  TlmWord status() const;
  TlmWord irq_status() const;
  uint32_t irq_unknown_now() const;
  void raise(uint32_t mask, uint64_t first, uint64_t last, bool maybe = false);
  void settle_windows();
  void write_register(uint16_t address, uint32_t data, uint32_t lanes);

  // COMMANDS AND FRAMES
  void command(uint32_t bits);
  void round_command(uint32_t bits);
  void arm_tx();
  void late_check();
  void cancel_events(uint32_t mask, uint64_t pulse);
  void end_tx(uint64_t pulse);
  void end_rx(uint64_t pulse);
  bool sts_ready() const;
  std::vector<int8_t> frame_chips() const;

  uint64_t now_ = 0;
  bool in_reset_ = true;
  bool reset_seen_ = false;
  uint64_t counter_ = 0;
  std::array<bool, 2> pll_sync_{};

  std::vector<uint32_t> regs_;  // by word address, 0x0000 to 0x07FC
  uint32_t timer_stage_lo_ = 0;
  uint32_t timer_stage_hi_ = 0;
  uint32_t timer_snapshot_ = 0;
  std::array<uint32_t, 4> key_{};
  std::array<bool, 4> key_written_{};
  uint64_t tx_ts_ = 0;
  bool tx_ts_known_ = true;
  uint64_t tx_ts_first_ = 0;  // TX_TS unknown in first to last
  uint64_t tx_ts_last_ = 0;
  uint64_t tx_ts_next_ = 0;
  bool tx_ts_next_certain_ = true;

  uint32_t irq_one_ = 0;
  uint32_t irq_x_ = 0;  // bits that stay unknown until their next clear
  std::vector<Window> windows_;

  // TRANSFER IN PROGRESS
  struct Sample {
    bool locked = false;
    bool locked_known = true;
    bool busy = false;
    bool busy_known = true;
    bool tx_busy = false;
    bool tx_busy_known = true;
  };
  Sample sample_;  // lock and busy of the setup cycle
  TlmAnswer answer_;
  uint64_t access_cycle_ = 0;
  uint64_t access_counter_ = 0;

  uint32_t pulse_now_ = 0;  // command pulses of the current cycle
  Tx tx_;
  Rx rx_;
  TlmStats stats_;
  bool undecided_ = false;
};

}  // namespace eu

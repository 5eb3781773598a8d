#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <iterator>
#include <string>
#include <vector>

#include "eu_channel.h"
#include "eu_frame.h"
#include "tlm_bench.h"

using namespace eu;

namespace {

constexpr int kResetCycles = 4;
constexpr uint64_t kTimeMask = (uint64_t(1) << 40) - 1;
constexpr uint32_t kCommandBits = 0x1F;

// From the setup cycle of the first of three back-to-back writes (TX_TIME_LO,
// TX_TIME_HI and CTRL) to the late check, which comes three cycles after the
// TX_START pulse in the completing cycle of the CTRL write.
constexpr uint64_t kLateCheckCycles = 3 * kTransferCycles - 1 + 3;

// A TIMER_LO read returns the counter of its first access cycle, this many
// cycles before the cycle that follows the read.
constexpr uint64_t kTimerReadAge = kRegisterWaits + 1;

// ADDRESSES
std::vector<uint16_t> mapped_addresses() {
  std::vector<uint16_t> list = {
      EU_REG_ID,         EU_REG_CTRL,          EU_REG_STATUS,         EU_REG_IRQ_STATUS,    EU_REG_IRQ_ENABLE,
      EU_REG_STICKY,     EU_REG_FRAME_CFG,     EU_REG_PRE_LEN,        EU_REG_RX_WINDOW,     EU_REG_SFD_TIMEOUT,
      EU_REG_FRONT_CFG,  EU_REG_DRIFT,         EU_REG_NCO_FREQ,       EU_REG_ACQ_CFG0,      EU_REG_ACQ_CFG1,
      EU_REG_PCIR_CFG,   EU_REG_SFD_CFG,       EU_REG_FP_PRE_CFG,     EU_REG_FP_PRE_TAIL,   EU_REG_TX_TIME_LO,
      EU_REG_TX_TIME_HI, EU_REG_TX_ANT_DLY,    EU_REG_RX_ANT_DLY,     EU_REG_TX_LEAD,       EU_REG_TIMER_LO,
      EU_REG_TIMER_HI,   EU_REG_RX_TS_LO,      EU_REG_RX_TS_HI,       EU_REG_TX_TS_LO,      EU_REG_TX_TS_HI,
      EU_REG_PRE_FP,     EU_REG_PRE_FP_POWER,  EU_REG_PRE_PEAK_POWER, EU_REG_PRE_NOISE,     EU_REG_ACQ_STATUS,
      EU_REG_FRONT_STATUS, EU_REG_ACQ_EARLY,   EU_REG_LOOP_CFG,       EU_REG_LOOP_GAIN0,    EU_REG_LOOP_GAIN1,
      EU_REG_LOOP_GAIN2, EU_REG_LOOP_GAIN_STS, EU_REG_LOOP_STEP,      EU_REG_LOOP_RECIP,    EU_REG_LOOP_GAIN_STS1,
      EU_REG_LOOP_GAIN_STS2, EU_REG_LOOP_STS_STEP, EU_REG_CLOCK_OFFSET,
      EU_REG_LOOP_FREQ,  EU_REG_LOOP_STATUS,   EU_REG_STS_CFG,        EU_REG_STS_GAP,       EU_REG_FP_STS_CFG,
      EU_REG_FP_STS_TAIL, EU_REG_RELAY_FP_DIFF, EU_REG_RELAY_PEAK,    EU_REG_RELAY_EARLY,   EU_REG_RELAY_POWER,
      EU_REG_RELAY_GAIN, EU_REG_RELAY_ALIAS,   EU_REG_RELAY_VERDICT,  EU_REG_RELAY_PRE_FP,  EU_REG_RELAY_STS_FP,
      EU_REG_STS_FP,     EU_REG_STS_FP_POWER,  EU_REG_STS_PEAK_POWER, EU_REG_STS_NOISE,     EU_REG_STS_TS_LO,
      EU_REG_STS_TS_HI,  EU_REG_RELAY_SPACE,   EU_REG_RELAY_FLOOR,    EU_REG_RELAY_DEPTH};
  for (unsigned w = 0; w < EU_CODE_WORDS; ++w) list.push_back(uint16_t(EU_REG_CODE(w)));
  for (unsigned w = 0; w < EU_SFD_PATTERN_WORDS; ++w) list.push_back(uint16_t(EU_REG_SFD_PATTERN(w)));
  for (unsigned w = 0; w < EU_STS_CTR_WORDS; ++w) list.push_back(uint16_t(EU_REG_STS_CTR(w)));
  for (uint16_t a = EU_REG_ROUND_CFG; a <= EU_REG_RX_LEAD; a = uint16_t(a + 4)) list.push_back(a);
  for (uint16_t a = EU_REG_REMOTE_R_LO; a <= EU_REG_REMOTE_STATUS; a = uint16_t(a + 4)) list.push_back(a);
  list.push_back(EU_REG_FIFO_DATA);
  list.push_back(EU_REG_FIFO_LEVEL);
  return list;
}

const std::vector<uint16_t>& lockable_addresses() {
  static const std::vector<uint16_t> list = [] {
    std::vector<uint16_t> out;
    for (uint16_t a = EU_REG_FRAME_CFG; a <= EU_REG_TX_LEAD; a = uint16_t(a + 4))
      if (a != 0x011C && a != 0x0138 && a != 0x013C) out.push_back(a);
    for (uint16_t a = EU_REG_CODE_BASE; a <= EU_REG_SFD_PATTERN(3); a = uint16_t(a + 4)) out.push_back(a);
    for (uint16_t a = EU_REG_LOOP_CFG; a <= EU_REG_LOOP_GAIN_STS1; a = uint16_t(a + 4)) out.push_back(a);
    out.push_back(EU_REG_LOOP_GAIN_STS2);
    out.push_back(EU_REG_LOOP_STS_STEP);
    for (uint16_t a = EU_REG_STS_CFG; a <= EU_REG_STS_CTR(3); a = uint16_t(a + 4)) out.push_back(a);
    for (uint16_t a = EU_REG_RELAY_FP_DIFF; a <= EU_REG_RELAY_DEPTH; a = uint16_t(a + 4)) out.push_back(a);
    for (unsigned w = 0; w < EU_KEY_WORDS; ++w) out.push_back(uint16_t(EU_REG_KEY(w)));
    out.push_back(EU_REG_ROUND_CFG);
    return out;
  }();
  return list;
}

uint16_t random_address(Random& random) {
  static const std::vector<uint16_t> mapped = mapped_addresses();
  const double pick = random.uniform();
  if (pick < 0.55) return mapped[size_t(random.range(0, int64_t(mapped.size()) - 1))];
  if (pick < 0.63) return uint16_t(EU_REG_KEY_BASE + 4 * random.range(0, random.chance(0.7) ? 3 : 63));
  if (pick < 0.73) return uint16_t(0x0300 + 4 * random.range(0, 0xFF));  // unit ranges and the round range
  if (pick < 0.77) return uint16_t(0x0600 + 4 * random.range(0, 0x3F));
  if (pick < 0.84) return uint16_t(4 * random.range(0, 0x1FFF));
  if (pick < 0.89) return uint16_t(random.bits(16) | (random.range(1, 3)));
  if (pick < 0.93) return uint16_t(0x8000 + 4 * random.range(0, 0xBFF));  // both tap windows
  return uint16_t(0xA800 + 4 * random.range(0, 0x15FF));
}

// Values that keep a frame short and inside the specification's ranges
uint32_t frame_cfg_value(Random& random) {
  static const int pairs[][2] = {{15, 1}, {16, 1}, {24, 1}, {31, 1}, {15, 2}, {31, 2}, {63, 1}, {32, 3}, {16, 5}};
  uint32_t length = 0;
  uint32_t delta_log2 = 0;
  if (random.chance(0.8)) {
    const auto& pair = pairs[random.range(0, 8)];
    length = uint32_t(pair[0]);
    delta_log2 = uint32_t(pair[1]);
  } else {
    length = random.bits(8);
    delta_log2 = random.bits(3);
  }
  return length | delta_log2 << 8 | uint32_t(random.range(4, 10)) << 16 | (random.bits(8) & 0xF8u) << 8;
}

uint32_t random_value(Random& random, uint16_t address) {
  switch (address) {
    case EU_REG_FRAME_CFG:
      return frame_cfg_value(random);
    case EU_REG_PRE_LEN:
      return uint32_t(random.range(16, 28)) | (random.bits(16) & 0xE000u) << 16;
    case EU_REG_RX_WINDOW:
      return random.chance(0.2) ? 0u : uint32_t(random.range(1, 1500));
    case EU_REG_TX_LEAD:
      return uint32_t(random.range(0, 90));
    case EU_REG_STS_CFG:
      return uint32_t(random.chance(0.6) ? 0 : random.range(0, 7)) | (random.bits(1) << 4) |
             uint32_t(random.range(0, 2)) << 8 | random.bits(8) << 16 | random.bits(8) << 24;
    case EU_REG_STS_GAP:
      return uint32_t(random.range(0, 600)) | uint32_t(random.range(0, 300)) << 16;
    case EU_REG_CTRL:
      return random.bits(32) & ~uint32_t(EU_CTRL_RX_START | EU_CTRL_TX_START);
    case EU_REG_ROUND_CMD:
      return random.bits(32) & ~uint32_t(EU_ROUND_CMD_START);
    case EU_REG_FRONT_CFG:
      // AGC_WINDOW_LOG2 keeps its reset value here, because a change between
      // AGC steps is its own case (front_window_change).
      return (random.bits(32) & ~EU_FRONT_CFG_AGC_WINDOW_LOG2_MASK) | 6u << EU_FRONT_CFG_AGC_WINDOW_LOG2_SHIFT;
    default:
      return random.bits(32);
  }
}

uint8_t random_strobe(Random& random) { return random.chance(0.7) ? 0xF : uint8_t(random.bits(4)); }

// STIMULUS
struct Mix {
  double read = 0.35;
  double write = 0.25;
  double tx = 0.0;
  double rx = 0.0;
  double abort = 0.0;
  double ctrl = 0.04;
  double key = 0.03;
  double timer = 0.03;
  double reset = 0.006;
  double irq = 0.06;
  double idle = 0.05;
  double pll = 0.0;
  bool tx_in_rx = false;
};

class Traffic {
 public:
  Traffic(Lockstep& bench, const Mix& mix) : bench_(bench), random_(bench.random()), mix_(mix) {}

  void run(uint64_t cycles) {
    const uint64_t end = bench_.cycle() + cycles;
    while (bench_.cycle() < end && bench_.errors() < 24) one();
  }

  void one() {
    double pick = random_.uniform() * total();
    if ((pick -= mix_.read) < 0) return random_read();
    if ((pick -= mix_.write) < 0) return random_write();
    if ((pick -= mix_.tx) < 0) return transmit();
    if ((pick -= mix_.rx) < 0) return receive();
    if ((pick -= mix_.abort) < 0) return abort();
    if ((pick -= mix_.ctrl) < 0) return control();
    if ((pick -= mix_.key) < 0) return key();
    if ((pick -= mix_.timer) < 0) return timer();
    if ((pick -= mix_.reset) < 0) return reset();
    if ((pick -= mix_.irq) < 0) return interrupts();
    if ((pick -= mix_.pll) < 0) return pll_drop();
    return wait();
  }

  // READS AND WRITES
  void random_read() {
    const uint16_t address = random_address(random_);
    bench_.transfer(TlmTransfer{false, address, 0, 0, uint8_t(random_.bits(3))}, gap());
  }

  void random_write() {
    const uint16_t address = random_address(random_);
    const TlmTransfer transfer{true, address, random_value(random_, address), random_strobe(random_),
                               uint8_t(random_.bits(3))};
    bench_.settle(3);
    bench_.transfer(transfer, 0);
  }

  // FRAMES
  void short_frame() {
    bench_.write(EU_REG_FRAME_CFG, frame_cfg_value(random_), random_strobe(random_));
    bench_.write(EU_REG_PRE_LEN, uint32_t(random_.range(16, 24)));
    if (random_.chance(0.3)) {
      for (unsigned w = 0; w < EU_CODE_WORDS; ++w) bench_.write(uint16_t(EU_REG_CODE(w)), random_.bits(32));
      for (unsigned w = 0; w < EU_SFD_PATTERN_WORDS; ++w)
        bench_.write(uint16_t(EU_REG_SFD_PATTERN(w)), random_.bits(32));
    }
    if (random_.chance(0.35)) {
      const bool sts = random_.chance(0.7);
      const uint32_t segs = sts ? uint32_t(random_.range(1, 2)) : 0u;
      if (sts && !bench_.model().key_valid())
        for (unsigned w = 0; w < EU_KEY_WORDS; ++w) bench_.write(uint16_t(EU_REG_KEY(w)), random_.bits(32));
      bench_.write(EU_REG_STS_CFG, segs | random_.bits(1) << 4 | 1u << 8 | random_.bits(8) << 16);
      bench_.write(EU_REG_STS_GAP, uint32_t(random_.range(256, 400)) | uint32_t(random_.range(0, 80)) << 16);
      for (unsigned w = 0; w < EU_STS_CTR_WORDS; ++w) bench_.write(uint16_t(EU_REG_STS_CTR(w)), random_.bits(32));
    }
  }

  enum class When { future, boundary, late, past, never, wrap };

  // The TX_TIME writes and TX_START go out back to back, so the late check
  // falls exactly kLateCheckCycles after the first of them.
  void schedule(When when) {
    TlmModel& model = bench_.model();
    bench_.settle(4);
    if (when == When::wrap) {
      if (model.tx_active() || model.rx_active()) return;
      const uint64_t value = (kTimeMask + 1 - 256 * uint64_t(random_.range(40, 600))) & kTimeMask;
      bench_.write(EU_REG_TIMER_LO, uint32_t(value));
      bench_.write(EU_REG_TIMER_HI, uint32_t(value >> 32));
      bench_.write(EU_REG_CTRL, EU_CTRL_TIMER_LOAD);
      when = When::future;
    }
    if (random_.chance(0.5)) short_frame();
    // TX_LEAD at zero has its own case (tx_lead_zero).
    bench_.write(EU_REG_TX_LEAD, uint32_t(random_.range(1, 80)));
    bench_.write(EU_REG_TX_ANT_DLY, random_.bits(16));
    bench_.settle(12);

    const uint64_t check_counter = model.counter() + kLateCheckCycles * 256;
    const int64_t lead = int64_t(model.reg(EU_REG_TX_LEAD) & 0xFFFF);
    int64_t offset = 0;
    switch (when) {
      case When::future:
      case When::wrap:
        offset = 128 * random_.range(0, 1600);
        break;
      case When::boundary:
        offset = 128 * random_.range(-2, 2);
        break;
      case When::late:
        offset = -128 * random_.range(1, 1 << 20);
        break;
      case When::past:
        offset = -random_.range(int64_t(1) << 30, (int64_t(1) << 39) - (int64_t(1) << 24));
        break;
      case When::never:
        offset = random_.range(int64_t(1) << 36, int64_t(1) << 38);
        break;
    }
    const uint64_t start = (check_counter + uint64_t(256 * lead + offset)) & kTimeMask;
    const uint64_t rmarker = (start + 768 + 128 * model.span_chips()) & kTimeMask;
    const uint64_t time = rmarker | random_.bits(7);
    const uint64_t first = bench_.cycle();
    bench_.write(EU_REG_TX_TIME_LO, uint32_t(time));
    bench_.write(EU_REG_TX_TIME_HI, uint32_t(time >> 32) & 0xFF);
    bench_.write(EU_REG_CTRL, EU_CTRL_TX_START | (random_.chance(0.1) ? EU_CTRL_TIMER_LOAD : 0u));
    if (bench_.cycle() != first + 3 * kTransferCycles)
      bench_.fail("TX_START took %llu cycles", (unsigned long long)(bench_.cycle() - first));
  }

  void transmit() {
    const double pick = random_.uniform();
    bench_.settle(4);
    if (bench_.model().rx_active() && !mix_.tx_in_rx) return;
    if (pick < 0.45) return schedule(When::future);
    if (pick < 0.65) return schedule(When::boundary);
    if (pick < 0.78) return schedule(When::late);
    if (pick < 0.86) return schedule(When::past);
    if (pick < 0.90) return schedule(When::never);
    return schedule(When::wrap);
  }

  void receive() {
    if (bench_.model().tx_active() && random_.chance(0.7)) return;
    bench_.settle(4);
    const double pick = random_.uniform();
    const uint32_t window =
        pick < 0.15 ? 0u : pick < 0.75 ? uint32_t(random_.range(1, 300)) : uint32_t(random_.range(300, 3000));
    bench_.write(EU_REG_RX_WINDOW, window);
    bench_.settle(4);
    bench_.write(EU_REG_CTRL, EU_CTRL_RX_START | (random_.chance(0.1) ? EU_CTRL_TIMER_LOAD : 0u));
    if (mix_.tx_in_rx && random_.chance(0.5)) transmit();
  }

  void abort() {
    bench_.settle(4);
    uint32_t bits = random_.chance(0.7) ? EU_CTRL_ABORT : EU_CTRL_ZEROIZE;
    if (random_.chance(0.3)) bits |= random_.bits(5) & (mix_.tx > 0 ? kCommandBits : ~uint32_t(EU_CTRL_TX_START));
    bench_.write(EU_REG_CTRL, bits, random_.chance(0.9) ? 0xF : uint8_t(random_.bits(4)));
  }

  void control() {
    bench_.settle(4);
    uint32_t bits = random_.bits(5);
    if (mix_.tx == 0) bits &= ~uint32_t(EU_CTRL_TX_START);
    if (mix_.rx == 0) bits &= ~uint32_t(EU_CTRL_RX_START);
    if (!mix_.tx_in_rx && (bench_.model().rx_active() || (bits & EU_CTRL_RX_START)))
      bits &= ~uint32_t(EU_CTRL_TX_START);
    bench_.write(EU_REG_CTRL, bits, random_strobe(random_));
  }

  void key() {
    bench_.settle(4);
    const int words = random_.chance(0.7) ? 4 : int(random_.range(1, 3));
    for (int w = 0; w < words; ++w) {
      const uint8_t prot = random_.chance(0.85) ? uint8_t(random_.bits(3) & ~2u) : uint8_t(random_.bits(3) | 2u);
      bench_.transfer(TlmTransfer{random_.chance(0.85), uint16_t(EU_REG_KEY(w)), random_.bits(32),
                                  random_strobe(random_), prot},
                      gap());
    }
  }

  void timer() {
    const double pick = random_.uniform();
    if (pick < 0.4) {
      bench_.read(EU_REG_TIMER_LO);
      bench_.transfer(TlmTransfer{false, EU_REG_TIMER_HI, 0, 0, 0}, gap());
    } else if (pick < 0.7) {
      bench_.write(EU_REG_TIMER_LO, random_.bits(32), random_strobe(random_));
      bench_.write(EU_REG_TIMER_HI, random_.bits(32), random_strobe(random_));
    } else {
      bench_.settle(4);
      bench_.write(EU_REG_CTRL, EU_CTRL_TIMER_LOAD);
      bench_.read(EU_REG_TIMER_LO);
      bench_.read(EU_REG_TIMER_HI);
    }
  }

  void reset() {
    // A reset of a single cycle is its own case (reset_one_cycle_in_search).
    const int phase = int(random_.range(0, 1));
    const int hold = int(random_.range(2, 4));
    const uint16_t address = random_address(random_);
    const TlmTransfer lost{random_.chance(0.5), address, random_value(random_, address), 0xF, 0};
    const uint16_t next_address = random_.chance(0.5) ? uint16_t(EU_REG_IRQ_ENABLE) : random_address(random_);
    const TlmTransfer next{random_.chance(0.5), next_address, random_value(random_, next_address),
                           random_strobe(random_), uint8_t(random_.bits(3))};
    bench_.reset_during(lost, phase, hold, random_.chance(0.7) ? &next : nullptr);
    if (random_.chance(0.5)) bench_.read(EU_REG_STATUS);
  }

  void interrupts() {
    const double pick = random_.uniform();
    if (pick < 0.3)
      bench_.write(EU_REG_IRQ_ENABLE, random_.bits(32), random_strobe(random_));
    else if (pick < 0.6)
      bench_.write(EU_REG_IRQ_STATUS, random_.chance(0.5) ? 0xFFFFFFFFu : random_.bits(32), random_strobe(random_));
    else if (pick < 0.8)
      bench_.read(EU_REG_IRQ_STATUS);
    else
      bench_.read(EU_REG_STATUS);
  }

  void pll_drop() {
    bench_.set_pll(false);
    bench_.idle(uint64_t(random_.range(1, 6)));
    bench_.set_pll(true);
  }

  // Wait for a frame that ends within reach, or a few cycles.
  void wait() {
    const TlmModel& model = bench_.model();
    const uint64_t last = model.tx_last_cycle();
    if (model.tx_active() && last > bench_.cycle() && last < bench_.cycle() + 30000 && random_.chance(0.7)) {
      bench_.idle(last + 8 - bench_.cycle());
      return;
    }
    bench_.idle(uint64_t(random_.range(1, 40)));
  }

 private:
  double total() const {
    return mix_.read + mix_.write + mix_.tx + mix_.rx + mix_.abort + mix_.ctrl + mix_.key + mix_.timer + mix_.reset +
           mix_.irq + mix_.idle + mix_.pll;
  }
  int gap() { return random_.chance(0.6) ? 0 : int(random_.range(1, 4)); }

  Lockstep& bench_;
  Random& random_;
  Mix mix_;
};

// RANDOM CASES

bool random_case(uint64_t seed, const char* name, const Mix& mix, uint64_t cycles, bool random_init = false) {
  Lockstep bench(seed, random_init, name);
  bench.reset(kResetCycles);
  Traffic traffic(bench, mix);
  traffic.run(cycles);
  const TlmStats& stats = bench.model().stats();
  std::fprintf(stderr,
               "%s: %llu cycles, %llu transfers, TX %llu sent (%llu STS, %llu odd, %llu across the wrap) %llu late, "
               "RX %llu armed %llu timed out, %llu aborted, %llu lock losses, %llu resets\n",
               name, (unsigned long long)bench.cycle(), (unsigned long long)bench.transfers(),
               (unsigned long long)stats.tx_sent, (unsigned long long)stats.tx_sts, (unsigned long long)stats.tx_odd,
               (unsigned long long)stats.tx_wrap, (unsigned long long)stats.tx_late,
               (unsigned long long)stats.rx_armed, (unsigned long long)stats.rx_timeout,
               (unsigned long long)stats.frames_aborted, (unsigned long long)stats.pll_losses,
               (unsigned long long)stats.resets);
  return bench.healthy();
}

bool case_random_registers(uint64_t seed) {
  Mix mix;
  mix.read = 0.45;
  mix.write = 0.3;
  return random_case(seed, "random_registers", mix, 60000);
}

bool case_random_transmit(uint64_t seed) {
  Mix mix;
  mix.tx = 0.12;
  mix.abort = 0.03;
  return random_case(seed, "random_transmit", mix, 300000);
}

bool case_random_receive(uint64_t seed) {
  Mix mix;
  mix.rx = 0.1;
  mix.abort = 0.04;
  return random_case(seed, "random_receive", mix, 150000);
}

bool case_random_mixed(uint64_t seed) {
  Mix mix;
  mix.tx = 0.08;
  mix.rx = 0.08;
  mix.abort = 0.04;
  mix.tx_in_rx = true;
  return random_case(seed, "random_mixed", mix, 250000);
}

bool case_random_pll(uint64_t seed) {
  Mix mix;
  mix.tx = 0.08;
  mix.rx = 0.08;
  mix.abort = 0.02;
  mix.pll = 0.03;
  return random_case(seed, "random_pll", mix, 200000);
}

bool case_random_initial_state(uint64_t seed) {
  bool good = true;
  for (uint64_t run = 0; run < 3; ++run) {
    Mix mix;
    mix.tx = 0.08;
    mix.rx = 0.06;
    mix.abort = 0.03;
    good &= random_case(seed * 131 + run, "random_initial_state", mix, 30000, true);
  }
  return good;
}

// DIRECTED CASES

struct TxWindow {
  uint64_t first;  // cycle of the first chip
  uint64_t last;
};

// Arm a TX whose first chip leaves lead_cycles after the late check.
TxWindow arm_future(Lockstep& bench, int64_t lead_cycles, int lane, uint32_t extra = 0) {
  TlmModel& model = bench.model();
  bench.settle(12);
  const uint64_t check_counter = model.counter() + kLateCheckCycles * 256;
  const uint64_t lead = model.reg(EU_REG_TX_LEAD) & 0xFFFF;
  const uint64_t start = (check_counter + 256 * lead + 256 * uint64_t(lead_cycles) + 128 * uint64_t(lane)) & kTimeMask;
  const uint64_t rmarker = (start + 768 + 128 * model.span_chips()) & kTimeMask;
  bench.write(EU_REG_TX_TIME_LO, uint32_t(rmarker) | 0x55);
  bench.write(EU_REG_TX_TIME_HI, uint32_t(rmarker >> 32) & 0xFF);
  bench.write(EU_REG_CTRL, EU_CTRL_TX_START | extra);
  bench.idle(4);
  return TxWindow{model.tx_first_cycle(), model.tx_last_cycle()};
}

void write_frame(Lockstep& bench, uint32_t frame_cfg, uint32_t pre_syms, uint64_t seed) {
  Random random(seed);
  bench.write(EU_REG_FRAME_CFG, frame_cfg);
  bench.write(EU_REG_PRE_LEN, pre_syms);
  for (unsigned w = 0; w < EU_CODE_WORDS; ++w) bench.write(uint16_t(EU_REG_CODE(w)), random.bits(32));
  for (unsigned w = 0; w < EU_SFD_PATTERN_WORDS; ++w) bench.write(uint16_t(EU_REG_SFD_PATTERN(w)), random.bits(32));
}

uint32_t read_value(Lockstep& bench, uint16_t address) { return bench.read(address).data; }

// REGISTERED TRANSFERS

struct RangeProbe {
  uint16_t write;  // a register the range defines
  uint16_t read;   // one it answers to reads
  uint16_t last;   // last word of the range
};

const RangeProbe kRangeProbes[] = {
    {EU_REG_LOOP_GAIN0, EU_REG_LOOP_STATUS, 0x033C},                // loop
    {EU_REG_STS_GAP, EU_REG_STS_CFG, 0x037C},                       // STS
    {EU_REG_RELAY_PEAK, EU_REG_RELAY_VERDICT, 0x03FC},              // relay
    {EU_REG_ROUND_NUM, EU_REG_ROUND_STATUS, 0x04FC},                // round
    {uint16_t(EU_REG_KEY(1)), uint16_t(EU_REG_KEY(2)), 0x05FC},     // key
    {EU_REG_FIFO_LEVEL, EU_REG_FIFO_LEVEL, 0x06FC},                 // FIFO
};

// A write and a read to each unit range and to the block's own registers,
// each with its single wait state, then the same back to back with no idle
// cycle, where every read follows the write before it.
bool case_apb_unit_ranges(uint64_t seed) {
  Lockstep bench(seed, false, "apb_unit_ranges");
  bench.reset(kResetCycles);
  Random& random = bench.random();
  auto expect_waits = [&](const ApbSeen& seen, uint16_t address, int waits) {
    if (seen.waits != waits) bench.fail("0x%04x: %d wait states, expected %d", address, seen.waits, waits);
  };
  for (const RangeProbe& range : kRangeProbes) {
    for (int gap = 0; gap <= 2; gap += 2) {
      const uint32_t value = random_value(random, range.write);
      expect_waits(bench.transfer(TlmTransfer{true, range.write, value, 0xF, 0}, gap), range.write, kRegisterWaits);
      expect_waits(bench.transfer(TlmTransfer{false, range.write, 0, 0, 0}, gap), range.write, kRegisterWaits);
      expect_waits(bench.transfer(TlmTransfer{false, range.read, 0, 0, 0}, gap), range.read, kRegisterWaits);
      expect_waits(bench.transfer(TlmTransfer{true, range.last, value, 0xF, 0}, gap), range.last, kRegisterWaits);
      expect_waits(bench.transfer(TlmTransfer{false, range.last, 0, 0, 0}, gap), range.last, kRegisterWaits);
    }
  }
  static const uint16_t own[] = {EU_REG_ID, EU_REG_IRQ_ENABLE, EU_REG_FRAME_CFG, EU_REG_TIMER_LO, EU_REG_CODE(3)};
  for (uint16_t address : own) {
    bench.write(address, random_value(random, address));
    expect_waits(bench.read(address), address, kRegisterWaits);
  }
  for (uint16_t window : {EU_TAP_WINDOW_BASE, EU_STS_TAP_WINDOW_BASE}) {
    const uint16_t address = uint16_t(window + 4 * random.range(0, 255));
    const ApbSeen seen = bench.read(address);
    if (seen.waits < kRegisterWaits + 1) bench.fail("tap read 0x%04x: %d wait states", address, seen.waits);
  }

  // BACK TO BACK
  for (int round = 0; round < 64; ++round) {
    const RangeProbe& range = kRangeProbes[size_t(random.range(0, 5))];
    const uint16_t address = random.chance(0.8) ? range.write : uint16_t(random.bits(16) & 0x07FC);
    bench.write(address, random_value(random, address), random_strobe(random));
    bench.read(address);
    bench.read(range.read);
  }
  return bench.healthy();
}

// Every transfer kind as the first one after reset, with its setup cycle
// either the first cycle after reset or the last reset cycle.
bool case_apb_first_cycle(uint64_t seed) {
  Lockstep bench(seed, false, "apb_first_cycle");
  bench.reset(kResetCycles);
  Random& random = bench.random();
  std::vector<TlmTransfer> firsts;
  for (const RangeProbe& range : kRangeProbes) {
    firsts.push_back(TlmTransfer{true, range.write, random_value(random, range.write), 0xF, 0});
    firsts.push_back(TlmTransfer{false, range.read, 0, 0, 0});
  }
  firsts.push_back(TlmTransfer{true, EU_REG_FRAME_CFG, 0x00040120, 0xF, 0});
  firsts.push_back(TlmTransfer{true, EU_REG_CTRL, EU_CTRL_RX_START, 0xF, 0});
  firsts.push_back(TlmTransfer{false, EU_REG_TIMER_LO, 0, 0, 0});
  firsts.push_back(TlmTransfer{false, EU_REG_FIFO_DATA, 0, 0, 0});
  firsts.push_back(TlmTransfer{false, uint16_t(EU_TAP_WINDOW_BASE + 0x40), 0, 0, 0});
  for (const TlmTransfer& first : firsts) {
    bench.reset(kResetCycles);
    const ApbSeen direct = bench.transfer(first);
    if (!direct.done) bench.fail("0x%04x: no answer to a setup cycle right after reset", first.address);
    bench.read(EU_REG_STATUS);
    const TlmTransfer lost{true, EU_REG_IRQ_ENABLE, random.bits(32), 0xF, 0};
    const ApbSeen chained = bench.reset_during(lost, int(random.range(0, 2)), int(random.range(1, 3)), &first);
    if (!chained.done) bench.fail("0x%04x: no answer to a setup phase in the last reset cycle", first.address);
    bench.read(EU_REG_STATUS);
    bench.read(first.address);
  }
  return bench.healthy();
}

// A frame start locks the next transfer. The write before CTRL is accepted
// and the write right after it is refused, for RX_START and TX_START.
bool case_apb_lock_at_start(uint64_t seed) {
  Lockstep bench(seed, false, "apb_lock_at_start");
  bench.reset(kResetCycles);
  Random& random = bench.random();
  write_frame(bench, 0x0004011F, 16, seed);
  bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  for (int run = 0; run < 8; ++run) {
    const uint16_t address = lockable_addresses()[size_t(random.range(0, int64_t(lockable_addresses().size()) - 1))];
    const bool transmit = run & 1;
    bench.settle(8);
    if (transmit) {
      const uint64_t rmarker = (bench.model().counter() + 256 * 3000 + 128 * bench.model().span_chips()) & kTimeMask;
      bench.write(EU_REG_TX_TIME_LO, uint32_t(rmarker));
      bench.write(EU_REG_TX_TIME_HI, uint32_t(rmarker >> 32) & 0xFF);
    } else {
      bench.write(EU_REG_RX_WINDOW, 0);
    }
    if (bench.write(address, bench.model().reg(address)).slverr)
      bench.fail("write to 0x%04x right before the start refused", address);
    bench.write(EU_REG_CTRL, transmit ? EU_CTRL_TX_START : EU_CTRL_RX_START);
    if (!bench.write(address, random.bits(32)).slverr)
      bench.fail("write to 0x%04x right after %s accepted", address, transmit ? "TX_START" : "RX_START");
    if (!(bench.read(EU_REG_STATUS).data & EU_STATUS_LOCKED)) bench.fail("STATUS.LOCKED clear after the start");
    bench.write(EU_REG_CTRL, EU_CTRL_ABORT);
    bench.idle(12);
    bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  }
  return bench.healthy();
}

// Back-to-back writes to one locked register run across the end of a frame.
// The lock falls once, so the writes are refused up to some point and
// accepted from there on, and the register holds the last accepted value.
// The frame lengths vary so that the end meets every cycle of a transfer.
bool case_apb_lock_at_end(uint64_t seed) {
  Lockstep bench(seed, false, "apb_lock_at_end");
  bench.reset(kResetCycles);
  Random& random = bench.random();
  write_frame(bench, 0x0004011F, 16, seed);
  int crossings = 0;
  for (int run = 0; run < 12; ++run) {
    const int kind = run % 3;  // TX end, RX timeout, ABORT
    bench.write(EU_REG_PRE_LEN, uint32_t(16 + run / 3));
    uint64_t end = 0;
    if (kind == 0) {
      const TxWindow frame = arm_future(bench, 20 + run, run & 1);
      end = frame.last;
    } else {
      bench.settle(8);
      bench.write(EU_REG_RX_WINDOW, uint32_t(kind == 1 ? 100 + run : 0));
      bench.write(EU_REG_CTRL, EU_CTRL_RX_START);
      end = bench.cycle() + 100 + uint64_t(run);
    }
    while (bench.cycle() + 40 < end) bench.idle(1);
    if (kind == 2) {
      bench.idle(uint64_t(run % kTransferCycles));
      bench.write(EU_REG_CTRL, EU_CTRL_ABORT);
    }
    uint32_t last_accepted = bench.model().reg(EU_REG_TX_LEAD);
    bool accepted = false;
    bool refused = false;
    for (int n = 0; n < 40; ++n) {
      const uint32_t value = uint32_t(random.range(1, 90));
      const ApbSeen seen = bench.write(EU_REG_TX_LEAD, value);
      if (seen.slverr) {
        refused = true;
        if (accepted) bench.fail("TX_LEAD refused again after the frame end");
      } else {
        accepted = true;
        last_accepted = value;
      }
    }
    if (!accepted) bench.fail("TX_LEAD never accepted after the frame end");
    crossings += refused && accepted;
    const uint32_t held = bench.read(EU_REG_TX_LEAD).data;
    if (held != last_accepted) bench.fail("TX_LEAD 0x%08x, last accepted 0x%08x", held, last_accepted);
    bench.settle(8);
    bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  }
  if (crossings < 6) bench.fail("only %d runs crossed the frame end", crossings);
  return bench.healthy();
}

// Where requests meet: a configuration write during a frame
bool case_meet_config_write_in_frame(uint64_t seed) {
  Lockstep bench(seed, false, "meet_config_write_in_frame");
  bench.reset(kResetCycles);
  Random& random = bench.random();
  write_frame(bench, 0x0004011F, 16, seed);
  for (int round = 0; round < 2; ++round) {
    if (round == 0)
      arm_future(bench, 3000, 0);
    else {
      bench.write(EU_REG_RX_WINDOW, 0);
      bench.write(EU_REG_CTRL, EU_CTRL_RX_START);
    }
    bench.idle(2);
    for (uint16_t address : lockable_addresses()) {
      const ApbSeen seen = bench.write(address, random.bits(32), 0xF, 0);
      if (!seen.slverr) bench.fail("write 0x%04x in a frame accepted", address);
      bench.read(address);
    }
    bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
    bench.write(EU_REG_TIMER_LO, 0x12345678);
    bench.write(EU_REG_CTRL, EU_CTRL_ABORT);
    bench.idle(8);
  }
  return bench.healthy();
}

// Where requests meet: ZEROIZE during an STS
bool case_meet_zeroize_in_sts(uint64_t seed) {
  Lockstep bench(seed, false, "meet_zeroize_in_sts");
  bench.reset(kResetCycles);
  Random& random = bench.random();
  write_frame(bench, 0x0004011F, 16, seed);
  for (unsigned w = 0; w < EU_KEY_WORDS; ++w) bench.write(uint16_t(EU_REG_KEY(w)), random.bits(32));
  bench.write(EU_REG_STS_CFG, 0x00400101);
  bench.write(EU_REG_STS_GAP, 0x00000100);
  bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  const TxWindow frame = arm_future(bench, 200, 1);
  const uint64_t sts = frame.first + bench.model().span_chips() / 2 + 128 + 40;
  while (bench.cycle() + 1 < sts) bench.idle(1);
  if (!bench.top().tx_en) bench.fail("no STS on the port before ZEROIZE");
  bench.write(EU_REG_CTRL, EU_CTRL_ZEROIZE);
  bench.idle(1);
  if (bench.top().tx_en) bench.fail("tx_en still high two cycles after ZEROIZE");
  const uint32_t status = read_value(bench, EU_REG_STATUS);
  if (status & (EU_STATUS_KEY_VALID | EU_STATUS_TX_BUSY)) bench.fail("STATUS 0x%08x after ZEROIZE", status);
  bench.idle(3000);
  const uint32_t irq = read_value(bench, EU_REG_IRQ_STATUS);
  if (irq & EU_IRQ_TX_DONE) bench.fail("TX_DONE after a zeroized STS");
  bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  bench.settle(4);
  bench.write(EU_REG_CTRL, EU_CTRL_TX_START);
  bench.idle(6);
  if (!(read_value(bench, EU_REG_IRQ_STATUS) & EU_IRQ_ARM_ERROR))
    bench.fail("TX_START with an STS and no key accepted");
  return bench.healthy();
}

// Where requests meet: a TX armed during RX. TX_TIME is locked once the
// receiver is armed, so it is written first. The search still open when the
// TX starts is closed with RX timeout status, and the TX leaves.
bool case_meet_tx_arm_in_rx(uint64_t seed) {
  Lockstep bench(seed, false, "meet_tx_arm_in_rx");
  bench.reset(kResetCycles);
  write_frame(bench, 0x0004011F, 16, seed);
  bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  bench.write(EU_REG_RX_WINDOW, 0);
  TlmModel& model = bench.model();
  const uint64_t rmarker = (model.counter() + 256 * 500 + 128 * model.span_chips()) & kTimeMask;
  bench.write(EU_REG_TX_TIME_LO, uint32_t(rmarker));
  bench.write(EU_REG_TX_TIME_HI, uint32_t(rmarker >> 32) & 0xFF);
  bench.write(EU_REG_CTRL, EU_CTRL_RX_START);
  bench.idle(20);
  bench.write(EU_REG_CTRL, EU_CTRL_TX_START);
  bench.idle(4);
  const uint64_t last = model.tx_last_cycle();
  if (model.tx_late() || !last) bench.fail("TX not scheduled");
  while (bench.cycle() < last + 20) bench.idle(1);
  const uint32_t status = read_value(bench, EU_REG_STATUS);
  const uint32_t irq = read_value(bench, EU_REG_IRQ_STATUS);
  if (status & EU_STATUS_RX_BUSY) bench.fail("receiver still armed after the TX, STATUS 0x%08x", status);
  if (!(irq & EU_IRQ_RX_TIMEOUT)) bench.fail("no RX_TIMEOUT after the TX, IRQ_STATUS 0x%08x", irq);
  if (!(irq & EU_IRQ_TX_DONE)) bench.fail("no TX_DONE, IRQ_STATUS 0x%08x", irq);
  return bench.healthy();
}

// FIFO and round ranges after reset: an empty FIFO refuses the pop, and
// every address the units do not define gets PSLVERR.
bool case_meet_fifo_range(uint64_t seed) {
  Lockstep bench(seed, false, "meet_fifo_range");
  bench.reset(kResetCycles);
  for (uint16_t address = EU_REG_FIFO_BASE; address < 0x0700; address = uint16_t(address + 4)) {
    const ApbSeen read = bench.read(address);
    if (read.slverr == (address == EU_REG_FIFO_LEVEL)) bench.fail("read 0x%04x: PSLVERR %d", address, int(read.slverr));
    if (!bench.write(address, 0xFFFFFFFF).slverr) bench.fail("write 0x%04x accepted", address);
  }
  if (bench.read(EU_REG_FIFO_LEVEL).data) bench.fail("FIFO_LEVEL not zero after reset");

  static const uint16_t defined[] = {
      EU_REG_ROUND_CFG,     EU_REG_ROUND_CMD,     EU_REG_ROUND_STATUS, EU_REG_ROUND_NUM,   EU_REG_ROUND_TIME_LO,
      EU_REG_ROUND_TIME_HI, EU_REG_RESP_OFFSET,   EU_REG_SLOT_SPACING, EU_REG_FINAL_OFFSET, EU_REG_RX_LEAD,
      EU_REG_REMOTE_R_LO,   EU_REG_REMOTE_R_HI,   EU_REG_REMOTE_D_LO,  EU_REG_REMOTE_D_HI, EU_REG_REMOTE_COMMIT,
      EU_REG_REMOTE_STATUS};
  for (uint16_t address = EU_REG_ROUND_BASE; address < 0x0500; address = uint16_t(address + 4)) {
    const bool known = std::find(std::begin(defined), std::end(defined), address) != std::end(defined);
    const ApbSeen read = bench.read(address);
    if (read.slverr == known) bench.fail("read 0x%04x: PSLVERR %d", address, int(read.slverr));
    if (read.data) bench.fail("read 0x%04x: 0x%08x after reset", address, read.data);
  }
  return bench.healthy();
}

// Round commands that start nothing: each refused START sets ARM_ERROR,
// and START with ABORT in one write is dropped without one. A remote commit
// sets or clears its slot in REMOTE_STATUS.
bool case_round_start_refused(uint64_t seed) {
  Lockstep bench(seed, false, "round_start_refused");
  bench.reset(kResetCycles);
  Random& random = bench.random();
  write_frame(bench, 0x0004011F, 16, seed);
  bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  bench.write(EU_REG_ROUND_CFG, uint32_t(random.range(0, 7)));
  bench.write(EU_REG_ROUND_TIME_LO, random.bits(32));
  bench.write(EU_REG_RESP_OFFSET, random.bits(32));

  auto expect_refusal = [&](const char* what, bool refused) {
    bench.idle(6);
    const uint32_t irq = read_value(bench, EU_REG_IRQ_STATUS);
    if (bool(irq & EU_IRQ_ARM_ERROR) != refused) bench.fail("%s: IRQ_STATUS 0x%04x", what, irq);
    if (read_value(bench, EU_REG_ROUND_STATUS) & EU_ROUND_STATUS_ACTIVE) bench.fail("%s: round active", what);
    bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  };

  // no RX window
  bench.write(EU_REG_RX_WINDOW, 0);
  bench.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_START);
  expect_refusal("RX_WINDOW zero", true);
  bench.write(EU_REG_RX_WINDOW, 400);

  // illegal pair
  bench.write(EU_REG_FRAME_CFG, 0x00040880);
  bench.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_START);
  expect_refusal("illegal pair", true);
  bench.write(EU_REG_FRAME_CFG, 0x0004011F);

  // STS with no key
  bench.write(EU_REG_STS_CFG, 0x00400101);
  bench.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_START);
  expect_refusal("STS with no key", true);
  bench.write(EU_REG_STS_CFG, 0);

  // frame active
  bench.write(EU_REG_RX_WINDOW, 0);
  bench.write(EU_REG_CTRL, EU_CTRL_RX_START);
  bench.idle(2);
  bench.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_START);
  bench.idle(6);
  if (!(read_value(bench, EU_REG_IRQ_STATUS) & EU_IRQ_ARM_ERROR)) bench.fail("START in a frame accepted");
  if (!bench.write(EU_REG_ROUND_CFG, 0).slverr) bench.fail("ROUND_CFG written in a frame");
  if (bench.write(EU_REG_ROUND_NUM, 0x5A).slverr) bench.fail("ROUND_NUM refused outside a round");
  bench.write(EU_REG_CTRL, EU_CTRL_ABORT);
  bench.settle(4);
  bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  bench.write(EU_REG_RX_WINDOW, 400);

  // START with ABORT, and START in an unstrobed lane
  bench.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_START | EU_ROUND_CMD_ABORT);
  expect_refusal("START with ABORT", false);
  bench.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_START, 0xE);
  expect_refusal("START with lane 0 clear", false);
  if (read_value(bench, EU_REG_ROUND_STATUS)) bench.fail("ROUND_STATUS set with no round");

  // remote commits
  uint32_t valid = 0;
  for (int n = 0; n < 24; ++n) {
    const uint32_t slot = uint32_t(random.range(0, 7));
    const uint32_t flags = uint32_t(random.range(0, 3));
    bench.write(EU_REG_REMOTE_R_LO, random.bits(32));
    bench.write(EU_REG_REMOTE_D_HI, random.bits(32));
    bench.write(EU_REG_REMOTE_COMMIT, slot | random.bits(8) << 8 | flags << 16);
    valid = flags ? valid | 1u << slot : valid & ~(1u << slot);
    const uint32_t seen = read_value(bench, EU_REG_REMOTE_STATUS);
    if (seen != valid) bench.fail("REMOTE_STATUS 0x%02x, expected 0x%02x", seen, valid);
  }
  return bench.healthy();
}

// Where requests meet: an event and its W1C clear in one cycle. The RX
// timeout sets RX_TIMEOUT at the same cycle in every run after reset, which
// the first run finds from irq, so the clear can be placed around it.
bool case_meet_event_and_clear(uint64_t seed) {
  constexpr uint32_t kWindow = 60;
  int64_t visible = -1;  // cycles from the first access cycle of RX_START to irq high
  bool good = true;
  for (int offset = -3; offset <= 2; ++offset) {
    Lockstep bench(seed, false, "meet_event_and_clear");
    bench.reset(kResetCycles);
    bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_RX_TIMEOUT);
    bench.write(EU_REG_RX_WINDOW, kWindow);
    const ApbSeen arm = bench.write(EU_REG_CTRL, EU_CTRL_RX_START);
    if (offset == -3) {
      while (!bench.top().irq && bench.cycle() < arm.first_access + 200) bench.idle(1);
      visible = int64_t(bench.cycle() - arm.first_access);
      if (!bench.top().irq) bench.fail("no RX timeout");
      good &= bench.healthy();
      continue;
    }
    // The clear's first access cycle lands offset cycles after the cycle of
    // the event pulse.
    const uint64_t access = arm.first_access + uint64_t(visible - 1 + offset);
    while (bench.cycle() + 1 < access) bench.idle(1);
    const ApbSeen clear = bench.write(EU_REG_IRQ_STATUS, EU_IRQ_RX_TIMEOUT);
    if (clear.first_access != access)
      bench.fail("clear landed in cycle %llu", (unsigned long long)clear.first_access);
    bench.idle(4);
    const bool set = bench.read(EU_REG_IRQ_STATUS).data & EU_IRQ_RX_TIMEOUT;
    const bool expected = offset <= 0;
    if (set != expected)
      bench.fail("clear %d cycles after the event: RX_TIMEOUT %d, expected %d", offset, int(set), int(expected));
    good &= bench.healthy();
  }
  return good;
}

// Where requests meet: RX_START, TX_START and ABORT or ZEROIZE in one write
bool case_meet_start_with_abort(uint64_t seed) {
  Lockstep bench(seed, false, "meet_start_with_abort");
  bench.reset(kResetCycles);
  write_frame(bench, 0x0004011F, 16, seed);
  const uint32_t writes[] = {EU_CTRL_RX_START | EU_CTRL_ABORT, EU_CTRL_RX_START | EU_CTRL_ZEROIZE,
                             EU_CTRL_TX_START | EU_CTRL_ABORT, EU_CTRL_TX_START | EU_CTRL_RX_START | EU_CTRL_ZEROIZE};
  for (uint32_t bits : writes) {
    bench.settle(4);
    bench.write(EU_REG_CTRL, bits);
    bench.idle(2);
    const uint32_t status = read_value(bench, EU_REG_STATUS);
    if (status & (EU_STATUS_RX_BUSY | EU_STATUS_TX_BUSY)) bench.fail("CTRL 0x%x started a frame", bits);
    bench.idle(6);
    const uint32_t irq = read_value(bench, EU_REG_IRQ_STATUS);
    if (irq & EU_IRQ_ARM_ERROR) bench.fail("CTRL 0x%x set ARM_ERROR", bits);
    bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  }
  return bench.healthy();
}

// Where requests meet: TIMER_LOAD during a scheduled TX
bool case_meet_timer_load_in_tx(uint64_t seed) {
  Lockstep bench(seed, false, "meet_timer_load_in_tx");
  bench.reset(kResetCycles);
  write_frame(bench, 0x0004011F, 16, seed);
  bench.write(EU_REG_TIMER_LO, 0xABCDEF00);
  bench.write(EU_REG_TIMER_HI, 0x7F);
  const TxWindow frame = arm_future(bench, 400, 1);
  bench.write(EU_REG_CTRL, EU_CTRL_TIMER_LOAD);
  bench.idle(6);
  if (!(read_value(bench, EU_REG_IRQ_STATUS) & EU_IRQ_ARM_ERROR)) bench.fail("no ARM_ERROR");
  bench.read(EU_REG_TIMER_LO);
  bench.read(EU_REG_TIMER_HI);
  while (bench.cycle() < frame.last + 10) bench.idle(1);
  if (!(read_value(bench, EU_REG_IRQ_STATUS) & EU_IRQ_TX_DONE)) bench.fail("no TX_DONE");
  bench.read(EU_REG_TX_TS_LO);
  bench.read(EU_REG_TX_TS_HI);
  return bench.healthy();
}

// Where requests meet: reset in the middle of a transfer, then an access in
// the first cycle after reset. The block takes that cycle as the setup cycle,
// so the access completes in its third access cycle.
bool case_meet_reset_in_transfer(uint64_t seed) {
  Lockstep bench(seed, false, "meet_reset_in_transfer");
  bench.reset(kResetCycles);
  for (int phase = 0; phase < 3; ++phase)
    for (int hold = 1; hold <= 3; ++hold)
      for (int chained = 0; chained < 3; ++chained) {
        bench.write(EU_REG_IRQ_ENABLE, 0x0AAA);
        const TlmTransfer lost{true, EU_REG_FRAME_CFG, 0x00050240, 0xF, 0};
        const TlmTransfer next_read{false, EU_REG_FRAME_CFG, 0, 0, 0};
        const TlmTransfer next_write{true, EU_REG_IRQ_ENABLE, 0x1555, 0xF, 0};
        const TlmTransfer* next = chained == 0 ? nullptr : chained == 1 ? &next_read : &next_write;
        const ApbSeen seen = bench.reset_during(lost, phase, hold, next);
        if (next && !seen.done) bench.fail("no answer in the first cycle after reset");
        if (next && seen.waits != kRegisterWaits + 1)
          bench.fail("%d wait states for an access phase in the first cycle after reset", seen.waits);
        bench.read(EU_REG_FRAME_CFG);
        bench.read(EU_REG_IRQ_ENABLE);
      }
  return bench.healthy();
}

// Where requests meet: two commands in one write. RX_START and TX_START go
// together, then TIMER_LOAD with TX_START, where the late check sees the
// loaded counter, then TIMER_LOAD with a refused start.
bool two_commands(uint64_t seed, const char* name, uint32_t rx_window) {
  Lockstep bench(seed, false, name);
  bench.reset(kResetCycles);
  write_frame(bench, 0x0004011F, 16, seed);
  bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  bench.write(EU_REG_RX_WINDOW, rx_window);

  // RX and TX together, each legal
  arm_future(bench, 100, 0, EU_CTRL_RX_START);
  bench.read(EU_REG_STATUS);
  for (int n = 0; n < 40 && bench.model().tx_active(); ++n) bench.idle(64);
  bench.idle(600);
  bench.read(EU_REG_IRQ_STATUS);
  bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);

  // TIMER_LOAD with TX_START: the late check sees the loaded counter
  bench.write(EU_REG_TIMER_LO, 0x00001000);
  bench.write(EU_REG_TIMER_HI, 0x00);
  bench.settle(8);
  bench.write(EU_REG_TX_TIME_LO, 0x00080000);
  bench.write(EU_REG_TX_TIME_HI, 0x00);
  bench.write(EU_REG_CTRL, EU_CTRL_TX_START | EU_CTRL_TIMER_LOAD);
  bench.read(EU_REG_TIMER_LO);
  for (int n = 0; n < 40 && bench.model().tx_active(); ++n) bench.idle(64);
  bench.idle(8);
  bench.read(EU_REG_IRQ_STATUS);
  bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);

  // an illegal pair with TIMER_LOAD: the start is refused and the load done
  bench.write(EU_REG_FRAME_CFG, 0x00040680);
  bench.write(EU_REG_TIMER_HI, 0x12);
  bench.write(EU_REG_CTRL, EU_CTRL_RX_START | EU_CTRL_TIMER_LOAD);
  bench.idle(6);
  bench.read(EU_REG_IRQ_STATUS);
  bench.read(EU_REG_TIMER_LO);
  bench.read(EU_REG_TIMER_HI);
  bench.read(EU_REG_STATUS);
  return bench.healthy();
}


// The RX window closes before the TX starts.
bool case_meet_two_commands(uint64_t seed) { return two_commands(seed, "meet_two_commands", 50); }

// The TX starts while the RX window still searches.
bool case_meet_two_commands_in_search(uint64_t seed) {
  return two_commands(seed, "meet_two_commands_in_search", 500);
}

// Delayed TX at the late boundary, on both chip lanes, across the counter
// wrap, and with TX_LEAD at zero, where an on-time start matches in the cycle
// of the late check itself
bool tx_boundary(uint64_t seed, const char* name, const std::vector<int>& passes) {
  Lockstep bench(seed, false, name);
  bench.reset(kResetCycles);
  write_frame(bench, 0x0004011F, 16, seed);
  bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_TX_DONE | EU_IRQ_TX_LATE);
  for (int pass : passes)
    for (int64_t chips = -3; chips <= 3; ++chips) {
      const bool wrap = pass == 1;
      const bool lead_zero = pass == 2;
      if (wrap) {
        const uint64_t value = (kTimeMask + 1 - 256 * 60) & kTimeMask;
        bench.write(EU_REG_TIMER_LO, uint32_t(value));
        bench.write(EU_REG_TIMER_HI, uint32_t(value >> 32));
        bench.write(EU_REG_CTRL, EU_CTRL_TIMER_LOAD);
      }
      bench.write(EU_REG_TX_LEAD, lead_zero ? 0u : uint32_t(1 + (chips + 3) * 7));
      TlmModel& model = bench.model();
      bench.settle(12);
      const uint64_t check_counter = model.counter() + kLateCheckCycles * 256;
      const uint64_t lead = model.reg(EU_REG_TX_LEAD) & 0xFFFF;
      const uint64_t start = (check_counter + 256 * lead + uint64_t(128 * chips)) & kTimeMask;
      const uint64_t rmarker = (start + 768 + 128 * model.span_chips()) & kTimeMask;
      bench.write(EU_REG_TX_TIME_LO, uint32_t(rmarker) | uint32_t(chips & 0x7F));
      bench.write(EU_REG_TX_TIME_HI, uint32_t(rmarker >> 32) & 0xFF);
      bench.write(EU_REG_CTRL, EU_CTRL_TX_START);
      for (int n = 0; n < 40 && bench.model().tx_active(); ++n) bench.idle(64);
      bench.idle(8);
      const uint32_t irq = read_value(bench, EU_REG_IRQ_STATUS);
      const bool late = irq & EU_IRQ_TX_LATE;
      if (late != (chips < 0)) bench.fail("start %lld chips from the boundary: late %d", (long long)chips, int(late));
      bench.read(EU_REG_TX_TS_LO);
      bench.read(EU_REG_TX_TS_HI);
      bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
    }
  return bench.healthy();
}

// Lock loss in a search, in a running TX, in a scheduled TX, and at RX_START
bool case_pll_loss(uint64_t seed) {
  Lockstep bench(seed, false, "pll_loss");
  bench.reset(kResetCycles);
  write_frame(bench, 0x0004011F, 16, seed);
  bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  for (int hold = 1; hold <= 3; ++hold) {
    // search
    bench.write(EU_REG_RX_WINDOW, 0);
    bench.settle(4);
    bench.write(EU_REG_CTRL, EU_CTRL_RX_START);
    bench.idle(30);
    bench.set_pll(false);
    bench.idle(uint64_t(hold));
    bench.set_pll(true);
    bench.idle(8);
    if (!(read_value(bench, EU_REG_IRQ_STATUS) & EU_IRQ_PLL_LOSS)) bench.fail("no PLL_LOSS from a search");
    bench.read(EU_REG_STATUS);
    bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);

    // running and scheduled TX
    for (int running = 0; running < 2; ++running) {
      const TxWindow frame = arm_future(bench, 100, hold & 1);
      if (running)
        while (bench.cycle() < frame.first + 40) bench.idle(1);
      bench.set_pll(false);
      bench.idle(uint64_t(hold));
      bench.set_pll(true);
      bench.idle(4);
      if (bench.top().tx_en) bench.fail("tx_en high after a lock loss");
      while (bench.cycle() < frame.last + 20) bench.idle(1);
      const uint32_t irq = read_value(bench, EU_REG_IRQ_STATUS);
      if ((irq & (EU_IRQ_TX_DONE | EU_IRQ_PLL_LOSS | EU_IRQ_TX_LATE)) != (EU_IRQ_TX_DONE | EU_IRQ_PLL_LOSS))
        bench.fail("TX ended by a lock loss, IRQ_STATUS 0x%04x", irq);
      bench.read(EU_REG_STATUS);
      bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
    }

    // RX_START while the synchronized lock is low
    bench.settle(4);
    bench.set_pll(false);
    bench.idle(3);
    bench.write(EU_REG_CTRL, EU_CTRL_RX_START);
    bench.idle(4);
    bench.set_pll(true);
    bench.idle(4);
    const uint32_t status = read_value(bench, EU_REG_STATUS);
    if (status & EU_STATUS_RX_BUSY) bench.fail("RX_START armed without lock");
    if (!(read_value(bench, EU_REG_IRQ_STATUS) & EU_IRQ_PLL_LOSS)) bench.fail("no PLL_LOSS from RX_START");
    bench.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  }
  return bench.healthy();
}

// Lock lost while the chips of a TX are on the air. The TX ends with PLL_LOSS
// and TX_DONE.
bool case_pll_loss_in_tx(uint64_t seed) {
  Lockstep bench(seed, false, "pll_loss_in_tx");
  bench.reset(kResetCycles);
  write_frame(bench, 0x0004011F, 16, seed);
  bench.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  const TxWindow frame = arm_future(bench, 100, 0);
  while (bench.cycle() < frame.first + 40) bench.idle(1);
  bench.set_pll(false);
  bench.idle(2);
  bench.set_pll(true);
  while (bench.cycle() < frame.last + 20) bench.idle(1);
  const uint32_t irq = read_value(bench, EU_REG_IRQ_STATUS);
  if ((irq & (EU_IRQ_PLL_LOSS | EU_IRQ_TX_DONE)) != (EU_IRQ_PLL_LOSS | EU_IRQ_TX_DONE))
    bench.fail("TX cut short by a lock loss, IRQ_STATUS 0x%04x without PLL_LOSS and TX_DONE", irq);
  return bench.healthy();
}

bool case_tx_boundary(uint64_t seed) { return tx_boundary(seed, "tx_boundary", {0, 1}); }

bool case_tx_lead_zero(uint64_t seed) { return tx_boundary(seed, "tx_lead_zero", {2}); }

// Every register after reset, with the first access in the first cycle
bool case_reset_values(uint64_t seed) {
  Lockstep bench(seed, false, "reset_values");
  bench.reset(kResetCycles);
  for (uint16_t address : mapped_addresses()) bench.read(address);
  for (unsigned w = 0; w < EU_KEY_WORDS; ++w) bench.read(uint16_t(EU_REG_KEY(w)));
  bench.reset(kResetCycles);
  const TlmTransfer lost{false, EU_REG_ID, 0, 0, 0};
  const TlmTransfer first{false, EU_REG_STATUS, 0, 0, 0};
  bench.reset_during(lost, 0, 2, &first);
  bench.read(EU_REG_STATUS);
  bench.read(EU_REG_STATUS);
  return bench.healthy();
}

// AGC_WINDOW_LOG2 changes from 6 to 11 while the receiver is idle, where
// FRONT_CFG is not locked, with the write landing a few cycles before or in
// the cycle of an AGC step. FRONT_STATUS is held against agc_code, and no
// bound checker may fire.
bool case_front_window_change(uint64_t seed) {
  Lockstep bench(seed, false, "front_window_change");
  bench.reset(kResetCycles);
  const uint32_t base = EU_REG_FRONT_CFG_RESET & ~EU_FRONT_CFG_AGC_WINDOW_LOG2_MASK;
  for (int offset = -4; offset <= 0; ++offset) {
    bench.write(EU_REG_FRONT_CFG, base | 6u << EU_FRONT_CFG_AGC_WINDOW_LOG2_SHIFT);

    // find a step, and the next one 64 cycles later
    uint8_t code = bench.top().agc_code;
    uint64_t step = 0;
    for (int n = 0; n < 400 && !step; ++n) {
      bench.idle(1);
      if (bench.top().agc_code != code) step = bench.cycle();
      code = bench.top().agc_code;
    }
    if (!step) return bench.fail("no AGC step");
    const uint64_t access = uint64_t(int64_t(step) + 64 + offset);
    while (bench.cycle() + 1 < access) bench.idle(1);
    bench.write(EU_REG_FRONT_CFG, base | 11u << EU_FRONT_CFG_AGC_WINDOW_LOG2_SHIFT);
    bench.idle(100);
    bench.read(EU_REG_FRONT_STATUS);
  }
  return bench.healthy();
}

// Reset for a single cycle while the receiver searches. The ports and
// registers are held against the model, and no bound checker may fire.
bool case_reset_one_cycle_in_search(uint64_t seed) {
  Lockstep bench(seed, false, "reset_one_cycle_in_search");
  bench.reset(kResetCycles);
  for (int hold = 1; hold <= 3; ++hold) {
    bench.write(EU_REG_RX_WINDOW, 0);
    bench.write(EU_REG_CTRL, EU_CTRL_RX_START);
    bench.idle(20);
    bench.reset(hold);
    bench.idle(30);
    bench.read(EU_REG_STATUS);
  }
  return bench.healthy();
}

// A receiver on the channel model, for the cases that need a frame in the
// air. The model of the block is not used with it.
class Receiver {
 public:
  static constexpr int kCodeLen = 31;
  static constexpr int kDeltaLog2 = 2;

  Receiver(uint64_t seed, int pre_syms)
      : bench_(seed, false, 2000000), channel_(channel_config(), seed * 31 + 7) {
    const CodeBook book(EU_CASES_DIR);
    const Trits code = book.code(kCodeLen);
    const Trits sfd = book.sfd(8);
    frame_ = build_frame(code, 1 << kDeltaLog2, pre_syms, sfd);
    bench_.reset(kResetCycles);
    write(EU_REG_FRAME_CFG, uint32_t(kCodeLen) | kDeltaLog2 << 8 | uint32_t(sfd.size()) << 16);
    write(EU_REG_PRE_LEN, uint32_t(pre_syms));
    write_trits(EU_REG_CODE_BASE, EU_CODE_WORDS, code);
    write_trits(EU_REG_SFD_PATTERN_BASE, EU_SFD_PATTERN_WORDS, sfd);
    // tail clear of the back-search window, and the largest threshold
    write(EU_REG_FP_PRE_TAIL, uint32_t((taps() - 48 + 24) % taps()) | 5u << 16);
    write(EU_REG_FP_PRE_CFG, (EU_REG_FP_PRE_CFG_RESET & ~EU_FP_PRE_CFG_THRESH_MULT_MASK) | 0xFFu);
  }

  TopBench& bench() { return bench_; }
  ApbDriver& apb() { return bench_.apb(); }
  const eu::Frame& frame() const { return frame_; }
  int taps() const { return 2 * kCodeLen << kDeltaLog2; }
  bool good() const { return good_; }

  void write(uint16_t address, uint32_t data) {
    if (apb().write(address, data).slverr) {
      std::fprintf(stderr, "write 0x%04x refused\n", address);
      good_ = false;
    }
  }

  // The first chip reaches the antenna delay_cycles from now.
  void send(int64_t delay_cycles) {
    channel_.transmit(frame_.chips, 4.0 * double(delay_cycles), frame_.preamble_chips);
    bench_.attach(&channel_, int64_t(bench_.cycle()));
  }

 private:
  static ChannelConfig channel_config() {
    ChannelConfig config;
    config.paths = {{30.0, Complex(1.0, 0.0)}};
    config.amplitude = 6.0;
    config.noise_sigma = 1.0;
    return config;
  }

  void write_trits(uint16_t base, unsigned words, const Trits& trits) {
    for (unsigned w = 0; w < words; ++w) {
      uint32_t word = 0;
      for (unsigned k = 0; k < 16; ++k)
        if (16 * w + k < trits.size()) word |= trit_bits(trits[16 * w + k]) << (2 * k);
      write(uint16_t(base + 4 * w), word);
    }
  }

  TopBench bench_;
  Channel channel_;
  eu::Frame frame_;
  bool good_ = true;
};

// Where requests meet: APB reads of the preamble tap RAM during correlation.
// Taps are read back to back from arm to past CIR_DONE. A read may get
// PSLVERR only before CIR_DONE, then with prdata zero, and at least one read
// must get it. Every other read returns a sign-extended 28-bit word.
bool case_meet_tap_read_correlation(uint64_t seed) {
  Receiver receiver(seed, 32);
  TopBench& bench = receiver.bench();
  ApbDriver& apb = receiver.apb();
  bool good = true;
  receiver.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE);
  const uint32_t low = apb.read(EU_REG_TIMER_LO).data;
  const uint32_t counter = low + 256 * kTimerReadAge;  // the cycle after the read, where the channel starts
  receiver.send(300);
  receiver.write(EU_REG_CTRL, EU_CTRL_RX_START);

  Random random(seed);
  int refused = 0;
  int after_done = 0;
  int reads = 0;
  const uint64_t limit = bench.cycle() + uint64_t(receiver.frame().chips.size()) + 20000;
  while (bench.cycle() < limit && good && bench.healthy()) {
    const bool done = bench.top().irq;
    const uint16_t address =
        uint16_t(EU_TAP_WINDOW_BASE + 8 * random.range(0, receiver.taps() - 1) + 4 * random.bits(1));
    const ApbResult result = apb.read(address);
    const uint32_t status = apb.read(EU_REG_STATUS).data;
    ++reads;
    if (result.timeout) good = false;
    if (result.slverr) {
      ++refused;
      if (result.data) {
        std::fprintf(stderr, "meet_tap_read_correlation: prdata 0x%08x with PSLVERR\n", result.data);
        good = false;
      }
      if (done) {
        std::fprintf(stderr, "meet_tap_read_correlation: PSLVERR after CIR_DONE\n");
        good = false;
      }
    } else if (((result.data >> 27) + 1) & 0x1E) {
      std::fprintf(stderr, "meet_tap_read_correlation: 0x%08x is not a 28-bit tap\n", result.data);
      good = false;
    }
    if (result.waits < 2) {
      std::fprintf(stderr, "meet_tap_read_correlation: %d wait states\n", result.waits);
      good = false;
    }
    if (done && !(status & EU_STATUS_CIR_BUSY) && ++after_done > 50) break;
  }
  std::fprintf(stderr, "meet_tap_read_correlation: %d reads, %d refused, %d after CIR_DONE, cycle %llu\n", reads,
               refused, after_done, (unsigned long long)bench.cycle());
  if (!after_done) {
    std::fprintf(stderr, "meet_tap_read_correlation: no CIR_DONE\n");
    good = false;
  }
  if (!refused) {
    std::fprintf(stderr, "meet_tap_read_correlation: no tap read refused in %d reads\n", reads);
    good = false;
  }

  // RESULT CLASSES
  // The CIR figures are not predicted. The first path must be found inside
  // the symbol, the peak power must reach the first-path power and the
  // noise, and RX_TS must lie within a sample of the path's RMARKER.
  const uint32_t pre_fp = apb.read(EU_REG_PRE_FP).data;
  const uint32_t fp_power = apb.read(EU_REG_PRE_FP_POWER).data;
  const uint32_t peak_power = apb.read(EU_REG_PRE_PEAK_POWER).data;
  const uint32_t noise = apb.read(EU_REG_PRE_NOISE).data;
  const uint32_t rx_ts = apb.read(EU_REG_RX_TS_LO).data;
  const uint32_t samples = uint32_t(receiver.taps());
  const bool found = pre_fp >> 31;
  const uint32_t first_path = pre_fp & 0xFFFF;
  const uint32_t peak = pre_fp >> 16 & 0x3FF;
  const double truth = double(counter) + 64.0 * (4.0 * 300 + 30.0 + 2.0 * double(receiver.frame().rmarker_chip));
  const double error = double(int32_t(rx_ts - uint32_t(int64_t(truth))));
  std::fprintf(stderr, "meet_tap_read_correlation: PRE_FP 0x%08x powers %u %u %u, RX_TS error %.0f units\n", pre_fp,
               fp_power, peak_power, noise, error);
  if (!found || first_path >= 64 * samples || peak >= samples || peak_power < fp_power || peak_power <= noise ||
      std::abs(error) > 64) {
    std::fprintf(stderr, "meet_tap_read_correlation: results out of class\n");
    good = false;
  }
  return good && receiver.good() && bench.healthy();
}

// Where requests meet: a TX armed during RX whose start falls inside a
// received frame is refused with TX_LATE and TX_DONE, nothing leaves, and the
// frame completes with RX_DONE.
bool case_meet_tx_in_rx_frame(uint64_t seed) {
  constexpr int kPreSyms = 64;
  Receiver receiver(seed, kPreSyms);
  TopBench& bench = receiver.bench();
  ApbDriver& apb = receiver.apb();
  bool good = true;

  // counter of the current cycle, from a TIMER_LO read
  const uint32_t low = apb.read(EU_REG_TIMER_LO).data;
  const uint64_t read_cycle = bench.cycle() - kTimerReadAge;
  const uint32_t high = apb.read(EU_REG_TIMER_HI).data;
  const uint64_t counter = ((uint64_t(high & 0xFF) << 32 | low) + 256 * (bench.cycle() - read_cycle)) & kTimeMask;

  // The TX starts about 40 symbols into the preamble, well after detection.
  const uint64_t symbol_cycles = uint64_t(receiver.frame().symbol_chips / 2);
  const uint64_t start_cycles = 300 + 40 * symbol_cycles;
  const uint64_t rmarker = (counter + 256 * start_cycles + 128 * receiver.frame().rmarker_chip) & kTimeMask;
  receiver.write(EU_REG_TX_TIME_LO, uint32_t(rmarker));
  receiver.write(EU_REG_TX_TIME_HI, uint32_t(rmarker >> 32) & 0xFF);
  receiver.write(EU_REG_IRQ_ENABLE, EU_IRQ_RX_DONE);
  receiver.send(300 - 6);
  receiver.write(EU_REG_CTRL, EU_CTRL_RX_START);
  receiver.write(EU_REG_CTRL, EU_CTRL_TX_START);
  bench.tx().clear();

  const uint64_t limit = bench.cycle() + uint64_t(receiver.frame().chips.size()) + 20000;
  while (bench.cycle() < limit && !bench.top().irq && bench.healthy()) bench.tick();
  bench.run(20);
  const uint32_t irq = apb.read(EU_REG_IRQ_STATUS).data;
  const uint32_t status = apb.read(EU_REG_STATUS).data;
  std::fprintf(stderr, "meet_tx_in_rx_frame: IRQ_STATUS 0x%04x STATUS 0x%04x\n", irq, status);
  if (!(irq & EU_IRQ_DETECT)) {
    std::fprintf(stderr, "meet_tx_in_rx_frame: no detection\n");
    good = false;
  }
  if ((irq & (EU_IRQ_TX_LATE | EU_IRQ_TX_DONE)) != (EU_IRQ_TX_LATE | EU_IRQ_TX_DONE)) {
    std::fprintf(stderr, "meet_tx_in_rx_frame: TX inside the frame not refused as late\n");
    good = false;
  }
  if (!(irq & EU_IRQ_RX_DONE)) {
    std::fprintf(stderr, "meet_tx_in_rx_frame: no RX_DONE\n");
    good = false;
  }
  if (!bench.tx().empty()) {
    std::fprintf(stderr, "meet_tx_in_rx_frame: tx_en high in %zu cycles\n", bench.tx().size());
    good = false;
  }
  if (status & EU_STATUS_TX_BUSY) {
    std::fprintf(stderr, "meet_tx_in_rx_frame: TX_BUSY after the refusal\n");
    good = false;
  }
  return good && receiver.good() && bench.healthy();
}

// ROUND ON THE IDLE CHANNEL
// An initiator round where no Response arrives: the Poll and the Final leave
// with their STS counter blocks, every slot window times out and each slot
// gets a MISSED record. The aborted variants, and a responder whose Poll
// window closes empty, end with their END code and push nothing. These run
// on the bench alone, because the lockstep model does not follow a round.

enum class RoundEnd { done, command_abort, ctrl_abort, pll_loss, poll_late, no_poll };

struct RoundSetup {
  uint32_t slots = 1;
  bool sts = false;
  uint64_t round_time = 0;
  uint32_t resp_offset = 0;
  uint32_t slot_spacing = 0;
  uint32_t final_offset = 0;
  std::array<uint32_t, 4> counter{};
  std::array<uint32_t, 4> key{};
  StsFormat layout;
};

std::array<uint32_t, 4> add_blocks(std::array<uint32_t, 4> counter, uint64_t blocks) {
  uint64_t carry = blocks;
  for (auto& word : counter) {
    const uint64_t sum = uint64_t(word) + (carry & 0xFFFFFFFFu);
    word = uint32_t(sum);
    carry = (carry >> 32) + (sum >> 32);
  }
  return counter;
}

// chips of one transmit burst, trailing zeros dropped
std::vector<int8_t> burst_chips(const std::vector<TxCycle>& cycles, size_t first, size_t last) {
  std::vector<int8_t> chips;
  for (size_t n = first; n < last; ++n)
    for (int lane = 0; lane < 2; ++lane) {
      const uint32_t bits = cycles[n].chips >> (2 * lane) & 3;
      chips.push_back(int8_t(bits == 1 ? 1 : bits == 3 ? -1 : 0));
    }
  while (!chips.empty() && !chips.back()) chips.pop_back();
  return chips;
}

bool round_case(uint64_t seed, RoundEnd end, const char* name) {
  TopBench bench(seed, false, 4000000);
  bench.watchdog().arm(4000000, name);
  Random random(seed * 31 + uint64_t(end));
  ApbDriver& apb = bench.apb();
  bool good = true;
  auto fail = [&](const char* format, auto... values) {
    std::fprintf(stderr, "%s: cycle %llu: ", name, (unsigned long long)bench.cycle());
    std::fprintf(stderr, format, values...);
    std::fprintf(stderr, "\n");
    good = false;
  };
  bench.top().adc_valid = 1;
  bench.reset(kResetCycles);
  bench.run(4);

  // FRAME AND STS
  RoundSetup setup;
  setup.slots = uint32_t(random.range(1, 4));
  setup.sts = random.chance(0.7);
  apb.write(EU_REG_FRAME_CFG, 0x0004011F);
  apb.write(EU_REG_PRE_LEN, 16);
  for (unsigned w = 0; w < EU_CODE_WORDS; ++w) apb.write(uint16_t(EU_REG_CODE(w)), random.bits(32));
  for (unsigned w = 0; w < EU_SFD_PATTERN_WORDS; ++w) apb.write(uint16_t(EU_REG_SFD_PATTERN(w)), random.bits(32));
  apb.write(EU_REG_RX_WINDOW, 600);
  if (setup.sts) {
    setup.layout.segs = int(random.range(1, 2));
    setup.layout.spacing8 = random.chance(0.5);
    setup.layout.seg_kchips = 1;
    setup.layout.gap0 = 256;
    setup.layout.gap = 256;
    apb.write(EU_REG_STS_CFG, setup.layout.cfg_word());
    apb.write(EU_REG_STS_GAP, setup.layout.gap_word());
    for (unsigned w = 0; w < 4; ++w) {
      setup.key[w] = random.bits(32);
      setup.counter[w] = random.chance(0.2) ? 0xFFFFFFFFu : random.bits(32);
      apb.write(uint16_t(EU_REG_KEY(w)), setup.key[w]);
      apb.write(uint16_t(EU_REG_STS_CTR(w)), setup.counter[w]);
    }
  }

  // SCHEDULE
  const uint32_t round_number = random.bits(8);
  apb.write(EU_REG_ROUND_NUM, round_number);
  const uint32_t own_slot = uint32_t(random.range(0, setup.slots - 1));
  if (end == RoundEnd::no_poll)
    apb.write(EU_REG_ROUND_CFG, (setup.slots - 1) | EU_ROUND_CFG_RESPONDER | own_slot << EU_ROUND_CFG_OWN_SLOT_SHIFT);
  else
    apb.write(EU_REG_ROUND_CFG, setup.slots - 1);
  const uint64_t now = uint64_t(apb.read(EU_REG_TIMER_LO).data) | uint64_t(apb.read(EU_REG_TIMER_HI).data) << 32;
  const uint64_t lead = end == RoundEnd::poll_late ? 200 : 4000;
  setup.round_time = (now + 256 * lead + uint64_t(random.bits(8)) * 128) & kTimeMask;
  setup.resp_offset = 256 * 3000;
  setup.slot_spacing = 256 * 2000;
  setup.final_offset = setup.resp_offset + setup.slots * setup.slot_spacing + 256 * 1000;
  apb.write(EU_REG_ROUND_TIME_LO, uint32_t(setup.round_time));
  apb.write(EU_REG_ROUND_TIME_HI, uint32_t(setup.round_time >> 32) & 0xFF);
  apb.write(EU_REG_RESP_OFFSET, setup.resp_offset);
  apb.write(EU_REG_SLOT_SPACING, setup.slot_spacing);
  apb.write(EU_REG_FINAL_OFFSET, setup.final_offset);
  apb.write(EU_REG_RX_LEAD, 256 * 500);
  apb.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  bench.tx().clear();
  apb.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_START);
  const uint64_t start = bench.cycle();
  if (!(apb.read(EU_REG_ROUND_STATUS).data & EU_ROUND_STATUS_ACTIVE)) fail("round not active after START");
  if (apb.read(EU_REG_IRQ_STATUS).data & EU_IRQ_ARM_ERROR) fail("START refused");

  // LOCK IN A ROUND
  if (end == RoundEnd::done) {
    static const uint16_t locked[] = {
        EU_REG_FRAME_CFG,     EU_REG_TX_LEAD,     EU_REG_CODE(0),      EU_REG_SFD_PATTERN(0),
        EU_REG_ROUND_CFG,     EU_REG_ROUND_NUM,   EU_REG_ROUND_TIME_LO, EU_REG_RESP_OFFSET,
        EU_REG_SLOT_SPACING,  EU_REG_FINAL_OFFSET, EU_REG_RX_LEAD};
    for (uint16_t address : locked)
      if (!apb.write(address, random.bits(32)).slverr) fail("write 0x%04x in a round accepted", address);
    if (apb.write(EU_REG_REMOTE_R_LO, random.bits(32)).slverr) fail("REMOTE_R_LO locked in a round");
    if (!(apb.read(EU_REG_STATUS).data & EU_STATUS_LOCKED)) fail("STATUS.LOCKED clear in a round");
    static const uint32_t refused[] = {EU_CTRL_RX_START, EU_CTRL_TX_START, EU_CTRL_TIMER_LOAD};
    for (uint32_t bits : refused) {
      apb.write(EU_REG_CTRL, bits);
      bench.run(4);
      if (!(apb.read(EU_REG_IRQ_STATUS).data & EU_IRQ_ARM_ERROR)) fail("CTRL 0x%x accepted in a round", bits);
      apb.write(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);
    }
  }

  // ABORTS
  const uint64_t abort_cycle = start + 2000 + uint64_t(random.range(0, 6000));
  if (end == RoundEnd::command_abort || end == RoundEnd::ctrl_abort || end == RoundEnd::pll_loss) {
    bench.run(abort_cycle - bench.cycle());
    if (end == RoundEnd::command_abort) apb.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_ABORT);
    if (end == RoundEnd::ctrl_abort) apb.write(EU_REG_CTRL, random.chance(0.5) ? EU_CTRL_ABORT : EU_CTRL_ZEROIZE);
    if (end == RoundEnd::pll_loss) {
      bench.top().pll_lock = 0;
      bench.run(8);
      bench.top().pll_lock = 1;
    }
  }

  // WAIT FOR THE END
  uint32_t status = 0;
  for (int n = 0; n < 4000; ++n) {
    status = apb.read(EU_REG_ROUND_STATUS).data;
    if (!(status & EU_ROUND_STATUS_ACTIVE)) break;
    bench.run(20);
  }
  bench.run(20);
  status = apb.read(EU_REG_ROUND_STATUS).data;
  if (status & EU_ROUND_STATUS_ACTIVE) {
    fail("round still active, ROUND_STATUS 0x%08x", status);
    return false;
  }

  // ROUND STATUS
  static const uint32_t codes[] = {EU_ROUND_END_DONE, EU_ROUND_END_CMD_ABORT, EU_ROUND_END_CTRL_ABORT,
                                   EU_ROUND_END_PLL_LOSS, EU_ROUND_END_POLL_LATE, EU_ROUND_END_NO_POLL};
  const uint32_t expected_end = codes[int(end)];
  const uint32_t seen_end = (status & EU_ROUND_STATUS_END_MASK) >> EU_ROUND_STATUS_END_SHIFT;
  if (seen_end != expected_end) fail("END %u, expected %u (ROUND_STATUS 0x%08x)", seen_end, expected_end, status);
  if ((status & EU_ROUND_STATUS_ROUND_MASK) >> EU_ROUND_STATUS_ROUND_SHIFT != round_number)
    fail("ROUND_STATUS 0x%08x, round 0x%02x", status, round_number);
  const uint32_t all_missed = (1u << setup.slots) - 1;
  if (end == RoundEnd::done && (status & EU_ROUND_STATUS_MISSED_MASK) >> EU_ROUND_STATUS_MISSED_SHIFT != all_missed)
    fail("MISSED in ROUND_STATUS 0x%08x, expected 0x%02x", status, all_missed);
  const uint32_t next_number = apb.read(EU_REG_ROUND_NUM).data;
  if (next_number != ((round_number + 1) & 0xFF))
    fail("ROUND_NUM 0x%02x after round 0x%02x", next_number, round_number);

  // STS COUNTER BLOCK
  const uint64_t blocks = setup.sts ? setup.layout.blocks() : 0;
  const std::array<uint32_t, 4> moved = add_blocks(setup.counter, blocks * (setup.slots + 2));
  for (unsigned w = 0; w < 4; ++w) {
    const uint32_t word = apb.read(uint16_t(EU_REG_STS_CTR(w))).data;
    if (word != moved[w]) fail("STS_CTR%u 0x%08x, expected 0x%08x", w, word, moved[w]);
  }

  // INTERRUPTS
  const uint32_t irq = apb.read(EU_REG_IRQ_STATUS).data;
  if (!(irq & EU_IRQ_ROUND_DONE)) fail("no ROUND_DONE, IRQ_STATUS 0x%04x", irq);
  if (bool(irq & EU_IRQ_RECORD) != (end == RoundEnd::done)) fail("RECORD in IRQ_STATUS 0x%04x", irq);
  if (end == RoundEnd::done && !(irq & EU_IRQ_RX_TIMEOUT)) fail("no RX_TIMEOUT, IRQ_STATUS 0x%04x", irq);
  if (end == RoundEnd::poll_late && !(irq & EU_IRQ_TX_LATE)) fail("no TX_LATE, IRQ_STATUS 0x%04x", irq);
  if (end == RoundEnd::no_poll && !(irq & EU_IRQ_RX_TIMEOUT)) fail("no RX_TIMEOUT, IRQ_STATUS 0x%04x", irq);
  if (!bench.top().irq) fail("irq low with every enable set");
  if (apb.read(EU_REG_STICKY).data) fail("STICKY set");

  // RECORDS
  const uint32_t level = apb.read(EU_REG_FIFO_LEVEL).data;
  const uint32_t expected_level = end == RoundEnd::done ? 8 * setup.slots : 0;
  if (level != expected_level) fail("FIFO_LEVEL %u, expected %u", level, expected_level);
  for (uint32_t slot = 0; slot < level / 8; ++slot) {
    const uint32_t header = slot | 1u << 5 | round_number << 8 | 8u << 28;
    for (int word = 0; word < 8; ++word) {
      const ApbResult read = apb.read(EU_REG_FIFO_DATA);
      const uint32_t expected = word ? 0 : header;
      if (read.slverr || read.data != expected)
        fail("record %u word %d: 0x%08x%s, expected 0x%08x", slot, word, read.data, read.slverr ? " PSLVERR" : "",
             expected);
    }
  }
  if (!apb.read(EU_REG_FIFO_DATA).slverr) fail("pop of the empty FIFO accepted");

  // TRANSMIT BURSTS
  std::vector<std::pair<size_t, size_t>> bursts;
  const std::vector<TxCycle>& cycles = bench.tx();
  for (size_t n = 0; n < cycles.size(); ++n) {
    if (n == 0 || cycles[n].cycle != cycles[n - 1].cycle + 1) bursts.push_back({n, n});
    bursts.back().second = n + 1;
  }
  const bool silent = end == RoundEnd::poll_late || end == RoundEnd::no_poll;
  const size_t expected_bursts = end == RoundEnd::done ? 2 : silent ? 0 : bursts.size();
  if (bursts.size() != expected_bursts || bursts.size() > 2) {
    fail("%zu transmit bursts, expected %zu", bursts.size(), expected_bursts);
  } else if (end == RoundEnd::done) {
    const uint64_t spacing = cycles[bursts[1].first].cycle - cycles[bursts[0].first].cycle;
    if (spacing != setup.final_offset / 256)
      fail("Final %llu cycles after the Poll, expected %u", (unsigned long long)spacing, setup.final_offset / 256);
    for (int frame = 0; frame < 2 && setup.sts; ++frame) {
      StsSecret secret;
      secret.key = setup.key;
      secret.counter = add_blocks(setup.counter, frame ? blocks * (setup.slots + 1) : 0);
      Trits sts = sts_chips(setup.layout, sts_polarities(secret, setup.layout.pulses()));
      while (!sts.empty() && !sts.back()) sts.pop_back();
      const std::vector<int8_t> chips = burst_chips(cycles, bursts[size_t(frame)].first, bursts[size_t(frame)].second);
      if (chips.size() < sts.size() || !std::equal(sts.begin(), sts.end(), chips.end() - long(sts.size())))
        fail("%s STS not from counter block %llu", frame ? "Final" : "Poll",
             (unsigned long long)(frame ? blocks * (setup.slots + 1) : 0));
    }
  }
  std::fprintf(stderr, "%s: %u slots, %llu STS blocks per frame, END %u, %u FIFO words, %zu transmit bursts\n", name,
               setup.slots, (unsigned long long)blocks, seen_end, level, bursts.size());
  return good && bench.healthy();
}

bool case_round_idle_done(uint64_t seed) { return round_case(seed, RoundEnd::done, "round_idle_done"); }
bool case_round_idle_command_abort(uint64_t seed) {
  return round_case(seed, RoundEnd::command_abort, "round_idle_command_abort");
}
bool case_round_idle_ctrl_abort(uint64_t seed) {
  return round_case(seed, RoundEnd::ctrl_abort, "round_idle_ctrl_abort");
}
bool case_round_idle_pll_loss(uint64_t seed) { return round_case(seed, RoundEnd::pll_loss, "round_idle_pll_loss"); }
bool case_round_idle_poll_late(uint64_t seed) { return round_case(seed, RoundEnd::poll_late, "round_idle_poll_late"); }
bool case_round_idle_no_poll(uint64_t seed) { return round_case(seed, RoundEnd::no_poll, "round_idle_no_poll"); }

// IDLE ROUNDS
// Initiator rounds on an idle channel, where every Response is missed.
void configure_idle_rounds(ApbDriver& apb) {
  apb.write(EU_REG_FRAME_CFG, 0x0004011F);
  apb.write(EU_REG_PRE_LEN, 16);
  apb.write(EU_REG_RX_WINDOW, 300);
  apb.write(EU_REG_RESP_OFFSET, 256 * 3000);
  apb.write(EU_REG_SLOT_SPACING, 256 * 1000);
  apb.write(EU_REG_RX_LEAD, 256 * 200);
}

void start_idle_round(ApbDriver& apb) {
  const uint64_t now = uint64_t(apb.read(EU_REG_TIMER_LO).data) | uint64_t(apb.read(EU_REG_TIMER_HI).data) << 32;
  const uint64_t round_time = (now + 256 * 4000) & kTimeMask;
  apb.write(EU_REG_ROUND_TIME_LO, uint32_t(round_time));
  apb.write(EU_REG_ROUND_TIME_HI, uint32_t(round_time >> 32) & 0xFF);
  apb.write(EU_REG_ROUND_CMD, EU_ROUND_CMD_START);
}

// ROUND_STATUS once the round has ended, or after 80,000 cycles
uint32_t wait_round_end(TopBench& bench, ApbDriver& apb) {
  uint32_t status = EU_ROUND_STATUS_ACTIVE;
  for (int n = 0; n < 4000 && (status & EU_ROUND_STATUS_ACTIVE); ++n) {
    bench.run(20);
    status = apb.read(EU_REG_ROUND_STATUS).data;
  }
  return status;
}

// Three idle rounds without a pop: two of eight slots fill the FIFO, and the
// record of the third finds no room, so it is dropped with FIFO_OVF.
bool case_round_fifo_overflow(uint64_t seed) {
  const char* name = "round_fifo_overflow";
  TopBench bench(seed, false, 4000000);
  bench.watchdog().arm(4000000, name);
  Random random(seed * 37 + 5);
  ApbDriver& apb = bench.apb();
  bool good = true;
  auto fail = [&](const char* format, auto... values) {
    std::fprintf(stderr, "%s: cycle %llu: ", name, (unsigned long long)bench.cycle());
    std::fprintf(stderr, format, values...);
    std::fprintf(stderr, "\n");
    good = false;
  };
  bench.top().adc_valid = 1;
  bench.reset(kResetCycles);
  bench.run(4);

  configure_idle_rounds(apb);
  for (unsigned w = 0; w < EU_CODE_WORDS; ++w) apb.write(uint16_t(EU_REG_CODE(w)), random.bits(32));
  const uint32_t first_round = random.bits(8);
  apb.write(EU_REG_ROUND_NUM, first_round);

  static const uint32_t slots[] = {8, 8, 1};
  for (uint32_t slot_count : slots) {
    apb.write(EU_REG_ROUND_CFG, slot_count - 1);
    apb.write(EU_REG_FINAL_OFFSET, 256 * 3000 + slot_count * 256 * 1000 + 256 * 1000);
    start_idle_round(apb);
    const uint32_t status = wait_round_end(bench, apb);
    const uint32_t end = (status & EU_ROUND_STATUS_END_MASK) >> EU_ROUND_STATUS_END_SHIFT;
    if (end != EU_ROUND_END_DONE) fail("round of %u slots: ROUND_STATUS 0x%08x", slot_count, status);
  }

  const uint32_t level = apb.read(EU_REG_FIFO_LEVEL).data;
  const uint32_t sticky = apb.read(EU_REG_STICKY).data;
  if (level != 128) fail("FIFO_LEVEL %u, expected 128", level);
  if (sticky != EU_STICKY_FIFO_OVF) fail("STICKY 0x%02x, expected FIFO_OVF alone", sticky);
  if (apb.read(EU_REG_ROUND_NUM).data != ((first_round + 3) & 0xFF)) fail("ROUND_NUM not moved by three");
  for (uint32_t record = 0; record < 16; ++record) {
    const uint32_t header = (record % 8) | 1u << 5 | ((first_round + record / 8) & 0xFF) << 8 | 8u << 28;
    const ApbResult read = apb.read(EU_REG_FIFO_DATA);
    if (read.slverr || read.data != header)
      fail("record %u header 0x%08x, expected 0x%08x", record, read.data, header);
    for (int word = 1; word < 8; ++word) apb.read(EU_REG_FIFO_DATA);
  }
  if (!apb.read(EU_REG_FIFO_DATA).slverr) fail("a word left after the 16 records");
  apb.write(EU_REG_STICKY, EU_STICKY_FIFO_OVF);
  if (apb.read(EU_REG_STICKY).data) fail("FIFO_OVF not cleared");
  std::fprintf(stderr, "%s: FIFO_LEVEL %u, STICKY 0x%02x after three rounds\n", name, level, sticky);
  return good && bench.healthy();
}

// Two idle rounds of three slots fill the FIFO with six MISSED records. Each
// read of FIFO_DATA pops exactly one word, whether the reads come back to
// back, with idle cycles between them or between FIFO_LEVEL reads, so the
// level falls by one per pop and every eighth word is a header.
bool case_fifo_pop_once(uint64_t seed) {
  const char* name = "fifo_pop_once";
  TopBench bench(seed, false, 4000000);
  bench.watchdog().arm(4000000, name);
  Random random(seed * 41 + 3);
  ApbDriver& apb = bench.apb();
  bool good = true;
  auto fail = [&](const char* format, auto... values) {
    std::fprintf(stderr, "%s: cycle %llu: ", name, (unsigned long long)bench.cycle());
    std::fprintf(stderr, format, values...);
    std::fprintf(stderr, "\n");
    good = false;
  };
  bench.top().adc_valid = 1;
  bench.reset(kResetCycles);
  bench.run(4);

  configure_idle_rounds(apb);
  apb.write(EU_REG_ROUND_CFG, 2);
  apb.write(EU_REG_FINAL_OFFSET, 256 * 7000);
  const uint32_t first_round = random.bits(8);
  apb.write(EU_REG_ROUND_NUM, first_round);
  for (int round = 0; round < 2; ++round) {
    start_idle_round(apb);
    // The round locks the next transfer.
    if (!apb.write(EU_REG_ROUND_CFG, 2).slverr) fail("ROUND_CFG accepted right after START");
    const uint32_t status = wait_round_end(bench, apb);
    if ((status & EU_ROUND_STATUS_END_MASK) >> EU_ROUND_STATUS_END_SHIFT != EU_ROUND_END_DONE)
      fail("round %d: ROUND_STATUS 0x%08x", round, status);
  }

  constexpr uint32_t kWords = 2 * 3 * 8;
  uint32_t level = apb.read(EU_REG_FIFO_LEVEL).data;
  if (level != kWords) fail("FIFO_LEVEL %u, expected %u", level, kWords);
  for (uint32_t word = 0; word < kWords && good; ++word) {
    const int pattern = int(word % 4);  // back to back, idle gap, level between, level and gap
    if (pattern == 1 || pattern == 3) bench.run(uint64_t(random.range(1, 5)));
    const ApbResult pop = apb.read(EU_REG_FIFO_DATA);
    const uint32_t record = word / 8;
    const uint32_t header = (record % 3) | 1u << 5 | ((first_round + record / 3) & 0xFF) << 8 | 8u << 28;
    const uint32_t expected = word % 8 ? 0 : header;
    if (pop.slverr || pop.data != expected)
      fail("word %u: 0x%08x%s, expected 0x%08x", word, pop.data, pop.slverr ? " PSLVERR" : "", expected);
    if (pattern >= 2) {
      level = apb.read(EU_REG_FIFO_LEVEL).data;
      if (level != kWords - word - 1) fail("FIFO_LEVEL %u after %u pops", level, word + 1);
    }
  }
  const ApbResult empty = apb.read(EU_REG_FIFO_DATA);
  if (!empty.slverr || empty.data) fail("pop of the empty FIFO: 0x%08x PSLVERR %d", empty.data, int(empty.slverr));
  if (apb.read(EU_REG_FIFO_LEVEL).data) fail("FIFO_LEVEL not zero after the empty pop");
  std::fprintf(stderr, "%s: %u words popped\n", name, kWords);
  return good && bench.healthy() && apb.errors() == 0;
}

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

std::vector<Case> build_cases() {
  return {
      {"reset_values", case_reset_values},
      {"random_registers", case_random_registers},
      {"random_transmit", case_random_transmit},
      {"random_receive", case_random_receive},
      {"random_mixed", case_random_mixed},
      {"random_pll", case_random_pll},
      {"random_initial_state", case_random_initial_state},
      {"tx_boundary", case_tx_boundary},
      {"tx_lead_zero", case_tx_lead_zero},
      {"pll_loss", case_pll_loss},
      {"pll_loss_in_tx", case_pll_loss_in_tx},
      {"meet_config_write_in_frame", case_meet_config_write_in_frame},
      {"meet_zeroize_in_sts", case_meet_zeroize_in_sts},
      {"meet_tx_arm_in_rx", case_meet_tx_arm_in_rx},
      {"meet_fifo_range", case_meet_fifo_range},
      {"round_start_refused", case_round_start_refused},
      {"round_idle_done", case_round_idle_done},
      {"round_idle_command_abort", case_round_idle_command_abort},
      {"round_idle_ctrl_abort", case_round_idle_ctrl_abort},
      {"round_idle_pll_loss", case_round_idle_pll_loss},
      {"round_idle_poll_late", case_round_idle_poll_late},
      {"round_idle_no_poll", case_round_idle_no_poll},
      {"round_fifo_overflow", case_round_fifo_overflow},
      {"meet_event_and_clear", case_meet_event_and_clear},
      {"meet_start_with_abort", case_meet_start_with_abort},
      {"meet_timer_load_in_tx", case_meet_timer_load_in_tx},
      {"meet_reset_in_transfer", case_meet_reset_in_transfer},
      {"meet_two_commands", case_meet_two_commands},
      {"meet_two_commands_in_search", case_meet_two_commands_in_search},
      {"meet_tap_read_correlation", case_meet_tap_read_correlation},
      {"meet_tx_in_rx_frame", case_meet_tx_in_rx_frame},
      {"front_window_change", case_front_window_change},
      {"reset_one_cycle_in_search", case_reset_one_cycle_in_search},
      {"apb_unit_ranges", case_apb_unit_ranges},
      {"apb_first_cycle", case_apb_first_cycle},
      {"apb_lock_at_start", case_apb_lock_at_start},
      {"apb_lock_at_end", case_apb_lock_at_end},
      {"fifo_pop_once", case_fifo_pop_once},
  };
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc)
      seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc)
      only = argv[++n];
    else if (argv[n][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[n]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);

  int failures = 0;
  int ran = 0;
  for (const Case& entry : build_cases()) {
    if (!only.empty() && only != entry.name) continue;
    ++ran;
    bool good = false;
    try {
      good = entry.run(seed);
    } catch (const std::exception& error) {
      std::fprintf(stderr, "%s: %s\n", entry.name.c_str(), error.what());
    }
    std::printf("%s tlm.%s seed=%" PRIu64 "\n", good ? "PASS" : "FAIL", entry.name.c_str(), seed);
    std::fflush(stdout);
    failures += !good;
  }
  if (ran == 0) {
    std::printf("FAIL tlm: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}

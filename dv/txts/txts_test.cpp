#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "txts_bench.h"

using namespace eu;

namespace {

constexpr uint64_t kWatchdogCycles = 400000;
constexpr uint32_t kTxIrqs = EU_IRQ_TX_DONE | EU_IRQ_TX_LATE;
constexpr int kSyncCycles = 2;

// SCHEDULING

TxFrameConfig random_frame(Random& random, int code_len, int delta_log2, int pre_syms, int sfd_len) {
  TxFrameConfig config;
  config.code = random_trits(random, code_len, 0.1);
  config.delta_log2 = delta_log2;
  config.pre_syms = pre_syms;
  config.sfd = random_trits(random, sfd_len, 0.3);
  config.tx_ant_dly = uint32_t(random.bits(16));
  config.tx_lead = 64;
  return config;
}

// Place the first chip lead_cycles past the current counter, on the lane
// asked for, and fill the ignored bits 6:0 of TX_TIME with noise.
void place_frame(TsBench& ts, TxFrameConfig& config, int64_t lead_cycles, int lane) {
  const TxSchedule span = tx_schedule(config);
  ts.read_counter();
  const uint64_t now = ts.counter_at(ts.cycle());
  const uint64_t first = ts_wrap((now & kCycleTimeMask) + kUnitsPerCycle * uint64_t(lead_cycles) +
                                 kUnitsPerChip * uint64_t(lane));
  const uint64_t rmarker = ts_wrap(first + kUnitsPerChip * span.span_chips);
  config.tx_time = rmarker | ts.random().bits(7);
}

struct TxOutcome {
  bool finished = false;
  uint32_t irq_status = 0;
  uint64_t event_cycle = 0;  // first cycle with irq high
  uint64_t arm_cycle = 0;    // command pulse cycle
  uint64_t tx_ts = 0;
};

// Arm with the frame already in the registers and wait for TX_DONE or TX_LATE.
TxOutcome arm_and_wait(TsBench& ts, uint64_t limit) {
  TxOutcome outcome;
  ts.write(EU_REG_IRQ_ENABLE, kTxIrqs);
  ts.clear_irq();
  ts.bench().tx().clear();
  outcome.arm_cycle = ts.command(EU_CTRL_TX_START);
  outcome.finished = ts.run_until([&] { return ts.top().irq != 0; }, limit);
  outcome.event_cycle = ts.cycle();
  ts.run(8);
  outcome.irq_status = ts.irq_status();
  outcome.tx_ts = ts.read_ts(EU_REG_TX_TS_LO);
  return outcome;
}

// Compare the captured port cycles with the model, cycle for cycle. A frame
// cut short may end up to slack cycles before limit_cycles.
bool check_chips(TsBench& ts, const TxFrameConfig& config, size_t limit_cycles = SIZE_MAX,
                 size_t slack = 0) {
  const std::vector<PortCycle> expected = tx_port_cycles(config);
  const std::vector<TxCycle>& seen = ts.bench().tx();
  const size_t count = std::min(expected.size(), limit_cycles);
  if (seen.size() > count || seen.size() + slack < count)
    return ts.fail("%zu cycles with tx_en, expected %zu (slack %zu)", seen.size(), count, slack);
  for (size_t n = 0; n < seen.size(); ++n) {
    const int64_t cycle = ts.cycle_of(expected[n].counter);
    const int chip0 = chip_value(seen[n].chips);
    const int chip1 = chip_value(seen[n].chips >> 2);
    if (int64_t(seen[n].cycle) != cycle)
      return ts.fail("port cycle %zu: tx_en in cycle %" PRIu64 ", expected %" PRId64
                     " (%+" PRId64 ")",
                     n, seen[n].cycle, cycle, int64_t(seen[n].cycle) - cycle);
    if (chip0 != expected[n].chip[0] || chip1 != expected[n].chip[1] || (seen[n].chips & 0x3) == 0x2 ||
        (seen[n].chips & 0xC) == 0x8)
      return ts.fail("port cycle %zu: chips 0x%x, expected %+d %+d", n, unsigned(seen[n].chips),
                     expected[n].chip[0], expected[n].chip[1]);
  }
  return true;
}

bool check_transmitted(TsBench& ts, const TxFrameConfig& config, const TxOutcome& outcome) {
  const TxSchedule schedule = tx_schedule(config);
  bool good = check_chips(ts, config);
  if (!outcome.finished) good = ts.fail("no TX_DONE");
  if (!(outcome.irq_status & EU_IRQ_TX_DONE)) good = ts.fail("TX_DONE clear");
  if (outcome.irq_status & EU_IRQ_TX_LATE) good = ts.fail("TX_LATE set for a frame in time");
  if (outcome.tx_ts != schedule.tx_ts)
    good = ts.fail("TX_TS 0x%010" PRIx64 ", expected 0x%010" PRIx64, outcome.tx_ts, schedule.tx_ts);
  if (!ts.bench().tx().empty() && outcome.event_cycle <= ts.bench().tx().back().cycle)
    good = ts.fail("TX_DONE in cycle %" PRIu64 " before the last chip in %" PRIu64,
                   outcome.event_cycle, ts.bench().tx().back().cycle);
  if (ts.read(EU_REG_STATUS) & EU_STATUS_TX_BUSY) good = ts.fail("TX_BUSY after TX_DONE");
  return good;
}

bool check_refused(TsBench& ts, const TxOutcome& outcome, uint64_t old_ts, const char* what) {
  bool good = true;
  if (!outcome.finished) good = ts.fail("%s: no event", what);
  if ((outcome.irq_status & kTxIrqs) != kTxIrqs)
    good = ts.fail("%s: IRQ_STATUS 0x%03x, expected TX_LATE and TX_DONE", what, outcome.irq_status);
  if (!ts.bench().tx().empty())
    good = ts.fail("%s: %zu cycles left the port", what, ts.bench().tx().size());
  if (outcome.tx_ts != old_ts) good = ts.fail("%s: TX_TS changed", what);
  if (ts.read(EU_REG_STATUS) & EU_STATUS_TX_BUSY) good = ts.fail("%s: TX_BUSY stays set", what);
  return good;
}

uint64_t frame_limit(const TxFrameConfig& config, int64_t lead_cycles) {
  return uint64_t(lead_cycles) + tx_schedule(config).port_cycles + 2000;
}

// One complete delayed TX with every check, from the current state.
bool clean_tx(TsBench& ts, TxFrameConfig& config, int lane, int64_t lead_cycles = 300) {
  ts.write_frame(config, 1);
  place_frame(ts, config, lead_cycles, lane);
  ts.write_tx_time(config.tx_time);
  const TxOutcome outcome = arm_and_wait(ts, frame_limit(config, lead_cycles));
  return check_transmitted(ts, config, outcome);
}

// CASES

struct PairCase {
  int code_len;
  int delta_log2;
  int pre_syms;
  int sfd_len;
};

bool case_frames(uint64_t seed, const PairCase& pair, int lane) {
  TsBench ts(seed, kWatchdogCycles, "frame");
  ts.reset();
  TxFrameConfig config = random_frame(ts.random(), pair.code_len, pair.delta_log2, pair.pre_syms, pair.sfd_len);
  bool good = clean_tx(ts, config, lane);
  return ts.healthy() && good;
}

bool case_back_to_back(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "back_to_back");
  ts.reset();
  bool good = true;
  for (int n = 0; n < 4 && good; ++n) {
    const int delta_log2 = int(ts.random().range(1, 3));
    const int code_len = int(ts.random().range(15, 512 >> delta_log2 > 128 ? 128 : 512 >> delta_log2));
    TxFrameConfig config = random_frame(ts.random(), code_len, delta_log2, 16, 4 + int(ts.random().range(0, 12)));
    good &= clean_tx(ts, config, int(ts.random().bits(1)), 100 + ts.random().range(0, 64));
  }
  return ts.healthy() && good;
}

bool case_late_past(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "late_past");
  ts.reset();
  ts.run(5000);
  TxFrameConfig config = random_frame(ts.random(), 31, 1, 16, 8);
  ts.write_frame(config, 0);
  place_frame(ts, config, -2000, 1);
  ts.write_tx_time(config.tx_time);
  const TxOutcome outcome = arm_and_wait(ts, 200);
  bool good = check_refused(ts, outcome, 0, "start in the past");
  ts.run(3000);
  if (!ts.bench().tx().empty()) good = ts.fail("frame left after the late flag");
  return ts.healthy() && good;
}

bool case_late_lead(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "late_lead");
  ts.reset();
  TxFrameConfig config = random_frame(ts.random(), 15, 1, 16, 4);
  ts.write_frame(config, 0);
  place_frame(ts, config, config.tx_lead / 2, 0);
  ts.write_tx_time(config.tx_time);
  const TxOutcome outcome = arm_and_wait(ts, 400);
  bool good = check_refused(ts, outcome, 0, "start inside the setup lead");
  ts.run(1000);
  if (!ts.bench().tx().empty()) good = ts.fail("frame left after the late flag");
  return ts.healthy() && good;
}

// Late rule at its edge: margin start - counter - 256 TX_LEAD of 0 and +128
// leaves, -256 and -128 is late. The counter is the one of the third cycle
// after the command pulse.
bool case_late_boundary(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "late_boundary");
  ts.reset();
  bool good = true;
  const int64_t margins[] = {0, -256, 128, -128};
  for (int64_t margin : margins) {
    TxFrameConfig config = random_frame(ts.random(), 15, 1, 16, 4);
    config.tx_lead = 40;
    ts.write_frame(config, 0);
    ts.write(EU_REG_IRQ_ENABLE, kTxIrqs);
    ts.clear_irq();
    ts.bench().tx().clear();
    const uint64_t old_ts = ts.read_ts(EU_REG_TX_TS_LO);
    ts.read_counter();

    // TX_TIME_LO, TX_TIME_HI and CTRL take 2 + kRegisterWaits cycles each,
    // and the pulse comes in the completing cycle of CTRL.
    const uint64_t pulse = ts.cycle() + 3 * (2 + kRegisterWaits) - 1;
    const uint64_t check = ts.counter_at(pulse + kTxLateCheckCycles);
    const uint64_t start = ts_wrap(check + kUnitsPerCycle * config.tx_lead + uint64_t(margin));
    const uint64_t first = ts_wrap(start + kUnitsPerCycle * kTxPortLatency);
    config.tx_time = ts_wrap(first + kUnitsPerChip * tx_schedule(config).span_chips);
    ts.write_tx_time(config.tx_time);
    const uint64_t armed = ts.command(EU_CTRL_TX_START);
    if (armed != pulse) good = ts.fail("pulse cycle %" PRIu64 " not %" PRIu64, armed, pulse);

    const bool late = tx_late(tx_schedule(config), check, config.tx_lead);
    if (late != (margin < 0)) good = ts.fail("model late rule disagrees at margin %" PRId64, margin);
    TxOutcome outcome;
    outcome.finished = ts.run_until([&] { return ts.top().irq != 0; }, frame_limit(config, 100));
    outcome.event_cycle = ts.cycle();
    ts.run(8);
    outcome.irq_status = ts.irq_status();
    outcome.tx_ts = ts.read_ts(EU_REG_TX_TS_LO);
    const std::string what = "margin " + std::to_string(margin);
    if (late) {
      good &= check_refused(ts, outcome, old_ts, what.c_str());
    } else if (!check_transmitted(ts, config, outcome)) {
      good = ts.fail("%s: frame not sent as scheduled", what.c_str());
    }
  }
  return ts.healthy() && good;
}

bool case_timer_load(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "timer_load");
  ts.reset();
  bool good = true;
  const uint64_t value = ts_wrap((uint64_t(ts.random().bits(32)) << 8) | 0x5A);
  ts.write(EU_REG_TIMER_LO, uint32_t(value));
  ts.write(EU_REG_TIMER_HI, uint32_t(value >> 32));
  const uint64_t pulse = ts.command(EU_CTRL_TIMER_LOAD);
  const uint32_t low = ts.read(EU_REG_TIMER_LO);
  const uint64_t access = ts.last_read_cycle();
  const uint32_t high = ts.read(EU_REG_TIMER_HI);
  const uint64_t seen = (uint64_t(high) << 32) | low;
  const uint64_t expected = ts_wrap((value & kCycleTimeMask) + kUnitsPerCycle * (access - pulse - 1));
  if (seen != expected)
    good = ts.fail("counter 0x%010" PRIx64 " after load, expected 0x%010" PRIx64, seen, expected);
  if (ts.read(EU_REG_IRQ_STATUS) & EU_IRQ_ARM_ERROR) good = ts.fail("ARM_ERROR on an idle load");

  // A load while a TX is scheduled is refused and the counter runs on.
  TxFrameConfig config = random_frame(ts.random(), 31, 2, 16, 8);
  ts.write_frame(config, 0);
  place_frame(ts, config, 3000, 0);
  ts.write_tx_time(config.tx_time);
  ts.write(EU_REG_IRQ_ENABLE, kTxIrqs);
  ts.clear_irq();
  ts.bench().tx().clear();
  ts.command(EU_CTRL_TX_START);
  ts.read_counter();
  ts.write(EU_REG_TIMER_LO, 0x100);
  ts.write(EU_REG_TIMER_HI, 0);
  ts.command(EU_CTRL_TIMER_LOAD);
  ts.run(4);
  const uint32_t after_low = ts.read(EU_REG_TIMER_LO);
  const uint64_t after_access = ts.last_read_cycle();
  if (after_low != uint32_t(ts.counter_at(after_access)))
    good = ts.fail("counter moved by a refused load: 0x%08x, expected 0x%08x", after_low,
                   uint32_t(ts.counter_at(after_access)));
  if (!(ts.irq_status() & EU_IRQ_ARM_ERROR)) good = ts.fail("no ARM_ERROR for a load during a TX");
  ts.write(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);
  ts.read_counter();
  TxOutcome outcome;
  outcome.finished = ts.run_until([&] { return ts.top().irq != 0; }, frame_limit(config, 3000));
  outcome.event_cycle = ts.cycle();
  ts.run(8);
  outcome.irq_status = ts.irq_status();
  outcome.tx_ts = ts.read_ts(EU_REG_TX_TS_LO);
  good &= check_transmitted(ts, config, outcome);
  return ts.healthy() && good;
}

// The counter wraps between the first chip and RMARKER, and in a second frame
// between the command and the start.
bool case_counter_wrap(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "counter_wrap");
  ts.reset();
  bool good = true;
  for (int variant = 0; variant < 2; ++variant) {
    TxFrameConfig config = random_frame(ts.random(), 127, 2, 16, 8);
    const TxSchedule span = tx_schedule(config);
    const int lane = variant;
    int64_t lead = 400;
    const uint64_t before_wrap =
        variant == 0 ? uint64_t(lead) + span.port_cycles / 2 : uint64_t(lead) / 2;
    ts.load_counter(ts_wrap(kTsMask + 1 - kUnitsPerCycle * (before_wrap + 40)));
    ts.write_frame(config, 0);
    place_frame(ts, config, lead, lane);
    const TxSchedule schedule = tx_schedule(config);
    const bool spans = schedule.first_chip > schedule.rmarker;
    const bool start_after = ts_signed(schedule.start - ts.counter_at(ts.cycle())) > 0 &&
                             schedule.start < ts.counter_at(ts.cycle());
    if (variant == 0 && !spans) good = ts.fail("frame does not straddle the wrap");
    if (variant == 1 && !start_after) good = ts.fail("start does not follow the wrap");
    ts.write_tx_time(config.tx_time);
    const TxOutcome outcome = arm_and_wait(ts, frame_limit(config, lead));
    if (!check_transmitted(ts, config, outcome)) good = ts.fail("variant %d failed", variant);
  }
  return ts.healthy() && good;
}

// pll_lock falls in cycle x of the frame. tx_en may stay high through the
// two synchronizer cycles and must be low from x + 3. The TX ends with
// TX_DONE and PLL_LOSS and without a timestamp.
bool case_pll_loss(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "pll_loss");
  ts.reset();
  bool good = true;
  TxFrameConfig config = random_frame(ts.random(), 63, 2, 16, 8);
  ts.write_frame(config, 0);
  const int64_t lead = 300;
  place_frame(ts, config, lead, 1);
  ts.write_tx_time(config.tx_time);
  ts.write(EU_REG_IRQ_ENABLE, kTxIrqs);
  ts.clear_irq();
  ts.bench().tx().clear();
  const uint64_t old_ts = ts.read_ts(EU_REG_TX_TS_LO);
  ts.command(EU_CTRL_TX_START);

  const TxSchedule schedule = tx_schedule(config);
  const int64_t first_cycle = ts.cycle_of(schedule.first_cycle);
  const uint64_t drop = uint64_t(first_cycle + int64_t(ts.random().range(40, int64_t(schedule.port_cycles) - 40)));
  ts.run(drop - ts.cycle());
  ts.top().pll_lock = 0;
  ts.run(uint64_t(kSyncCycles) + 1);
  const size_t allowed = size_t(drop + kSyncCycles + 1 - uint64_t(first_cycle));
  ts.run(schedule.port_cycles + 200);
  good &= check_chips(ts, config, allowed, kSyncCycles + 1);
  constexpr uint32_t kLossIrqs = EU_IRQ_TX_DONE | EU_IRQ_PLL_LOSS;
  if ((ts.read(EU_REG_IRQ_STATUS) & (kLossIrqs | EU_IRQ_TX_LATE)) != kLossIrqs)
    good = ts.fail("a PLL loss did not end the TX with TX_DONE and PLL_LOSS alone");
  if (ts.read_ts(EU_REG_TX_TS_LO) != old_ts) good = ts.fail("TX_TS latched after a PLL loss");
  if (ts.read(EU_REG_STATUS) & EU_STATUS_TX_BUSY) good = ts.fail("TX_BUSY after a PLL loss");

  // Scheduled but not started
  ts.top().pll_lock = 1;
  ts.run(10);
  TxFrameConfig waiting = random_frame(ts.random(), 31, 1, 16, 4);
  ts.write_frame(waiting, 0);
  place_frame(ts, waiting, 500, 0);
  ts.write_tx_time(waiting.tx_time);
  ts.clear_irq();
  ts.bench().tx().clear();
  ts.command(EU_CTRL_TX_START);
  ts.run(100);
  ts.top().pll_lock = 0;
  ts.run(20);
  ts.top().pll_lock = 1;
  ts.run(500 + tx_schedule(waiting).port_cycles);
  if (!ts.bench().tx().empty()) good = ts.fail("scheduled frame left after a PLL loss");
  if ((ts.read(EU_REG_IRQ_STATUS) & (kLossIrqs | EU_IRQ_TX_LATE)) != kLossIrqs)
    good = ts.fail("a PLL loss did not end the scheduled TX with TX_DONE and PLL_LOSS alone");

  ts.run(10);
  TxFrameConfig next = random_frame(ts.random(), 31, 2, 16, 8);
  if (!clean_tx(ts, next, 0)) good = ts.fail("TX after the lock came back failed");
  return ts.healthy() && good;
}

bool case_abort(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "abort");
  ts.reset();
  bool good = true;
  const uint64_t old_ts = ts.read_ts(EU_REG_TX_TS_LO);

  // Scheduled
  TxFrameConfig config = random_frame(ts.random(), 31, 2, 16, 8);
  ts.write_frame(config, 0);
  place_frame(ts, config, 600, 1);
  ts.write_tx_time(config.tx_time);
  ts.write(EU_REG_IRQ_ENABLE, kTxIrqs);
  ts.clear_irq();
  ts.bench().tx().clear();
  ts.command(EU_CTRL_TX_START);
  ts.run(50);
  if (!(ts.read(EU_REG_STATUS) & EU_STATUS_TX_BUSY)) good = ts.fail("TX_BUSY clear while scheduled");
  ts.command(EU_CTRL_ABORT);
  ts.run(600 + tx_schedule(config).port_cycles);
  if (!ts.bench().tx().empty()) good = ts.fail("aborted frame left the port");
  if (ts.top().irq) good = ts.fail("event after ABORT of a scheduled TX");
  if (ts.read(EU_REG_STATUS) & EU_STATUS_TX_BUSY) good = ts.fail("TX_BUSY after ABORT");

  // Running. The sequencer drops tx_en in the cycle after the abort pulse.
  TxFrameConfig running = random_frame(ts.random(), 127, 2, 16, 8);
  ts.write_frame(running, 0);
  place_frame(ts, running, 300, 0);
  ts.write_tx_time(running.tx_time);
  ts.clear_irq();
  ts.bench().tx().clear();
  ts.command(EU_CTRL_TX_START);
  const TxSchedule schedule = tx_schedule(running);
  const int64_t first_cycle = ts.cycle_of(schedule.first_cycle);
  const uint64_t write_at = uint64_t(first_cycle + int64_t(schedule.port_cycles) / 2);
  ts.run(write_at - ts.cycle());
  const uint64_t pulse = ts.command(EU_CTRL_ABORT);
  ts.run(schedule.port_cycles);
  good &= check_chips(ts, running, size_t(pulse + 1 - uint64_t(first_cycle)));
  if (ts.top().irq) good = ts.fail("event after ABORT of a running TX");
  if (ts.read_ts(EU_REG_TX_TS_LO) != old_ts) good = ts.fail("TX_TS latched after ABORT");

  TxFrameConfig next = random_frame(ts.random(), 64, 3, 16, 8);
  if (!clean_tx(ts, next, 1)) good = ts.fail("TX after ABORT failed");
  return ts.healthy() && good;
}

// Reset in the middle of a frame: tx_en low in every reset cycle, the TX
// state gone, the counter from zero, and an access in the first cycle after.
bool case_reset_mid_tx(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "reset_mid_tx");
  ts.reset();
  bool good = true;
  TxFrameConfig config = random_frame(ts.random(), 127, 2, 16, 8);
  ts.write_frame(config, 0);
  place_frame(ts, config, 200, 1);
  ts.write_tx_time(config.tx_time);
  ts.write(EU_REG_IRQ_ENABLE, kTxIrqs);
  ts.clear_irq();
  ts.bench().tx().clear();
  ts.command(EU_CTRL_TX_START);
  const TxSchedule schedule = tx_schedule(config);
  const int64_t first_cycle = ts.cycle_of(schedule.first_cycle);
  ts.run(uint64_t(first_cycle + 100) - ts.cycle());

  const int hold = int(ts.random().range(1, 6));
  ts.top().rst_n = 0;
  for (int n = 0; n < hold; ++n) {
    ts.bench().eval();
    if (ts.top().tx_en) good = ts.fail("tx_en high in reset cycle %d", n);
    if (ts.top().tx_chip) good = ts.fail("tx_chip 0x%x in reset cycle %d", unsigned(ts.top().tx_chip), n);
    if (ts.top().pready) good = ts.fail("pready high in reset cycle %d", n);
    ts.step();
  }
  ts.top().rst_n = 1;
  const uint64_t released = ts.cycle();
  ts.bench().tx().clear();

  // Setup phase in the first cycle after reset
  const uint32_t lead_value = 0x1234;
  good &= ts.apb().expect_write(EU_REG_TX_LEAD, lead_value, false, "first cycle after reset");
  good &= ts.apb().expect_read(EU_REG_TX_LEAD, lead_value, 0xFFFF, "first cycle after reset");
  ts.run(schedule.port_cycles);
  if (!ts.bench().tx().empty()) good = ts.fail("%zu tx_en cycles after reset", ts.bench().tx().size());
  if (ts.top().irq) good = ts.fail("irq after reset");
  if (ts.read_ts(EU_REG_TX_TS_LO) != 0) good = ts.fail("TX_TS not reset");
  if (ts.read(EU_REG_STATUS) & EU_STATUS_TX_BUSY) good = ts.fail("TX_BUSY after reset");

  const uint32_t low = ts.read(EU_REG_TIMER_LO);
  const uint64_t expected = kUnitsPerCycle * (ts.last_read_cycle() - released);
  if (low != uint32_t(expected))
    good = ts.fail("counter 0x%08x after reset, expected 0x%08x", low, uint32_t(expected));

  ts.write(EU_REG_TX_LEAD, 64);
  TxFrameConfig next = random_frame(ts.random(), 31, 2, 16, 8);
  if (!clean_tx(ts, next, 1)) good = ts.fail("TX after reset failed");
  return ts.healthy() && good;
}

// STS

AesBlock random_block(Random& random) {
  AesBlock block{};
  for (auto& byte : block) byte = uint8_t(random.bits(8));
  return block;
}

// Key and counter block into the registers, and the pulse polarities from
// OpenSSL into the frame.
void arm_sts(TsBench& ts, TxFrameConfig& config, const AesBlock& key, bool write_key = true) {
  const AesBlock counter = random_block(ts.random());
  if (write_key) ts.write_key(key);
  ts.write_counter(counter);
  config.sts_pulses = sts_polarities(key, counter, size_t(config.sts.pulses()));
}

struct StsCase {
  int code_len;
  int delta_log2;
  StsLayout layout;
  int lane;
};

bool case_sts_frame(uint64_t seed, const StsCase& sts) {
  TsBench ts(seed, kWatchdogCycles, "sts_frame");
  ts.reset();
  TxFrameConfig config = random_frame(ts.random(), sts.code_len, sts.delta_log2, 16, 8);
  config.sts = sts.layout;
  arm_sts(ts, config, random_block(ts.random()));
  bool good = clean_tx(ts, config, sts.lane);
  return ts.healthy() && good;
}

// STS frames with new counter blocks, then a frame without STS, then a
// frame with a new key.
bool case_sts_back_to_back(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "sts_back_to_back");
  ts.reset();
  bool good = true;
  const AesBlock key = random_block(ts.random());
  ts.write_key(key);
  for (int n = 0; n < 4 && good; ++n) {
    TxFrameConfig config = random_frame(ts.random(), 31, 1, 16, 8);
    if (n != 2) {
      config.sts.segs = int(ts.random().range(1, 2));
      config.sts.spacing8 = ts.random().bits(1);
      config.sts.gap0 = 256 + 8 * int(ts.random().range(0, 8));
      config.sts.gap = 8 * int(ts.random().range(0, 8));
    }
    arm_sts(ts, config, n == 3 ? random_block(ts.random()) : key, n == 3);
    good &= clean_tx(ts, config, int(ts.random().bits(1)), 100 + ts.random().range(0, 64));
  }
  return ts.healthy() && good;
}

// ABORT in the middle of a segment and ZEROIZE in GAP0: chips up to the
// abort, no TX_DONE, and the next frame sends the right STS.
bool case_sts_abort(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "sts_abort");
  ts.reset();
  bool good = true;
  const uint64_t old_ts = ts.read_ts(EU_REG_TX_TS_LO);
  AesBlock key = random_block(ts.random());
  for (int variant = 0; variant < 2; ++variant) {
    TxFrameConfig config = random_frame(ts.random(), 31, 1, 16, 8);
    config.sts.segs = 2;
    config.sts.gap0 = 512;
    config.sts.gap = 64;
    arm_sts(ts, config, key);
    ts.write_frame(config, 0);
    place_frame(ts, config, 300, variant);
    ts.write_tx_time(config.tx_time);
    ts.write(EU_REG_IRQ_ENABLE, kTxIrqs);
    ts.clear_irq();
    ts.bench().tx().clear();
    ts.command(EU_CTRL_TX_START);
    const TxSchedule schedule = tx_schedule(config);
    const int64_t first_cycle = ts.cycle_of(schedule.first_cycle);
    const int64_t rmarker_cycle = first_cycle + int64_t(schedule.span_chips / 2);
    const int64_t target = variant == 0 ? rmarker_cycle + 256 + 700 : rmarker_cycle + 40;
    ts.run(uint64_t(target) - ts.cycle());
    const uint64_t pulse = ts.command(variant == 0 ? EU_CTRL_ABORT : EU_CTRL_ZEROIZE);
    ts.run(schedule.port_cycles);
    good &= check_chips(ts, config, size_t(pulse + 1 - uint64_t(first_cycle)));
    if (ts.top().irq) good = ts.fail("event after %s in the STS", variant ? "ZEROIZE" : "ABORT");
    if (ts.read_ts(EU_REG_TX_TS_LO) != old_ts) good = ts.fail("TX_TS latched after an STS abort");
    if (ts.read(EU_REG_STATUS) & EU_STATUS_TX_BUSY) good = ts.fail("TX_BUSY after an STS abort");
    const bool key_valid = ts.read(EU_REG_STATUS) & EU_STATUS_KEY_VALID;
    if (key_valid != (variant == 0)) good = ts.fail("KEY_VALID %d after variant %d", key_valid, variant);
  }
  key = random_block(ts.random());
  TxFrameConfig next = random_frame(ts.random(), 31, 1, 16, 8);
  next.sts.segs = 1;
  arm_sts(ts, next, key);
  if (!clean_tx(ts, next, 1)) good = ts.fail("STS frame after ZEROIZE failed");
  return ts.healthy() && good;
}

// A start that eu_regs refuses: ARM_ERROR, no chip and no TX event.
bool refused_start(TsBench& ts, const TxFrameConfig& config, const char* what) {
  bool good = true;
  ts.write_frame(config, 0);
  TxFrameConfig placed = config;
  place_frame(ts, placed, 300, 0);
  ts.write_tx_time(placed.tx_time);
  ts.write(EU_REG_IRQ_ENABLE, kTxIrqs | EU_IRQ_ARM_ERROR);
  ts.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  ts.bench().tx().clear();
  ts.command(EU_CTRL_TX_START);
  ts.run(300 + tx_schedule(placed).port_cycles);
  const uint32_t status = ts.irq_status();
  if (!(status & EU_IRQ_ARM_ERROR)) good = ts.fail("%s: no ARM_ERROR", what);
  if (status & kTxIrqs) good = ts.fail("%s: TX event 0x%03x", what, status);
  if (!ts.bench().tx().empty()) good = ts.fail("%s: %zu cycles left the port", what, ts.bench().tx().size());
  if (ts.read(EU_REG_STATUS) & EU_STATUS_TX_BUSY) good = ts.fail("%s: TX_BUSY set", what);
  ts.clear_irq();
  return good;
}

bool case_sts_arm_error(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "sts_arm_error");
  ts.reset();
  bool good = true;
  const AesBlock key = random_block(ts.random());
  TxFrameConfig config = random_frame(ts.random(), 31, 1, 16, 8);
  config.sts.segs = 1;
  good &= refused_start(ts, config, "no key");
  ts.write_key(key, 3);
  good &= refused_start(ts, config, "three key words");
  ts.write_key(key);
  if (!(ts.read(EU_REG_STATUS) & EU_STATUS_KEY_VALID)) good = ts.fail("KEY_VALID clear after four words");

  const StsLayout base = config.sts;
  struct Illegal {
    const char* what;
    int segs, kchips, gap0;
  };
  const Illegal illegal[] = {{"SEGS 5", 5, 1, 256}, {"SEGS 7", 7, 1, 256}, {"SEG_KCHIPS 0", 1, 0, 256},
                             {"SEG_KCHIPS 129", 1, 129, 256}, {"GAP0 248", 1, 1, 248}, {"GAP0 0", 2, 1, 7}};
  for (const Illegal& entry : illegal) {
    TxFrameConfig bad = config;
    bad.sts.segs = entry.segs;
    bad.sts.seg_kchips = entry.kchips;
    bad.sts.gap0 = entry.gap0;
    good &= refused_start(ts, bad, entry.what);
  }

  config.sts = base;
  arm_sts(ts, config, key, false);
  if (!clean_tx(ts, config, 0)) good = ts.fail("legal STS frame after the refusals failed");
  ts.command(EU_CTRL_ZEROIZE);
  if (ts.read(EU_REG_STATUS) & EU_STATUS_KEY_VALID) good = ts.fail("KEY_VALID set after ZEROIZE");
  good &= refused_start(ts, config, "after ZEROIZE");
  return ts.healthy() && good;
}

// STS and key ranges over APB: reset values, writable bits, strobes, lock,
// unmapped offsets and the key reads.
bool case_sts_registers(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "sts_registers");
  ts.reset();
  bool good = true;
  ApbDriver& apb = ts.apb();
  struct Reg {
    uint16_t address;
    uint32_t reset;
    uint32_t writable;
  };
  const Reg regs[] = {
      {EU_REG_STS_CFG, 0x00400100u, 0x00FFFF17u}, {EU_REG_STS_GAP, 0x00000100u, 0xFFF8FFF8u},
      {EU_REG_FP_STS_CFG, 0x002044FFu, 0x03FFFFFFu}, {EU_REG_FP_STS_TAIL, 0x00050000u, 0x000F03FFu},
      {EU_REG_STS_CTR(0), 0, ~0u}, {EU_REG_STS_CTR(1), 0, ~0u}, {EU_REG_STS_CTR(2), 0, ~0u},
      {EU_REG_STS_CTR(3), 0, ~0u},
  };
  for (const Reg& reg : regs) good &= apb.expect_read(reg.address, reg.reset, ~0u, "reset value");
  for (const Reg& reg : regs) {
    uint32_t value = reg.reset;
    for (int trial = 0; trial < 4; ++trial) {
      const uint32_t data = ts.random().bits(32);
      const uint8_t strobe = trial == 0 ? 0xF : uint8_t(ts.random().bits(4));
      for (int b = 0; b < 4; ++b) {
        const uint32_t lane = (0xFFu << 8 * b) & reg.writable;
        if (strobe >> b & 1) value = (value & ~lane) | (data & lane);
      }
      good &= apb.expect_write(reg.address, data, false, "STS register write", strobe);
      good &= apb.expect_read(reg.address, value, ~0u, "STS register readback");
    }
  }
  for (unsigned offset = 0x20; offset < 0x40; offset += 4) {
    good &= apb.expect_write(uint16_t(EU_REG_STS_BASE + offset), 0, true, "unmapped STS offset");
    const ApbResult result = apb.read(uint16_t(EU_REG_STS_BASE + offset));
    if (!result.slverr) good = ts.fail("read of unmapped STS offset 0x%02x accepted", offset);
  }

  // Key range
  const AesBlock key = random_block(ts.random());
  for (int w = 0; w < 4; ++w) {
    const uint16_t address = uint16_t(EU_REG_KEY(w));
    good &= apb.expect_write(address, aes_block_word(key, w), true, "non-secure key write", 0xF, 2);
    const ApbResult nonsecure = apb.read(address, 2);
    if (!nonsecure.slverr || nonsecure.data) good = ts.fail("non-secure key read answered");
    good &= apb.expect_write(address, aes_block_word(key, w), false, "secure key write");
    const ApbResult secure = apb.read(address);
    if (secure.slverr || secure.data) good = ts.fail("secure key read returned 0x%08x", secure.data);
  }
  for (unsigned offset = 0x10; offset < 0x100; offset += 0x34) {
    good &= apb.expect_write(uint16_t(EU_REG_KEY_BASE + offset), 0, true, "unmapped key offset");
  }
  if (!(ts.read(EU_REG_STATUS) & EU_STATUS_KEY_VALID)) good = ts.fail("KEY_VALID clear after four words");

  // Locked while a frame is scheduled
  TxFrameConfig config = random_frame(ts.random(), 31, 1, 16, 8);
  config.sts.segs = 1;
  arm_sts(ts, config, key, false);
  ts.write_frame(config, 0);
  place_frame(ts, config, 2000, 0);
  ts.write_tx_time(config.tx_time);
  const uint32_t counter_word = ts.read(EU_REG_STS_CTR(1));
  ts.command(EU_CTRL_TX_START);
  ts.run(10);
  good &= apb.expect_write(EU_REG_STS_CFG, 0, true, "STS_CFG write while locked");
  good &= apb.expect_write(EU_REG_STS_CTR(1), 0, true, "STS_CTR1 write while locked");
  good &= apb.expect_write(uint16_t(EU_REG_KEY(2)), 0, true, "key write while locked");
  const ApbResult locked_read = apb.read(uint16_t(EU_REG_KEY(2)));
  if (locked_read.slverr || locked_read.data) good = ts.fail("secure key read while locked");
  good &= apb.expect_read(EU_REG_STS_CTR(1), counter_word, ~0u, "STS_CTR1 after a locked write");
  ts.command(EU_CTRL_ABORT);
  ts.run(10);
  return ts.healthy() && good;
}

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

std::vector<Case> build_cases() {
  std::vector<Case> cases;
  const PairCase pairs[] = {
      {15, 1, 16, 4}, {31, 1, 16, 8}, {127, 2, 16, 8}, {128, 2, 16, 64}, {32, 4, 16, 8}, {64, 3, 24, 16},
  };
  for (const PairCase& pair : pairs) {
    for (int lane = 0; lane < 2; ++lane) {
      const std::string name = "frame_" + std::to_string(pair.code_len) + "_" +
                               std::to_string(1 << pair.delta_log2) + (lane ? "_odd" : "_even");
      cases.push_back({name, [pair, lane](uint64_t seed) { return case_frames(seed, pair, lane); }});
    }
  }
  cases.push_back({"back_to_back", case_back_to_back});
  cases.push_back({"late_past", case_late_past});
  cases.push_back({"late_lead", case_late_lead});
  cases.push_back({"late_boundary", case_late_boundary});
  cases.push_back({"timer_load", case_timer_load});
  cases.push_back({"counter_wrap", case_counter_wrap});
  cases.push_back({"pll_loss", case_pll_loss});
  cases.push_back({"abort", case_abort});
  cases.push_back({"reset_mid_tx", case_reset_mid_tx});

  auto layout = [](int segs, bool spacing8, int kchips, int gap0, int gap) {
    StsLayout value;
    value.segs = segs;
    value.spacing8 = spacing8;
    value.seg_kchips = kchips;
    value.gap0 = gap0;
    value.gap = gap;
    return value;
  };
  const std::pair<std::string, StsCase> sts_cases[] = {
      {"sts_1seg_s4_even", {31, 1, layout(1, false, 1, 256, 0), 0}},
      {"sts_1seg_s8_odd", {31, 1, layout(1, true, 2, 263, 0), 1}},
      {"sts_4seg_s4_odd", {64, 3, layout(4, false, 1, 512, 64), 1}},
      {"sts_4seg_s8_even", {127, 2, layout(4, true, 1, 256, 0), 0}},
      {"sts_gap_layout_even", {15, 1, layout(3, false, 2, 1000, 2053), 0}},
      {"sts_gap_layout_odd", {15, 1, layout(2, true, 3, 65535, 65535), 1}},
  };
  for (const auto& entry : sts_cases) {
    const StsCase sts = entry.second;
    cases.push_back({entry.first, [sts](uint64_t seed) { return case_sts_frame(seed, sts); }});
  }
  cases.push_back({"sts_back_to_back", case_sts_back_to_back});
  cases.push_back({"sts_abort", case_sts_abort});
  cases.push_back({"sts_arm_error", case_sts_arm_error});
  cases.push_back({"sts_registers", case_sts_registers});
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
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
    std::printf("%s txts.%s seed=%" PRIu64 "\n", good ? "PASS" : "FAIL", entry.name.c_str(), seed);
    std::fflush(stdout);
    failures += !good;
  }
  if (ran == 0) {
    std::printf("FAIL txts: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}

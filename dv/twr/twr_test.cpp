#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "twr_round.h"

using namespace eu;

namespace {

bool report(bool good, const std::string& name) {
  std::printf("%s twr.%s\n", good ? "PASS" : "FAIL", name.c_str());
  std::fflush(stdout);
  return good;
}

std::vector<double> draw_ppm(Random& random, int count) {
  std::vector<double> ppm(static_cast<size_t>(count));
  for (auto& value : ppm) value = random.uniform(-20.0, 20.0);
  return ppm;
}

std::vector<double> draw_distance(Random& random, int count) {
  std::vector<double> distance(static_cast<size_t>(count));
  for (auto& value : distance) value = random.uniform(0.5, 10.0);
  return distance;
}

RoundPlan base_plan(uint64_t seed, int slots) {
  Random random(seed * 1009 + uint64_t(slots));
  RoundPlan plan;
  plan.seed = seed;
  plan.slots = slots;
  plan.ppm = draw_ppm(random, slots + 1);
  plan.distance = draw_distance(random, slots);
  return plan;
}

bool run_plan(const RoundPlan& plan, const std::string& name) {
  RoundRun round(plan);
  return round.run(name).good;
}

// REGISTERS

struct Field {
  uint16_t address;
  uint32_t mask;
  bool locked;  // in a round
};

const std::vector<Field> kRoundFields = {
    {kRoundCfg, 0x00000717, true}, {kRoundNum, 0xFF, true},        {kRoundTimeLo, 0xFFFFFF80, true},
    {kRoundTimeHi, 0xFF, true},            {kRespOffset, 0xFFFFFFFF, true}, {kSlotSpacing, 0xFFFFFFFF, true},
    {kFinalOffset, 0xFFFFFFFF, true},      {kRxLead, 0xFFFFFFFF, true},     {kRemoteRLo, 0xFFFFFFFF, false},
    {kRemoteRHi, 0xFF, false},             {kRemoteDLo, 0xFFFFFFFF, false}, {kRemoteDHi, 0xFF, false}};

bool arm_error(TwrNode& tw, uint16_t address, uint32_t data, const char* what) {
  tw.write(EU_REG_IRQ_STATUS, 0xFFFFFFFFu);
  tw.write(address, data);
  tw.run(4);
  const uint32_t events = tw.read(EU_REG_IRQ_STATUS);
  if (!(events & EU_IRQ_ARM_ERROR)) return tw.fail("%s: no ARM_ERROR (events 0x%04x)", what, events);
  return true;
}

bool round_idle(TwrNode& tw, const char* what) {
  const uint32_t status = tw.read(kRoundStatus);
  if (status & kRoundActive) return tw.fail("%s: ROUND_STATUS 0x%08x shows a round", what, status);
  return true;
}

bool case_registers(uint64_t seed) {
  RoundPlan plan = base_plan(seed, 1);
  plan.instances = 1;
  RoundRun round(plan);
  round.setup();
  TwrNode& tw = round.node(0);
  bool good = true;

  // reset values and read-only words
  for (uint16_t address : {kRoundCfg, kRoundCmd, kRoundStatus, kRoundNum, kRoundTimeLo, kRoundTimeHi, kRespOffset,
                           kSlotSpacing, kFinalOffset, kRxLead, kRemoteRLo, kRemoteRHi, kRemoteDLo, kRemoteDHi,
                           kRemoteCommit, kRemoteStatus, kFifoLevel})
    good &= tw.expect(address, 0, 0xFFFFFFFFu, "reset value");

  // field masks
  for (const Field& field : kRoundFields) {
    // bits 6:0 of a chip-exact time need not read back
    const uint32_t compare = field.address == kRoundTimeLo ? 0xFFFFFF80u : 0xFFFFFFFFu;
    tw.write(field.address, 0xFFFFFFFFu);
    good &= tw.expect(field.address, field.mask, compare, "all ones");
    tw.write(field.address, 0x5A5A5A5Au);
    good &= tw.expect(field.address, 0x5A5A5A5Au & field.mask, compare, "pattern");
    tw.write(field.address, 0);
  }

  // read only, unmapped and the empty FIFO
  for (uint16_t address : {kRoundStatus, kRemoteStatus, kFifoData, kFifoLevel}) good &= tw.refused(true, address, 1, "read-only");
  for (uint16_t address = 0x0428; address < 0x0440; address += 4) {
    good &= tw.refused(false, address, 0, "unmapped round address");
    good &= tw.refused(true, address, 1, "unmapped round address");
  }
  for (uint16_t address = 0x0458; address <= 0x04FC; address += 4) {
    good &= tw.refused(false, address, 0, "unmapped round address");
    good &= tw.refused(true, address, 1, "unmapped round address");
  }
  for (uint16_t address = 0x0608; address <= 0x06FC; address += 4) good &= tw.refused(false, address, 0, "unmapped FIFO address");
  good &= tw.refused(false, kFifoData, 0, "empty FIFO");
  good &= tw.expect(kFifoLevel, 0, 0x1FF, "FIFO_LEVEL after the empty read");

  // a commit with neither value invalidates the set
  tw.write(kRemoteCommit, 5u | 0x12u << 8 | kCommitRValid);
  tw.write(kRemoteCommit, 2u | 0x12u << 8 | kCommitDValid);
  good &= tw.expect(kRemoteStatus, 0x24, 0xFF, "REMOTE_STATUS after two commits");
  tw.write(kRemoteCommit, 5u | 0x12u << 8);
  good &= tw.expect(kRemoteStatus, 0x04, 0xFF, "REMOTE_STATUS after an empty commit");
  tw.write(kRemoteCommit, 2u);
  good &= tw.expect(kRemoteStatus, 0, 0xFF, "REMOTE_STATUS after the second empty commit");

  // refused starts
  round.program_round(0, 7);
  tw.write(EU_REG_RX_WINDOW, 0);
  good &= arm_error(tw, kRoundCmd, kRoundStart, "START with RX_WINDOW zero") && round_idle(tw, "RX_WINDOW zero");
  tw.write(EU_REG_RX_WINDOW, 100000);
  const uint32_t frame_cfg = tw.read(EU_REG_FRAME_CFG);
  tw.write(EU_REG_FRAME_CFG, (frame_cfg & ~0xFFu) | 14u);
  good &= arm_error(tw, kRoundCmd, kRoundStart, "START with L = 14") && round_idle(tw, "L = 14");
  tw.write(EU_REG_FRAME_CFG, frame_cfg);
  const uint32_t sts_cfg = tw.read(EU_REG_STS_CFG);
  tw.write(EU_REG_STS_CFG, (sts_cfg & ~7u) | 5u);
  good &= arm_error(tw, kRoundCmd, kRoundStart, "START with five STS segments") && round_idle(tw, "five segments");
  tw.write(EU_REG_STS_CFG, sts_cfg);
  tw.write(EU_REG_CTRL, EU_CTRL_RX_START);
  tw.run(4);
  good &= arm_error(tw, kRoundCmd, kRoundStart, "START while RX is busy") && round_idle(tw, "RX busy");
  good &= tw.refused(true, kRoundCfg, 0x10, "ROUND_CFG in a frame");
  tw.write(kRoundNum, 0x33);
  good &= tw.expect(kRoundNum, 0x33, 0xFF, "ROUND_NUM in a frame outside a round");
  tw.write(kRoundNum, 7);
  tw.write(EU_REG_CTRL, EU_CTRL_ABORT);
  tw.run(16);
  tw.write(EU_REG_IRQ_STATUS, 0xFFFFFFFFu);
  tw.write(kRoundCmd, kRoundStart | kRoundAbort);
  tw.run(4);
  good &= round_idle(tw, "START and ABORT in one write");

  // a responder round waiting for its Poll: locks
  tw.write(kRoundCfg, kRoundCfgResponder);
  tw.write(kRoundNum, 7);
  tw.node().apb().write(kRoundCmd, kRoundStart, 0xE);
  tw.run(4);
  good &= round_idle(tw, "START in a lane without its strobe");
  tw.write(EU_REG_IRQ_STATUS, 0xFFFFFFFFu);
  tw.write(kRoundCmd, kRoundStart);
  tw.run(4);
  good &= tw.expect(kRoundStatus, kRoundActive | 7u << kRoundNumberShift, kRoundActive | 0xFF00u, "responder round");
  good &= tw.expect(EU_REG_STATUS, EU_STATUS_LOCKED, EU_STATUS_LOCKED, "STATUS.LOCKED in a round");
  for (const Field& field : kRoundFields) {
    const uint32_t before = tw.read(field.address);
    if (field.locked) {
      good &= tw.refused(true, field.address, 0x13572468u, "locked in a round");
      good &= tw.expect(field.address, before, 0xFFFFFFFFu, "locked register unchanged");
    } else {
      tw.write(field.address, 0x13572468u & field.mask);
      good &= tw.expect(field.address, 0x13572468u & field.mask, 0xFFFFFFFFu, "remote staging in a round");
    }
  }
  for (uint16_t address : {uint16_t(EU_REG_FRAME_CFG), uint16_t(EU_REG_STS_CFG), uint16_t(EU_REG_RX_WINDOW)})
    good &= tw.refused(true, address, 0x1F, "frame register locked in a round");
  good &= arm_error(tw, EU_REG_CTRL, EU_CTRL_RX_START, "RX_START in a round");
  good &= arm_error(tw, EU_REG_CTRL, EU_CTRL_TX_START, "TX_START in a round");
  good &= arm_error(tw, EU_REG_CTRL, EU_CTRL_TIMER_LOAD, "TIMER_LOAD in a round");
  good &= tw.expect(kRoundStatus, kRoundActive, kRoundActive, "round still active after the refused commands");
  tw.write(kRoundCmd, kRoundAbort);
  tw.run(8);
  good &= tw.expect(kRoundStatus, 7u << kRoundNumberShift | kEndRoundAbort << kRoundEndShift, 0x00FFFF01u,
                    "after ROUND_CMD ABORT");
  good &= tw.expect(kRoundNum, 8, 0xFF, "ROUND_NUM after the abort");
  return good && tw.healthy();
}

// ABORTS AND FAILED ROUNDS

enum class Stop { RoundAbort, CtrlAbort, Zeroize, PllLoss, PollLate, NoPoll };

// One initiator or one responder on its own: the round ends early with its
// END code, pushes no record and still moves the counter block and the
// round number on.
bool case_stop(uint64_t seed, Stop stop) {
  RoundPlan plan = base_plan(seed, 2);
  plan.instances = 1;
  RoundRun round(plan);
  round.setup();
  TwrNode& tw = round.node(0);
  const uint8_t number = uint8_t(0x90 + int(stop));
  round.program_round(0, number);
  const NodeRun& run = round.state(0);
  const FrameLayout& layout = round.layout();
  tw.load_counter(uint64_t(tw.node().cycle() * 977) << 8);
  tw.write(EU_REG_IRQ_ENABLE, kIrqRoundDone | kIrqRecord);
  tw.write(EU_REG_IRQ_STATUS, 0xFFFFFFFFu);
  bool good = true;
  uint32_t end = kEndNone;
  const uint64_t span = layout.span_cycles();

  if (stop == Stop::NoPoll) {
    tw.write(kRoundCfg, kRoundCfgResponder | uint32_t(plan.slots - 1));
    tw.write(kRoundCmd, kRoundStart);
    end = kEndNoPoll;
  } else {
    const int64_t ahead = stop == Stop::PollLate ? int64_t(span) - 2000 : int64_t(span) + 600;
    tw.write_time(kRoundTimeLo, ts_wrap(tw.now() + uint64_t(ahead) * kUnitsPerCycle));
    tw.write(kRoundCmd, kRoundStart);
    if (stop == Stop::PollLate) {
      end = kEndPollLate;
    } else {
      // ROUND_CMD ABORT in the middle of the Poll, the others in the slot window
      const RoundSchedule& schedule = run.schedule;
      const uint64_t poll_start = tw.node().cycle() + 600;
      const int64_t window = tw.cycle_of(ts_wrap(response_expected(schedule, 0) - schedule.rx_lead)) + 400;
      const int64_t when = stop == Stop::RoundAbort ? int64_t(poll_start + span / 2) : window;
      tw.run(uint64_t(std::max<int64_t>(0, when - int64_t(tw.node().cycle()))));
      if (stop == Stop::RoundAbort && !tw.top().tx_en) good = tw.fail("no Poll on the port at the abort");
      const uint64_t abort_cycle = tw.node().cycle();
      switch (stop) {
        case Stop::RoundAbort: tw.write(kRoundCmd, kRoundAbort); end = kEndRoundAbort; break;
        case Stop::CtrlAbort: tw.write(EU_REG_CTRL, EU_CTRL_ABORT); end = kEndCtrlAbort; break;
        case Stop::Zeroize: tw.write(EU_REG_CTRL, EU_CTRL_ZEROIZE); end = kEndCtrlAbort; break;
        default: tw.top().pll_lock = 0; end = kEndPllLoss; break;
      }
      tw.run(8);
      if (tw.top().tx_en) good = tw.fail("tx_en high after the abort");
      for (const auto& frame : tw.node().sent())
        if (frame.last_cycle() > abort_cycle + 8) good = tw.fail("chips sent %" PRIu64 " cycles after the abort",
                                                               frame.last_cycle() - abort_cycle);
      if (stop == Stop::PllLoss) {
        tw.run(200);
        tw.top().pll_lock = 1;
      }
    }
  }

  const uint64_t limit = span + 600 + uint64_t(tw.read(EU_REG_RX_WINDOW)) + 4000;
  if (!tw.run_until([&] { return tw.top().irq != 0; }, limit)) good = tw.fail("no ROUND_DONE");
  tw.run(kRecordLimitCycles + 2000);
  const uint32_t events = tw.read(EU_REG_IRQ_STATUS);
  if ((events & (kIrqRoundDone | kIrqRecord)) != kIrqRoundDone)
    good = tw.fail("events 0x%05x, expected ROUND_DONE and no RECORD", events);
  good &= tw.expect(kRoundStatus, uint32_t(number) << kRoundNumberShift | end << kRoundEndShift, 0x00FFFF01u,
                    "ROUND_STATUS after the early end");
  good &= tw.expect(kRoundNum, uint8_t(number + 1), 0xFF, "ROUND_NUM after the early end");
  good &= tw.expect(kFifoLevel, 0, 0x1FF, "FIFO_LEVEL after the early end");
  const CounterBlock after = counter_after_round(run.counter, round.blocks(), plan.slots);
  for (unsigned word = 0; word < 4; ++word)
    good &= tw.expect(uint16_t(EU_REG_STS_CTR(word)), after[word], 0xFFFFFFFFu, "STS_CTR after the early end");
  good &= tw.expect(EU_REG_STATUS, 0, EU_STATUS_RX_BUSY | EU_STATUS_TX_BUSY | EU_STATUS_CIR_BUSY | EU_STATUS_LOCKED,
                    "STATUS after the early end");

  // ZEROIZE took the key, so the next round with an STS must be refused
  if (stop == Stop::Zeroize) {
    tw.write_time(kRoundTimeLo, ts_wrap(tw.now() + (span + 600) * kUnitsPerCycle));
    good &= arm_error(tw, kRoundCmd, kRoundStart, "START after ZEROIZE") && round_idle(tw, "START after ZEROIZE");
  }
  return good && tw.healthy();
}

// AIR
// One plain delayed TX across the air into an armed receiver, outside any
// round: RX_TS against the true arrival and CLOCK_OFFSET against the true
// oscillator ratio. It checks the two-instance air on its own.
bool case_air_link(uint64_t seed) {
  RoundPlan plan = base_plan(seed, 1);
  plan.ppm = {-18.0, 17.0};
  plan.distance = {7.5};
  RoundRun round(plan);
  round.setup();
  TwrNode& sender = round.node(0);
  TwrNode& receiver = round.node(1);
  const FrameLayout& layout = round.layout();
  sender.load_counter(uint64_t(0x123456) << 8);
  receiver.load_counter(uint64_t(0xABCDEF12) << 8);
  receiver.write(EU_REG_RX_WINDOW, 0);
  receiver.write(EU_REG_IRQ_ENABLE, EU_IRQ_RELAY_DONE | EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT);
  sender.write(EU_REG_IRQ_ENABLE, EU_IRQ_TX_DONE);
  const uint64_t rmarker = chip_time(sender.now() + (layout.span_cycles() + 400) * kUnitsPerCycle);
  sender.write_time(EU_REG_TX_TIME_LO, rmarker);
  receiver.write(EU_REG_CTRL, EU_CTRL_RX_START);
  sender.write(EU_REG_CTRL, EU_CTRL_TX_START);
  bool good = true;
  const uint64_t limit = layout.span_cycles() + layout.sts_cycles() + 30000;
  if (!receiver.run_until([&] { return receiver.top().irq != 0; }, limit)) good = receiver.fail("no RELAY_DONE");
  const uint32_t events = receiver.read(EU_REG_IRQ_STATUS);
  if (!(events & EU_IRQ_RELAY_DONE)) good = receiver.fail("events 0x%04x", events);
  const uint64_t rx_ts = receiver.read_time(EU_REG_RX_TS_LO);
  const int32_t offset = int32_t(receiver.read(EU_REG_CLOCK_OFFSET));

  // RMARKER left the sender's antenna at its TX timestamp
  const double chain = kAntennaDelay / 64.0;
  const double leave = sender.node().true_time(4.0 * double(sender.cycle_of(rmarker)) + double(rmarker & 0xFF) / 64.0) + chain;
  const double flight = plan.distance[0] / kSpeedOfLight * SAMPLE_RATE_HZ;
  const double arrive = receiver.node().samples_at(leave + flight);  // receiver samples, at its antenna
  const double truth = double(receiver.counter_at(0)) + 64.0 * arrive;
  const double error = ts_error(rx_ts, std::fmod(truth, double(uint64_t(1) << 40)));
  const double true_ppm = ((1.0 - 18e-6) / (1.0 + 17e-6) - 1.0) * 1e6;
  const double offset_ppm = offset / 65536.0;
  std::printf("twr.air_link: RX_TS %+.2f units from the truth, CLOCK_OFFSET %+.3f ppm against %+.3f ppm\n", error,
              offset_ppm, true_ppm);
  if (std::fabs(error) > 4.0 * kTimestampRmsUnits) good = receiver.fail("RX_TS %+.2f units off", error);
  if (std::fabs(offset_ppm - true_ppm) > 4.0 * kOffsetTargetPpm) good = receiver.fail("CLOCK_OFFSET off");
  return good && sender.healthy() && receiver.healthy();
}

// ROUNDS

bool case_round(uint64_t seed, int slots, int rounds, const std::string& name,
                const std::function<void(RoundPlan&)>& adjust = nullptr) {
  RoundPlan plan = base_plan(seed, slots);
  plan.rounds = rounds;
  if (adjust) adjust(plan);
  return run_plan(plan, name);
}

bool case_fifo_full(uint64_t seed) {
  RoundPlan plan = base_plan(seed, 1);
  RoundRun round(plan);
  if (!round.run("fifo_full").good) return false;
  return round.fill_fifo();
}

bool case_latency(uint64_t seed, const FrameLayout& layout, const std::string& name,
                  Settings settings = Settings::Runs) {
  RoundPlan plan = base_plan(seed, 1);
  plan.layout = layout;
  plan.settings = settings;
  // The longest back-search reaches round the whole 60-sample symbol, where
  // a reflection lies cyclically ahead of the direct path. The reads of the
  // relay checker do not depend on the channel, so these rounds run on a
  // single path.
  if (settings != Settings::Runs) plan.multipath = false;
  plan.ranging_after = false;
  RoundRun round(plan);
  const RoundOutcome outcome = round.run(name);
  int64_t worst = -1;
  for (int64_t latency : outcome.latency) worst = std::max(worst, latency);
  std::printf("twr.%s: layout %s, record latency initiator %" PRId64 ", responder %" PRId64
              " cycles, worst %" PRId64 " (target 4: 6,000)\n",
              name.c_str(), layout.name().c_str(), outcome.latency.size() > 0 ? outcome.latency[0] : -1,
              outcome.latency.size() > 1 ? outcome.latency[1] : -1, worst);
  return outcome.good && outcome.latency.size() == 2;
}

// N = 60 with the shortest STS, or with one 1,024-chip segment at spacing 8,
// whose 256-tap window gives the relay checker its longest passes
FrameLayout short_symbol_layout(bool spacing8) {
  FrameLayout layout;
  layout.code_len = 15;
  layout.delta_log2 = 1;
  layout.sts = StsLayout{1, spacing8, 1, 256, 0};
  return layout;
}

FrameLayout target4_layout() {
  FrameLayout layout;
  layout.code_len = 128;
  layout.delta_log2 = 2;
  layout.pre_syms = 64;
  layout.sfd_len = 8;
  layout.sts = StsLayout{1, false, 1, 256, 0};
  return layout;
}

// SWEEP

bool sweep(uint64_t seed, const std::string& only) {
  bool good = true;
  auto wanted = [&](const std::string& name) { return only.empty() || only == name; };
  std::vector<double> ds;
  Random random(seed * 31 + 7);
  const int rounds = wanted("sweep_rounds") ? 6 : 0;
  for (int n = 0; n < rounds; ++n) {
    RoundPlan plan = base_plan(seed * 100 + uint64_t(n), 2);
    plan.rounds = 2;
    plan.ppm[0] = n % 2 ? 20.0 : -20.0;
    plan.ppm[1] = -plan.ppm[0];
    RoundRun round(plan);
    const RoundOutcome outcome = round.run("sweep_round_" + std::to_string(n));
    ds.insert(ds.end(), outcome.ds_error.begin(), outcome.ds_error.end());
    good &= outcome.good;
  }
  double sum = 0;
  for (double error : ds) sum += error * error;
  const double rms = ds.empty() ? 0.0 : std::sqrt(sum / double(ds.size())) * kPicoPerUnit;
  if (rounds) std::printf("twr.sweep_rounds: %zu DS-TWR results, RMS %.1f ps against the channel\n", ds.size(), rms);
  if (rounds) good &= report(good && !ds.empty(), "sweep_rounds");

  if (wanted("slots8")) good &= report(case_round(seed, 8, 1, "slots8"), "slots8");

  // the same without STS phase samples, whose clock offset can be ppm off
  if (wanted("slots8_no_sts_phase"))
    good &= report(case_round(seed, 8, 1, "slots8_no_sts_phase", [](RoundPlan& plan) { plan.sts_phase = false; }),
                   "slots8_no_sts_phase");

  // other STS layouts, so other block counts per frame
  const std::vector<StsLayout> layouts = {{2, true, 1, 256, 64}, {4, false, 4, 512, 256}, {1, true, 16, 264, 0}};
  for (size_t n = 0; n < layouts.size(); ++n) {
    const std::string name = "layout_" + std::to_string(n);
    if (!wanted(name)) continue;
    good &= report(case_round(seed * 10 + n, 1, 2, name, [&](RoundPlan& plan) { plan.layout.sts = layouts[n]; }), name);
  }

  // target 4 at (128, 4) with the shortest STS over several channels
  int64_t worst = 0;
  bool latency_good = true;
  for (uint64_t draw = 0; draw < (wanted("latency_128_4_draws") ? 5u : 0u); ++draw) {
    RoundPlan plan = base_plan(seed * 50 + draw, 1);
    plan.layout = target4_layout();
    plan.ranging_after = false;
    RoundRun round(plan);
    const RoundOutcome outcome = round.run("latency_128_4_draw" + std::to_string(draw));
    latency_good &= outcome.good && outcome.latency.size() == 2;
    for (int64_t latency : outcome.latency) worst = std::max(worst, latency);
  }
  if (wanted("latency_128_4_draws")) std::printf("twr.latency_128_4_draws: worst record latency %" PRId64 " cycles over 5 rounds (target 4: 6,000)\n", worst);
  if (wanted("latency_128_4_draws")) good &= report(latency_good, "latency_128_4_draws");

  FrameLayout layout = target4_layout();
  if (wanted("latency_128_4_seg1")) good &= report(case_latency(seed, layout, "latency_128_4_seg1"), "latency_128_4_seg1");
  layout.sts = StsLayout{4, false, 1, 256, 0};
  if (wanted("latency_128_4_seg4")) good &= report(case_latency(seed, layout, "latency_128_4_seg4"), "latency_128_4_seg4");

  // target 4 at the longest legal settings of the first-path engines and
  // the relay checker, beside the settings of the runs
  struct LatencyCase {
    std::string name;
    FrameLayout layout;
    Settings settings;
  };
  const std::vector<LatencyCase> longest = {
      {"latency_15_2_s1x1", short_symbol_layout(false), Settings::Runs},
      {"latency_longest_15_2_s1x1", short_symbol_layout(false), Settings::Longest},
      {"latency_longest_tails_15_2_s1x1", short_symbol_layout(false), Settings::LongestTails},
      {"latency_15_2_s1x1_sp8", short_symbol_layout(true), Settings::Runs},
      {"latency_longest_15_2_s1x1_sp8", short_symbol_layout(true), Settings::Longest},
      {"latency_longest_tails_15_2_s1x1_sp8", short_symbol_layout(true), Settings::LongestTails},
      {"latency_longest_128_4_s1x1", target4_layout(), Settings::Longest},
      {"latency_longest_tails_128_4_s1x1", target4_layout(), Settings::LongestTails},
  };
  for (const LatencyCase& entry : longest)
    if (wanted(entry.name))
      good &= report(case_latency(seed, entry.layout, entry.name, entry.settings), entry.name);

  layout = FrameLayout();
  if (wanted("latency_63_2_seg1")) good &= report(case_latency(seed, layout, "latency_63_2_seg1"), "latency_63_2_seg1");
  layout.sts = StsLayout{0, false, 1, 256, 0};
  if (wanted("latency_63_2_no_sts")) good &= report(case_latency(seed, layout, "latency_63_2_no_sts"), "latency_63_2_no_sts");
  return good;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  bool do_sweep = false;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--sweep")) do_sweep = true;
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
  }
  if (do_sweep) return sweep(seed, only) ? 0 : 1;

  struct Case {
    std::string name;
    std::function<bool()> run;
  };
  const std::vector<Case> cases = {
      {"air_link", [&] { return case_air_link(seed); }},
      {"registers", [&] { return case_registers(seed); }},
      {"round_1slot", [&] {
         return case_round(seed, 1, 1, "round_1slot", [](RoundPlan& plan) {
           plan.ppm = {20.0, -20.0};
           plan.distance = {5.0};
         });
       }},
      {"round_2slot", [&] {
         return case_round(seed, 2, 2, "round_2slot", [](RoundPlan& plan) { plan.layout.sts = StsLayout{3, true, 2, 256, 128}; });
       }},
      {"loop_off", [&] {
         return case_round(seed, 1, 1, "loop_off", [](RoundPlan& plan) {
           plan.loop = false;
           plan.ranging_after = false;
         });
       }},
      {"counter_wrap", [&] { return case_round(seed, 1, 1, "counter_wrap", [](RoundPlan& plan) { plan.near_wrap = true; }); }},
      {"missed_response", [&] {
         return case_round(seed, 2, 2, "missed_response", [](RoundPlan& plan) {
           plan.muted_slot = 1;
           plan.first_round = 0xFF;
         });
       }},
      {"late_response", [&] {
         return case_round(seed, 2, 1, "late_response", [](RoundPlan& plan) { plan.late_slot = 0; });
       }},
      {"false_detection", [&] {
         return case_round(seed, 1, 2, "false_detection", [](RoundPlan& plan) {
           plan.false_slot = 0;
           plan.layout.pre_syms = 32;
           plan.sfd_timeout = 56;
         });
       }},
      {"sfd_timeout", [&] {
         return case_round(seed, 2, 1, "sfd_timeout", [](RoundPlan& plan) { plan.sfd_timeout_slot = 0; });
       }},
      {"stale_remote", [&] {
         return case_round(seed, 1, 2, "stale_remote", [](RoundPlan& plan) { plan.stale_remote = true; });
       }},
      {"replaced_remote", [&] {
         return case_round(seed, 1, 1, "replaced_remote", [](RoundPlan& plan) {
           plan.stale_remote = true;
           plan.replace_remote = true;
         });
       }},
      {"final_late", [&] {
         return case_round(seed, 2, 2, "final_late", [](RoundPlan& plan) {
           plan.final_late = true;
           plan.ranging_after = false;
         });
       }},
      {"fifo_full", [&] { return case_fifo_full(seed); }},
      {"abort_round_cmd", [&] { return case_stop(seed, Stop::RoundAbort); }},
      {"abort_ctrl", [&] { return case_stop(seed, Stop::CtrlAbort); }},
      {"abort_zeroize", [&] { return case_stop(seed, Stop::Zeroize); }},
      {"abort_pll_loss", [&] { return case_stop(seed, Stop::PllLoss); }},
      {"poll_late", [&] { return case_stop(seed, Stop::PollLate); }},
      {"no_poll", [&] { return case_stop(seed, Stop::NoPoll); }},
      {"latency_128_4", [&] { return case_latency(seed, target4_layout(), "latency_128_4"); }},
      {"latency_longest_128_4_s1x1", [&] {
         return case_latency(seed, target4_layout(), "latency_longest_128_4_s1x1", Settings::Longest);
       }},
  };
  bool good = true;
  for (const Case& item : cases)
    if (only.empty() || only == item.name) good &= report(item.run(), item.name);
  return good ? 0 : 1;
}

#include "twr_round.h"

namespace eu {

const CodeBook& code_book() {
  static const CodeBook book(EU_CASES_DIR);
  return book;
}

// Direct path plus, with multipath, two or three reflections 2 to 30 samples
// later and 1 to 20 dB below it
std::vector<AirPath> draw_paths(Random& random, double direct, bool multipath) {
  std::vector<AirPath> paths{AirPath{direct, 1.0}};
  if (!multipath) return paths;
  const int reflections = 2 + int(random.bits(1));
  for (int n = 0; n < reflections; ++n) {
    const double delay = direct + random.uniform(2.0, 30.0);
    const double gain = std::pow(10.0, -random.uniform(1.0, 20.0) / 20.0);
    paths.push_back(AirPath{delay, std::polar(gain, random.uniform(0.0, 2.0 * M_PI))});
  }
  return paths;
}

namespace {

std::vector<int> trits(const Trits& values) { return std::vector<int>(values.begin(), values.end()); }

uint64_t processing_cycles(const FrameLayout& layout) {
  return 3000 + 2 * uint64_t(layout.sym_samples()) * uint64_t(layout.code_len) / 32 + 4 * layout.sts_cycles();
}

}  // namespace

RoundRun::RoundRun(const RoundPlan& plan) : plan_(plan), random_(plan.seed * 7919 + 5) {
  air_.reset(new Air());
  const int count = plan_.instances > 0 ? plan_.instances : plan_.slots + 1;
  plan_.ppm.resize(size_t(count), 0.0);
  plan_.distance.resize(size_t(plan_.slots), 3.0);
  for (int index = 0; index < count; ++index) {
    AirNodeConfig config;
    config.ppm = plan_.ppm[size_t(index)];
    config.start = random_.uniform(0.0, 4.0);
    config.noise_sigma = 1.0;
    config.name = index == 0 ? "initiator" : "responder" + std::to_string(index - 1);
    air_->add(config, plan_.seed * 131 + uint64_t(index), kWatchdogCycles);
    nodes_.emplace_back(new TwrNode(*air_, index));
  }

  // Antenna to antenna, the chain delays that the antenna delay registers
  // take back out included, the same paths both ways
  const double chain = 2.0 * kAntennaDelay / 64.0;
  for (int slot = 0; slot < plan_.slots && slot + 1 < count; ++slot) {
    const double flight = plan_.distance[size_t(slot)] / kSpeedOfLight * SAMPLE_RATE_HZ;
    const std::vector<AirPath> paths = draw_paths(random_, chain + flight, plan_.multipath);
    const double phase = random_.uniform(0.0, 2.0 * M_PI);
    air_->connect(0, slot + 1, paths, phase);
    air_->connect(slot + 1, 0, paths, phase);
    SlotTruth truth;
    truth.tof_units = flight * 64.0;
    truth.offset_ppm = ((1.0 + plan_.ppm[size_t(slot + 1)] * 1e-6) / (1.0 + plan_.ppm[0] * 1e-6) - 1.0) * 1e6;
    truth_.push_back(truth);
  }
  for (auto& word : key_) word = random_.bits(32);
  for (auto& word : counter_) word = random_.bits(32);
  if (random_.chance(0.5)) counter_[0] = 0xFFFFFFFFu - uint32_t(random_.range(0, 8));  // carry into word 1
  blocks_ = sts_blocks(plan_.layout.sts.segs, plan_.layout.sts.seg_kchips, plan_.layout.sts.spacing8);
  runs_.resize(size_t(count));
}

TxFrameConfig RoundRun::frame_config(uint64_t rmarker, const CounterBlock& counter) const {
  TxFrameConfig config;
  config.code = trits(code_book().code(plan_.layout.code_len));
  config.sfd = trits(code_book().sfd(plan_.layout.sfd_len));
  config.delta_log2 = plan_.layout.delta_log2;
  config.pre_syms = plan_.layout.pre_syms;
  config.tx_time = rmarker;
  config.tx_ant_dly = kAntennaDelay;
  config.sts = plan_.layout.sts;
  AesBlock key{};
  for (int word = 0; word < 4; ++word)
    for (int byte = 0; byte < 4; ++byte) key[size_t(12 - 4 * word + byte)] = uint8_t(key_[size_t(word)] >> (24 - 8 * byte));
  config.sts_pulses = sts_polarities(key, block_from_words(counter), size_t(config.sts.pulses()));
  return config;
}

// SETUP

void RoundRun::setup() {
  const FrameLayout& layout = plan_.layout;
  const TxFrameConfig config = frame_config(0, counter_);
  for (size_t index = 0; index < nodes_.size(); ++index) node(int(index)).node().reset(8);
  for (size_t index = 0; index < nodes_.size(); ++index) {
    TwrNode& tw = node(int(index));
    tw.write(EU_REG_FRAME_CFG, uint32_t(layout.code_len) | uint32_t(layout.delta_log2) << 8 |
                                   uint32_t(layout.sfd_len) << 16);
    tw.write(EU_REG_PRE_LEN, uint32_t(layout.pre_syms));
    const std::vector<uint32_t> code = encode_trits(config.code, int(EU_CODE_WORDS));
    for (unsigned word = 0; word < EU_CODE_WORDS; ++word) tw.write(uint16_t(EU_REG_CODE(word)), code[word]);
    const std::vector<uint32_t> sfd = encode_trits(config.sfd, int(EU_SFD_PATTERN_WORDS));
    for (unsigned word = 0; word < EU_SFD_PATTERN_WORDS; ++word) tw.write(uint16_t(EU_REG_SFD_PATTERN(word)), sfd[word]);
    tw.write(EU_REG_FRONT_CFG, kFixedGainFrontCfg);
    tw.write(EU_REG_TX_ANT_DLY, kAntennaDelay);
    tw.write(EU_REG_RX_ANT_DLY, kAntennaDelay);
    tw.write(EU_REG_SFD_TIMEOUT, plan_.sfd_timeout);
    tw.write(EU_REG_PCIR_CFG, 24);

    // first paths as in the STS top-level runs
    const int samples = layout.sym_samples();
    const int tail_log2 = samples >= 124 ? 5 : 4;
    const int tail_start = (samples - 48 + samples / 2 - (1 << tail_log2) / 2) % samples;
    const bool longest = plan_.settings != Settings::Runs;
    const bool longest_tails = plan_.settings == Settings::LongestTails;
    const uint32_t bound = longest ? EU_FP_PRE_CFG_BOUND_MASK >> EU_FP_PRE_CFG_BOUND_SHIFT : 32u;
    const uint32_t pre_tail_log2 = longest_tails ? EU_FP_PRE_TAIL_LOG2_MASK >> EU_FP_PRE_TAIL_LOG2_SHIFT : uint32_t(tail_log2);
    const uint32_t sts_tail_log2 = longest_tails ? EU_FP_PRE_TAIL_LOG2_MASK >> EU_FP_PRE_TAIL_LOG2_SHIFT : 5u;
    tw.write(EU_REG_FP_PRE_CFG, 0xFFu | 4u << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT | bound << EU_FP_PRE_CFG_BOUND_SHIFT);
    tw.write(EU_REG_FP_PRE_TAIL, uint32_t(tail_start) | pre_tail_log2 << EU_FP_PRE_TAIL_LOG2_SHIFT);
    tw.write(EU_REG_FP_STS_CFG, 0xFFu | 4u << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT | bound << EU_FP_PRE_CFG_BOUND_SHIFT);
    tw.write(EU_REG_FP_STS_TAIL, sts_tail_log2 << EU_FP_PRE_TAIL_LOG2_SHIFT);

    // relay reads at their most: the whole early region up to the first-path
    // tap, the aliasing pass from the first-path tap on, and 15 pulse
    // spacings on both sides of the instant
    if (longest) {
      tw.write(EU_REG_RELAY_EARLY, (EU_REG_RELAY_EARLY_RESET & 0xFFFF0000u) | 0xFFu);
      tw.write(EU_REG_RELAY_ALIAS, (EU_REG_RELAY_ALIAS_RESET & 0xFFu) | 0xFFu << 8);
      tw.write(EU_REG_RELAY_SPACE, (EU_REG_RELAY_SPACE_RESET & 0x00FF000Fu) | 0xFu << 4 | 3u << 8);
    }

    tw.write(EU_REG_LOOP_RECIP, kLoopRecip8GHz);
    if (plan_.loop) {
      // gains from the reset registers with the offsets of the configuration
      const uint32_t loop_cfg = EU_LOOP_CFG_ENABLE | EU_LOOP_CFG_DRIFT_TRACK | EU_LOOP_CFG_GAIN_AUTO |
                                (plan_.sts_phase ? EU_LOOP_CFG_STS_ENABLE : 0u) |
                                (EU_REG_LOOP_CFG_RESET & EU_LOOP_CFG_STS_COHERENCE_MASK);
      tw.write(EU_REG_LOOP_CFG, loop_cfg);

      // STS phase samples only behind the coherence rule
      if (plan_.sts_phase && !(loop_cfg & EU_LOOP_CFG_STS_COHERENCE_MASK))
        tw.fail("LOOP_CFG 0x%08x takes STS phase samples without the coherence rule", loop_cfg);
      tw.expect(EU_REG_LOOP_CFG, loop_cfg, 0xFFFFFFFFu, "LOOP_CFG with the STS coherence rule");
    }

    // STS
    const StsLayout& sts = layout.sts;
    tw.write(EU_REG_STS_CFG, uint32_t(sts.segs) | (sts.spacing8 ? EU_STS_CFG_SPACING8 : 0u) |
                                 uint32_t(sts.seg_kchips) << EU_STS_CFG_KCHIPS_SHIFT | 0x40u << EU_STS_CFG_MARGIN_SHIFT);
    tw.write(EU_REG_STS_GAP, uint32_t(sts.gap0 & 0xFFF8) | uint32_t(sts.gap & 0xFFF8) << EU_STS_GAP_GAP_SHIFT);
    for (unsigned word = 0; word < 4; ++word) tw.write(uint16_t(EU_REG_KEY(word)), key_[word]);
    for (unsigned word = 0; word < 4; ++word) tw.write(uint16_t(EU_REG_STS_CTR(word)), counter_[word]);
    tw.write(EU_REG_IRQ_ENABLE, kFrameIrqs);
  }
}

void RoundRun::program_round(int index, uint8_t round) {
  const FrameLayout& layout = plan_.layout;
  TwrNode& tw = node(index);
  NodeRun& run = runs_[size_t(index)];
  const uint64_t symbol_cycles = uint64_t(layout.code_len << layout.delta_log2) / 2;
  const uint64_t burst_room = plan_.false_slot >= 0 ? 72 * symbol_cycles : 0;
  const uint64_t lead = layout.span_cycles() + 300 + burst_room;
  const uint64_t spacing = lead + layout.sts_cycles() + processing_cycles(layout);
  const uint32_t window = uint32_t(300 + burst_room + 32 * symbol_cycles + 2000);

  run = NodeRun();
  run.responder = index > 0;
  run.slot = index > 0 ? index - 1 : 0;
  RoundSchedule& schedule = run.schedule;
  schedule.responder = run.responder;
  schedule.slots = plan_.slots;
  schedule.own_slot = run.slot;
  schedule.round = round;
  // Offsets carry bits below a chip, which only the sums may drop.
  schedule.resp_offset = uint32_t(spacing * kUnitsPerCycle) + odd_bits_[0];
  schedule.slot_spacing = uint32_t(spacing * kUnitsPerCycle) + odd_bits_[1];
  schedule.final_offset = uint32_t((spacing + uint64_t(plan_.slots) * spacing) * kUnitsPerCycle) + odd_bits_[2];
  if (plan_.final_late && round == plan_.first_round)
    schedule.final_offset = uint32_t((uint64_t(plan_.slots) * spacing + 2000) * kUnitsPerCycle);
  schedule.rx_lead = uint32_t(lead * kUnitsPerCycle);
  schedule.tx_ant_dly = kAntennaDelay;

  tw.write(EU_REG_RX_WINDOW, window);
  tw.write(kRoundCfg, uint32_t(plan_.slots - 1) | (run.responder ? kRoundCfgResponder : 0u) |
                          uint32_t(run.slot) << kRoundCfgOwnSlotShift);
  tw.write(kRoundNum, round);
  if (plan_.late_slot >= 0 && index == plan_.late_slot + 1 && round == plan_.first_round)
    schedule.resp_offset = uint32_t((layout.span_cycles() / 2) * kUnitsPerCycle);
  tw.write(kRespOffset, schedule.resp_offset);
  tw.write(kSlotSpacing, schedule.slot_spacing);
  tw.write(kFinalOffset, schedule.final_offset);
  tw.write(kRxLead, schedule.rx_lead);
  for (unsigned word = 0; word < 4; ++word) run.counter[word] = tw.read(uint16_t(EU_REG_STS_CTR(word)));
}

// APB ACTIONS

void RoundRun::commit(int index, int slot, uint8_t round, bool r_valid, uint64_t r, bool d_valid, uint64_t d) {
  TwrNode& tw = node(index);
  tw.write_time(kRemoteRLo, r);
  tw.write_time(kRemoteDLo, d);
  tw.write(kRemoteCommit, uint32_t(slot) | uint32_t(round) << 8 | (r_valid ? kCommitRValid : 0u) |
                              (d_valid ? kCommitDValid : 0u));
}

FrameReport RoundRun::read_frame(int index, bool received) {
  TwrNode& tw = node(index);
  FrameReport frame;
  frame.received = received;
  if (!received) return frame;
  frame.rx_ts = tw.read_time(EU_REG_RX_TS_LO);
  frame.pre_fp = tw.read(EU_REG_PRE_FP);
  frame.pre_fp_power = tw.read(EU_REG_PRE_FP_POWER);
  frame.pre_noise = tw.read(EU_REG_PRE_NOISE);
  const uint32_t status = tw.read(EU_REG_LOOP_STATUS);
  frame.offset_valid = status & EU_LOOP_STATUS_VALID;
  frame.clock_offset = int32_t(tw.read(EU_REG_CLOCK_OFFSET));
  ++offset_frames_;
  sts_phase_frames_ += (status & EU_LOOP_STATUS_STS_PHASE) != 0;
  sts_result_frames_ += (status & EU_LOOP_STATUS_STS_RESULT) != 0;
  return frame;
}

// Every port cycle of a TX frame against the transmit model, with the
// frame's STS from the counter block of its schedule index
bool RoundRun::check_tx(int index, int schedule_index, uint64_t rmarker, const CounterBlock& counter) {
  TwrNode& tw = node(index);
  const std::vector<PortCycle> expected = tx_port_cycles(frame_config(rmarker, counter));
  const auto& sent = tw.node().sent();
  int mismatches = 0;
  size_t first_bad = 0;
  for (size_t n = 0; n < expected.size(); ++n) {
    const int64_t cycle = tw.cycle_of(expected[n].counter);
    int seen[2] = {0, 0};
    bool found = false;
    for (const auto& frame : sent)
      if (cycle >= int64_t(frame.first_cycle) && cycle <= int64_t(frame.last_cycle())) {
        const size_t at = 2 * size_t(cycle - int64_t(frame.first_cycle));
        seen[0] = frame.chips[at];
        seen[1] = frame.chips[at + 1];
        found = true;
        break;
      }
    if (!found || seen[0] != expected[n].chip[0] || seen[1] != expected[n].chip[1])
      if (mismatches++ == 0) first_bad = n;
  }
  if (mismatches)
    return tw.fail("TX frame at schedule index %d: %d of %zu port cycles differ from the model, first at cycle %zu",
                   schedule_index, mismatches, expected.size(), first_bad);
  return true;
}

// EVENTS

void RoundRun::handle(int index, int round_index) {
  TwrNode& tw = node(index);
  NodeRun& run = runs_[size_t(index)];
  const RoundSchedule& schedule = run.schedule;
  tw.run(4);
  const uint32_t events = tw.read(EU_REG_IRQ_STATUS);
  tw.write(EU_REG_IRQ_STATUS, events);
  run.events |= events;
  if (events & EU_IRQ_ARM_ERROR) tw.fail("ARM_ERROR during the round");

  // between frames the round holds its lock and counts its schedule up
  if (!(events & kIrqRoundDone)) {
    const uint32_t status = tw.read(kRoundStatus);
    const int schedule_index = int((status >> kRoundIndexShift) & 0xF);
    if (!(status & kRoundActive) || schedule_index > schedule.slots + 1 || schedule_index < run.last_index)
      tw.fail("ROUND_STATUS 0x%08x after index %d in a round of %d slots", status, run.last_index, schedule.slots);
    run.last_index = schedule_index;
    if (run.events == events) {
      const uint32_t config = tw.read(kRoundCfg);
      if (!tw.access(true, kRoundCfg, config ^ 0x10u).slverr || !tw.access(true, kRxLead, 0).slverr ||
          !tw.access(true, EU_REG_FRAME_CFG, 0x0008021F).slverr)
        tw.fail("a round register or FRAME_CFG taken between the frames of a round");
      tw.expect(EU_REG_STATUS, EU_STATUS_LOCKED, EU_STATUS_LOCKED, "STATUS.LOCKED between frames");
    }
  }

  // TX
  if (events & EU_IRQ_TX_LATE) {
    if (run.responder) run.trace.response_sent = false;
    else if (run.tx_ts.empty()) run.trace.poll_sent = false;
    else run.trace.final_sent = false;
  } else if (events & EU_IRQ_TX_DONE) {
    run.tx_ts.push_back(tw.read_time(EU_REG_TX_TS_LO));
    if (run.responder && plan_.commit_initiator && run.trace.poll.received) {
      const uint64_t reply = ts_wrap(run.tx_ts.back() - run.trace.poll.rx_ts);
      commit(0, run.slot, schedule.round, false, 0, true, reply);
      runs_[0].remote[size_t(run.slot)] = RemoteSet{false, true, 0, reply};
    }
  }

  // RX: the figures are read once the frame's last work is done, because
  // the loop keeps tracking through the STS after the preamble CIR
  const bool has_sts = plan_.layout.sts.segs > 0;
  if (events & EU_IRQ_CIR_DONE) run.cir_pending = true;

  // A frame that ended before its SFD gets the SFD_MISSING verdict alone,
  // and the round takes it into the slot of the RX window open at the time.
  // The schedule may have moved on by now, so the window is found from the
  // rise of irq.
  if ((events & EU_IRQ_RELAY_DONE) && (tw.read(EU_REG_RELAY_VERDICT) & EU_VERDICT_SFD_MISSING)) {
    FrameReport missing;
    missing.relay_done = true;
    missing.verdict = EU_VERDICT_SFD_MISSING;
    int window = -1;
    for (const auto& open : run.windows)
      if (open.first <= run.irq_rise) ++window;
    if (run.responder) {
      if (window == 0) run.trace.poll = missing;
      else if (window == 1) run.trace.final_frame = missing;
    } else if (window >= 0 && window < schedule.slots) {
      run.trace.responses[size_t(window)] = missing;
    }
  } else if (!has_sts && (events & EU_IRQ_RELAY_DONE)) {
    run.verdict_pending = true;
  }
  const bool frame_complete = run.cir_pending && (has_sts ? (events & EU_IRQ_RELAY_DONE) : (events & EU_IRQ_CIR_DONE));
  if (frame_complete) {
    run.cir_pending = false;
    FrameReport frame = read_frame(index, true);
    if (has_sts || run.verdict_pending) {
      frame.relay_done = true;
      frame.sts_fp = tw.read(EU_REG_STS_FP);
      frame.verdict = tw.read(EU_REG_RELAY_VERDICT);
    }
    run.verdict_pending = false;
    if (run.responder) {
      if (run.rx_frames == 0) run.trace.poll = frame;
      else run.trace.final_frame = frame;
      run.pending_slot = run.rx_frames++;
    } else {
      const int64_t from_first = ts_signed(frame.rx_ts - response_expected(schedule, 0));
      const int slot = int(std::clamp<int64_t>(
          (from_first + int64_t(schedule.slot_spacing) / 2) / int64_t(schedule.slot_spacing), 0, schedule.slots - 1));
      run.trace.responses[size_t(slot)] = frame;
      run.pending_slot = slot;
    }
  }
  if (frame_complete && run.pending_slot >= 0 && !run.responder && plan_.commit_responder &&
      !(plan_.stale_remote && !plan_.replace_remote && round_index == 0)) {
    // Ra and Da of the slot to its responder, ahead of the Final
    const int slot = run.pending_slot;
    const uint64_t rx = run.trace.responses[size_t(slot)].rx_ts;
    const uint64_t poll_tx = ts_wrap(poll_rmarker(schedule) + schedule.tx_ant_dly);
    const uint64_t final_tx = ts_wrap(final_rmarker(schedule) + schedule.tx_ant_dly);
    const uint64_t round = ts_wrap(rx - poll_tx);
    const uint64_t reply = ts_wrap(final_tx - rx);
    NodeRun& responder = runs_[size_t(slot + 1)];
    commit(slot + 1, slot, schedule.round, true, round, true, reply);
    if (responder.record_irq) {
      responder.late_commit = true;
      responder.late_remote = RemoteSet{true, true, round, reply};
    } else {
      responder.remote[size_t(slot)] = RemoteSet{true, true, round, reply};
    }
  }
  if (frame_complete) run.pending_slot = -1;

  if (events & kIrqRoundDone) run.round_done = true;
}

// Wait for the records after the last frame and read everything back
void RoundRun::finish(int index) {
  TwrNode& tw = node(index);
  NodeRun& run = runs_[size_t(index)];
  const int expected = run.responder ? 1 : plan_.slots;
  const uint64_t limit = 4 * kRecordLimitCycles;
  if (!run.record_irq) tw.run_until([&] { return run.record_irq; }, limit);
  if (!run.responder) {
    const uint64_t end = tw.node().cycle() + limit;
    while (tw.node().cycle() < end && !tw.node().hung()) {
      const ApbResult level = tw.access(false, kFifoLevel);
      if (level.slverr || level.timeout) break;
      if ((level.data & 0x1FF) >= uint32_t(8 * expected)) {
        run.last_push_cycle = tw.node().cycle() - 1 - kRegisterWaits;
        break;
      }
    }
  } else {
    run.last_push_cycle = run.record_irq_cycle;
  }
  tw.run(200);  // a late ROUND_DONE or record would show below
}

// FULL FIFO
// The held intervals of slot 0 give a ranging record for every commit, so
// sixteen commits fill the FIFO and the seventeenth record is dropped.
bool RoundRun::fill_fifo() {
  TwrNode& initiator = node(0);
  NodeRun& run = runs_[0];
  const NodeRun& responder = runs_[1];
  if (!run.trace.responses[0].received || responder.tx_ts.empty() || !responder.trace.final_frame.received)
    return initiator.fail("round gave no intervals to fill the FIFO with");
  bool good = initiator.expect(kFifoLevel, 0, 0x1FF, "FIFO_LEVEL before filling");
  initiator.write(EU_REG_STICKY, EU_STICKY_ALL);
  const uint64_t reply = ts_wrap(responder.tx_ts[0] - responder.trace.poll.rx_ts);
  const uint64_t round_interval = ts_wrap(responder.trace.final_frame.rx_ts - responder.tx_ts[0]);
  std::vector<Record> expected;
  for (int n = 0; n <= kFifoRecords; ++n) {
    // each set a little different, so a record written twice or out of order
    // shows, and the first with a reply so long that the single-sided ToF saturates
    const uint64_t r = ts_wrap(round_interval + uint64_t(n) * 64);
    const uint64_t d = n == 0 ? kTsMask : reply;
    commit(0, 0, run.schedule.round, true, r, true, d);
    initiator.run(3 * kRangingLimitCycles / 2);
    if (n < kFifoRecords) expected.push_back(round_record(run.schedule, run.trace, 0, RemoteSet{true, true, r, d}, true));
    if (n == 0 && !(expected[0][0] & kRecordOverflow)) good = initiator.fail("the long reply does not overflow in the model");
    const uint32_t sticky = initiator.read(EU_REG_STICKY);
    if (bool(sticky & kFifoOverflow) != (n == kFifoRecords))
      good = initiator.fail("after commit %d STICKY 0x%02x, FIFO_OVF expected only on the seventeenth", n, sticky);
  }
  good &= initiator.expect(kFifoLevel, 8 * kFifoRecords, 0x1FF, "FIFO_LEVEL when full");
  for (int n = 0; n < kFifoRecords; ++n) {
    Record record{};
    for (auto& word : record) word = initiator.read(kFifoData);
    if (record != expected[size_t(n)])
      good = initiator.fail("record %d after the overflow\n  seen     %s\n  expected %s", n, record_text(record).c_str(),
                            record_text(expected[size_t(n)]).c_str());
  }
  good &= initiator.expect(kFifoLevel, 0, 0x1FF, "FIFO_LEVEL after popping");
  good &= initiator.refused(false, kFifoData, 0, "empty FIFO");
  return good && initiator.healthy();
}

// ONE ROUND

bool RoundRun::one_round(int round_index, RoundOutcome& outcome) {
  const FrameLayout& layout = plan_.layout;
  const uint8_t round = uint8_t(plan_.first_round + round_index);
  const int count = int(nodes_.size());
  TwrNode& initiator = node(0);
  bool good = true;

  for (auto& bits : odd_bits_) bits = random_.bits(8);
  for (int index = 0; index < count; ++index) program_round(index, round);
  for (int index = 0; index < count; ++index) {
    TwrNode& tw = node(index);
    NodeRun& run = runs_[size_t(index)];
    tw.write(EU_REG_IRQ_ENABLE, kFrameIrqs);
    tw.write(EU_REG_IRQ_STATUS, 0xFFFFFFFFu);
    tw.write(EU_REG_STICKY, EU_STICKY_ALL);
    tw.node().set_monitor([&tw, &run] {
      const uint64_t cycle = tw.node().cycle() - 1;
      if (tw.top().rx_en) {
        if (run.windows.empty() || run.windows.back().second + 1 != cycle) run.windows.emplace_back(cycle, cycle);
        else run.windows.back().second = cycle;
      }
      if (tw.top().irq && !run.irq_high) run.irq_rise = cycle;
      run.irq_high = tw.top().irq;
      if (run.last_phase && !run.record_irq && tw.top().irq) {
        run.record_irq = true;
        run.record_irq_cycle = tw.node().cycle() - 1;
      }
    });
  }

  // a stale set: committed with the number of the round before
  if (plan_.stale_remote && round_index == 0)
    for (int slot = 0; slot < plan_.slots; ++slot)
      commit(slot + 1, slot, uint8_t(round - 1), true, 0x123456789ull, true, 0x0FEDCBA98ull);

  // counters, with the wrap between the Poll and the last slot when asked
  const uint64_t lead_cycles = layout.span_cycles() + 600;
  const uint64_t spacing_cycles = runs_[0].schedule.slot_spacing / kUnitsPerCycle;
  for (int index = 0; index < count; ++index) {
    uint64_t start = uint64_t(random_.bits(32)) << 8;
    if (plan_.near_wrap && round_index == 0)
      start = ts_wrap(0 - (lead_cycles + spacing_cycles / 2 + 400 + 64 * uint64_t(count - index)) * kUnitsPerCycle);
    node(index).load_counter(start);
  }

  // responders first, so their Poll windows are open when the Poll starts
  for (int index = 1; index < count; ++index) node(index).write(kRoundCmd, kRoundStart);
  RoundSchedule& initiator_schedule = runs_[0].schedule;
  initiator_schedule.round_time = ts_wrap(initiator.now() + (lead_cycles + 60) * kUnitsPerCycle + odd_bits_[3]);
  initiator.write_time(kRoundTimeLo, initiator_schedule.round_time);
  initiator.write(kRoundCmd, kRoundStart);

  // a set of the round before, after this START, must start no ranging record
  if (plan_.stale_remote && round_index > 0) commit(0, 0, uint8_t(round - 1), true, 0x2468ACE0ull, true, 0x13579BDFull);
  const uint64_t start_cycle = initiator.node().cycle();

  // FAULTS IN THE FIRST ROUND
  const uint64_t symbol_cycles = uint64_t(layout.code_len << layout.delta_log2) / 2;
  auto slot_start = [&](int slot) {
    return initiator.cycle_of(ts_wrap(response_expected(initiator_schedule, slot) - layout.span_cycles() * kUnitsPerCycle));
  };
  auto preamble_burst = [&](int symbols, int64_t first_cycle) {
    const Trits symbol = preamble_symbol(code_book().code(layout.code_len), 1 << layout.delta_log2);
    AirBurst burst;
    burst.start = 4.0 * double(first_cycle);
    burst.amplitude = 1.0;
    for (int n = 0; n < symbols; ++n) burst.chips.insert(burst.chips.end(), symbol.begin(), symbol.end());
    air_->add_burst(0, burst);
  };
  if (round_index == 0) {
    if (plan_.muted_slot >= 0) air_->set_scale(plan_.muted_slot + 1, 0, 0.0);
    if (plan_.sfd_timeout_slot >= 0) {
      air_->set_scale(plan_.sfd_timeout_slot + 1, 0, 0.0);
      preamble_burst(layout.pre_syms + layout.sfd_len, slot_start(plan_.sfd_timeout_slot));
    }
    if (plan_.false_slot >= 0)
      preamble_burst(16, slot_start(plan_.false_slot) - int64_t(72 * symbol_cycles) - 100);
  }

  // EVENT LOOP
  const bool final_late = plan_.final_late && round_index == 0;
  const int64_t final_first_cycle =
      initiator.cycle_of(final_rmarker(initiator_schedule)) - int64_t(layout.span_cycles());
  const uint64_t round_cycles = lead_cycles + (uint64_t(plan_.slots) + 2) * spacing_cycles + 20000;
  while (initiator.node().cycle() < start_cycle + round_cycles && !air_->any_hung()) {
    air_->step(0);
    bool all_last = true;
    for (int index = 0; index < count; ++index) {
      NodeRun& run = runs_[size_t(index)];
      TwrNode& tw = node(index);
      if (!run.last_phase && !run.round_done && tw.top().irq) handle(index, round_index);
      // last frame under way: from here on only RECORD interrupts, so that its first edge is the push
      const bool last = run.responder ? ((run.tx_ts.size() == 1 || !run.trace.response_sent) && run.rx_frames > 0) ||
                                            run.round_done
                                      : (int64_t(tw.node().cycle()) >= final_first_cycle && !final_late) ||
                                            run.round_done;
      if (last && !run.last_phase) {
        run.last_phase = true;
        tw.write(EU_REG_IRQ_STATUS, kIrqRecord);
        tw.write(EU_REG_IRQ_ENABLE, kIrqRecord);
      }
      all_last &= run.last_phase;
    }
    if (all_last) break;
  }
  if (!runs_[0].last_phase) good = initiator.fail("the round did not reach its last frame");

  // RECORDS
  for (int index = 0; index < count; ++index) finish(index);
  for (int index = 0; index < count; ++index) {
    TwrNode& tw = node(index);
    NodeRun& run = runs_[size_t(index)];
    const uint32_t events = tw.read(EU_REG_IRQ_STATUS);
    if (run.responder && run.rx_frames < 2) {
      run.trace.final_frame = read_frame(index, events & EU_IRQ_CIR_DONE);
      if (events & EU_IRQ_RELAY_DONE) {
        run.trace.final_frame.relay_done = true;
        run.trace.final_frame.sts_fp = tw.read(EU_REG_STS_FP);
        run.trace.final_frame.verdict = tw.read(EU_REG_RELAY_VERDICT);
      }
    }
    if (!run.responder) {
      const auto& sent = tw.node().sent();
      const bool final_out = !sent.empty() && int64_t(sent.back().last_cycle()) > final_first_cycle;
      if (!(events & EU_IRQ_TX_LATE) && final_out) {
        run.tx_ts.push_back(tw.read_time(EU_REG_TX_TS_LO));
        run.last_frame_end = sent.back().last_cycle() + 1;
      } else {
        run.trace.final_sent = false;
      }
    }
    if (!(events & kIrqRoundDone) && !run.round_done) good = tw.fail("no ROUND_DONE");
    if (events & EU_IRQ_ARM_ERROR) good = tw.fail("ARM_ERROR during the round");
    const uint32_t level = tw.read(kFifoLevel) & 0x1FF;
    for (uint32_t n = 0; n + 8 <= level; n += 8) {
      Record record{};
      for (auto& word : record) word = tw.read(kFifoData);
      run.records.push_back(record);
    }
  }

  // end of the Final at each responder's port, over the direct path
  const auto& init_sent = initiator.node().sent();
  for (int index = 1; index < count && !init_sent.empty(); ++index) {
    const double last_chip = initiator.node().true_time(4.0 * double(init_sent.back().last_cycle()) + 2.0);
    const double direct = 2.0 * kAntennaDelay / 64.0 + truth_[size_t(index - 1)].tof_units / 64.0;
    runs_[size_t(index)].last_frame_end = uint64_t(std::ceil(node(index).node().samples_at(last_chip + direct) / 4.0));
  }

  // CHECKS
  // The model takes the frames as the block reported them, so every frame
  // that the channel delivers must also have been received.
  for (int slot = 0; slot < plan_.slots && slot + 1 < count; ++slot) {
    const bool late = round_index == 0 && slot == plan_.late_slot;
    const bool faulted = round_index == 0 && (slot == plan_.muted_slot || slot == plan_.sfd_timeout_slot || late);
    const NodeRun& responder = runs_[size_t(slot + 1)];
    if (runs_[0].trace.responses[size_t(slot)].received == faulted)
      good = initiator.fail("slot %d Response %s", slot, faulted ? "received through a muted link" : "not received");
    if (!responder.trace.poll.received || responder.trace.response_sent == late ||
        responder.trace.final_frame.received == final_late)
      good = node(slot + 1).fail("Poll, Response or Final %s", final_late ? "received after a late Final" : "missing");
    const bool responder_ds = plan_.commit_responder && !(plan_.stale_remote && !plan_.replace_remote && round_index == 0) &&
                              !faulted && !final_late;
    if (!responder.records.empty() && bool(responder.records[0][0] & kRecordDsValid) != responder_ds)
      good = node(slot + 1).fail("record DS_VALID %s", responder_ds ? "clear" : "set");
  }
  // RX windows on rx_en: open at the expected RMARKER less RX_LEAD, and a
  // window that sees nothing stays open RX_WINDOW cycles
  const uint64_t window_cycles = initiator.read(EU_REG_RX_WINDOW);
  auto window_at = [&](int index, uint64_t open_time, bool empty, const char* what) {
    TwrNode& tw = node(index);
    const int64_t open = tw.cycle_of(open_time);
    for (const auto& window : runs_[size_t(index)].windows) {
      if (std::llabs(int64_t(window.first) - open) > kWindowSlackCycles) continue;
      const int64_t length = int64_t(window.second - window.first) + 1;
      if (empty && std::llabs(length - int64_t(window_cycles)) > kWindowSlackCycles)
        return tw.fail("%s window open %" PRId64 " cycles, RX_WINDOW %" PRIu64, what, length, window_cycles);
      return true;
    }
    return tw.fail("no %s window opening at cycle %" PRId64, what, open);
  };
  for (int slot = 0; slot < plan_.slots; ++slot) {
    const bool muted = round_index == 0 && slot == plan_.muted_slot;
    good &= window_at(0, ts_wrap(response_expected(initiator_schedule, slot) - initiator_schedule.rx_lead), muted,
                      ("slot " + std::to_string(slot)).c_str());
    if (slot + 1 >= count) continue;
    const NodeRun& responder = runs_[size_t(slot + 1)];
    if (responder.trace.poll.received && !final_late)
      good &= window_at(slot + 1, ts_wrap(final_expected(responder.schedule, responder.trace.poll.rx_ts) -
                                          responder.schedule.rx_lead), false, "Final");
  }

  if (plan_.near_wrap && round_index == 0 &&
      final_rmarker(initiator_schedule) >= poll_rmarker(initiator_schedule))
    good = initiator.fail("the counter does not wrap between the Poll and the Final");
  const uint32_t initiator_events = runs_[0].events;
  if (final_late && (!(initiator_events & EU_IRQ_TX_LATE) || runs_[0].trace.final_sent))
    good = initiator.fail("the Final inside the last Response was not refused as late");
  if (round_index == 0 && plan_.muted_slot >= 0 && !(initiator_events & EU_IRQ_RX_TIMEOUT))
    good = initiator.fail("no RX timeout in the muted slot");
  if (round_index == 0 && (plan_.sfd_timeout_slot >= 0 || plan_.false_slot >= 0) &&
      !(initiator_events & EU_IRQ_SFD_TIMEOUT))
    good = initiator.fail("no SFD timeout from the preamble burst");

  for (int index = 0; index < count; ++index) {
    TwrNode& tw = node(index);
    NodeRun& run = runs_[size_t(index)];
    const RoundSchedule& schedule = run.schedule;

    // round status, number and counter block
    uint32_t missed = 0;
    for (int slot = 0; slot < plan_.slots; ++slot) {
      const bool slot_missed =
          run.responder ? slot == run.slot && (!run.trace.response_sent || !run.trace.final_frame.received)
                        : !run.trace.responses[size_t(slot)].received;
      if (slot_missed) missed |= 1u << slot;
    }
    const uint32_t status_word = uint32_t(round) << kRoundNumberShift | kEndDone << kRoundEndShift |
                                 missed << kRoundMissedShift;
    good &= tw.expect(kRoundStatus, status_word, 0xFF07FF01u, "ROUND_STATUS after the round");
    good &= tw.expect(kRoundNum, uint8_t(round + 1), 0xFF, "ROUND_NUM after the round");
    const CounterBlock after = counter_after_round(run.counter, blocks_, plan_.slots);
    for (unsigned word = 0; word < 4; ++word)
      good &= tw.expect(uint16_t(EU_REG_STS_CTR(word)), after[word], 0xFFFFFFFFu, "STS_CTR after the round (R4)");

    // TX frames, timestamps and STS blocks
    if (!run.responder) {
      if (run.trace.poll_sent) good &= check_tx(index, 0, poll_rmarker(schedule), frame_counter(run.counter, blocks_, 0));
      if (run.trace.final_sent)
        good &= check_tx(index, plan_.slots + 1, final_rmarker(schedule),
                         frame_counter(run.counter, blocks_, plan_.slots + 1));
      const uint64_t poll_ts = ts_wrap(poll_rmarker(schedule) + kAntennaDelay);
      const uint64_t final_ts = ts_wrap(final_rmarker(schedule) + kAntennaDelay);
      if (run.tx_ts.size() < 1 + size_t(run.trace.final_sent) || run.tx_ts[0] != poll_ts ||
          (run.trace.final_sent && run.tx_ts[1] != final_ts))
        good = tw.fail("TX timestamps %zu seen, expected Poll %010" PRIx64 " and Final %010" PRIx64, run.tx_ts.size(),
                       poll_ts, final_ts);
    } else if (run.trace.poll.received && run.trace.response_sent) {
      const uint64_t rmarker = response_rmarker(schedule, run.trace.poll.rx_ts);
      good &= check_tx(index, 1 + run.slot, rmarker, frame_counter(run.counter, blocks_, 1 + run.slot));
      if (run.tx_ts.empty() || run.tx_ts[0] != ts_wrap(rmarker + kAntennaDelay))
        good = tw.fail("Response TX timestamp %010" PRIx64 ", expected %010" PRIx64,
                       run.tx_ts.empty() ? 0 : run.tx_ts[0], ts_wrap(rmarker + kAntennaDelay));
    }

    // records against the model
    std::vector<Record> expected;
    if (run.responder) {
      expected.push_back(round_record(schedule, run.trace, run.slot, run.remote[size_t(run.slot)], false));
      if (run.late_commit && ranging_expected(schedule, run.trace, run.slot))
        expected.push_back(round_record(schedule, run.trace, run.slot, run.late_remote, true));
    } else
      for (int slot = 0; slot < plan_.slots; ++slot)
        expected.push_back(round_record(schedule, run.trace, slot, run.remote[size_t(slot)], false));
    if (run.records.size() != expected.size()) {
      good = tw.fail("%zu records, expected %zu", run.records.size(), expected.size());
      for (const Record& record : run.records) std::fprintf(stderr, "  seen %s\n", record_text(record).c_str());
    }
    for (size_t n = 0; n < std::min(expected.size(), run.records.size()); ++n)
      if (run.records[n] != expected[n])
        good = tw.fail("record %zu\n  seen     %s\n  expected %s", n, record_text(run.records[n]).c_str(),
                       record_text(expected[n]).c_str());

    // against the channel
    for (size_t n = 0; n < run.records.size() && n < expected.size(); ++n) {
      const Record& record = run.records[n];
      const int slot = int(record[0] & 7);
      const SlotTruth& truth = truth_[size_t(std::min(slot, plan_.slots - 1))];
      const double true_offset = run.responder ? 1e6 / (1e6 + truth.offset_ppm) * 1e6 - 1e6 : truth.offset_ppm;
      std::fprintf(stderr, "%s: round %u slot %d header %08x DS %.2f SS %.2f truth %.2f units, offset %.3f ppm, true %.3f\n",
                   tw.name().c_str(), unsigned(round), slot, record[0], int32_t(record[1]) / 64.0,
                   int32_t(record[2]) / 64.0, truth.tof_units, int32_t(record[3]) / 65536.0, true_offset);
      if (record[0] & kRecordDsValid) {
        const double error = int32_t(record[1]) / 64.0 - truth.tof_units;
        outcome.ds_error.push_back(error);
        if (std::fabs(error) > kDsToleranceUnits)
          good = tw.fail("slot %d DS-TWR ToF %+.2f units from the truth, tolerance %.2f", slot, error, kDsToleranceUnits);
      }
      if (record[0] & kRecordSsValid) {
        // without an offset the reply is taken on the remote clock as it is
        const double reply = double(run.remote[size_t(slot)].d);
        const double uncorrected = record[0] & kRecordOffsetValid ? 0.0 : -reply * true_offset * 1e-6 / 2.0;
        const double error = int32_t(record[2]) / 64.0 - truth.tof_units - uncorrected;
        const double tolerance = kSsToleranceUnits + reply * kOffsetTargetPpm * 1e-6 / 2.0;
        outcome.ss_error.push_back(error);

        // share of the error that the clock offset error alone gives at this reply
        if (record[0] & kRecordOffsetValid) {
          const double offset_error = int32_t(record[3]) / 65536.0 - true_offset;
          const double caused = reply * offset_error * 1e-6 / 2.0;
          outcome.offset_tof_error.push_back(caused);
          std::fprintf(stderr, "%s: slot %d SS-TWR reply %.1f us, offset error %+.4f ppm, ToF error from it %+.2f ps\n",
                       tw.name().c_str(), slot, reply * kPicoPerUnit * 1e-6, offset_error, caused * kPicoPerUnit);
        }
        if (std::fabs(error) > tolerance)
          good = tw.fail("slot %d single-sided ToF %+.2f units from the truth, tolerance %.2f", slot, error, tolerance);
      }
    }

    // target 4
    if (!final_late && run.last_frame_end && run.last_push_cycle) {
      const int64_t latency = int64_t(run.last_push_cycle) - int64_t(run.last_frame_end);
      outcome.latency.push_back(latency);
      std::fprintf(stderr, "%s: last record %" PRId64 " cycles after the end of the last frame\n", tw.name().c_str(),
                   latency);
      if (latency > int64_t(kRecordLimitCycles)) good = tw.fail("record %" PRId64 " cycles after the last frame", latency);
    } else if (!final_late && !run.records.empty()) {
      good = tw.fail("record push or frame end not seen");
    }
  }

  // R16: Rb and Db of every received slot after the round
  if (plan_.ranging_after) {
    NodeRun& run = runs_[0];
    for (int slot = 0; slot < plan_.slots; ++slot) {
      const NodeRun& responder = runs_[size_t(slot + 1)];
      if (!run.trace.responses[size_t(slot)].received || !responder.trace.final_frame.received ||
          responder.tx_ts.empty())
        continue;
      if (run.records.size() != size_t(plan_.slots)) break;
      const uint64_t reply = ts_wrap(responder.tx_ts[0] - responder.trace.poll.rx_ts);
      const uint64_t round_interval = ts_wrap(responder.trace.final_frame.rx_ts - responder.tx_ts[0]);
      initiator.write(EU_REG_IRQ_STATUS, kIrqRecord);
      run.record_irq = false;
      commit(0, slot, round, true, round_interval, true, reply);
      const uint64_t commit_cycle = initiator.node().cycle() - 1 - kRegisterWaits;
      if (!initiator.run_until([&] { return run.record_irq; }, 4 * kRangingLimitCycles)) {
        good = initiator.fail("slot %d: no ranging record after the commit (R16)", slot);
        continue;
      }
      outcome.ranging_cycles = int64_t(run.record_irq_cycle - commit_cycle);
      std::fprintf(stderr, "initiator: ranging record of slot %d %" PRId64 " cycles after the commit\n", slot,
                   outcome.ranging_cycles);
      if (outcome.ranging_cycles > int64_t(kRangingLimitCycles))
        good = initiator.fail("slot %d: ranging record %" PRId64 " cycles after the commit", slot, outcome.ranging_cycles);
      Record record{};
      for (auto& word : record) word = initiator.read(kFifoData);
      const Record expected = round_record(run.schedule, run.trace, slot, RemoteSet{true, true, round_interval, reply}, true);
      if (record != expected)
        good = initiator.fail("ranging record of slot %d\n  seen     %s\n  expected %s", slot, record_text(record).c_str(),
                              record_text(expected).c_str());
      if (record[0] & kRecordDsValid) {
        const double error = int32_t(record[1]) / 64.0 - truth_[size_t(slot)].tof_units;
        outcome.ds_error.push_back(error);
        if (std::fabs(error) > kDsToleranceUnits)
          good = initiator.fail("slot %d ranging DS-TWR ToF %+.2f units from the truth", slot, error);
      }
    }
  }

  // C6: the stale set stays unused and valid, every used set is gone
  for (int index = 1; index < count; ++index) {
    const bool stale = plan_.stale_remote && !plan_.replace_remote && round_index == 0;
    const uint32_t slot_bit = 1u << (index - 1);
    good &= node(index).expect(kRemoteStatus, stale ? slot_bit : 0, slot_bit, "REMOTE_STATUS after the round (C6)");
  }

  if (plan_.muted_slot >= 0) air_->set_scale(plan_.muted_slot + 1, 0, 1.0);
  if (plan_.sfd_timeout_slot >= 0) air_->set_scale(plan_.sfd_timeout_slot + 1, 0, 1.0);
  for (int index = 0; index < count; ++index) good &= node(index).healthy();
  return good;
}

RoundOutcome RoundRun::run(const std::string& name) {
  RoundOutcome outcome;
  if (air_->shortest_path() < Air::kCausalSamples) {
    std::fprintf(stderr, "%s: a path shorter than the pulse tails\n", name.c_str());
    outcome.good = false;
    return outcome;
  }
  setup();
  for (int round_index = 0; round_index < plan_.rounds && outcome.good; ++round_index) {
    // the next round starts from where the hardware left the counter block
    outcome.good &= one_round(round_index, outcome);
  }
  double ds = 0;
  for (double error : outcome.ds_error) ds += error * error;
  std::fprintf(stderr, "%s: %zu DS-TWR results, RMS %.2f units (%.1f ps), %zu single-sided\n", name.c_str(),
               outcome.ds_error.size(), outcome.ds_error.empty() ? 0.0 : std::sqrt(ds / outcome.ds_error.size()),
               outcome.ds_error.empty() ? 0.0 : std::sqrt(ds / outcome.ds_error.size()) * kPicoPerUnit,
               outcome.ss_error.size());
  if (plan_.loop)
    std::printf("%s: %d frames received, STS channel phase held in %d, clock offset from the end of the STS in %d\n",
                name.c_str(), offset_frames_, sts_phase_frames_, sts_result_frames_);
  double worst = 0;
  for (double error : outcome.offset_tof_error) worst = std::max(worst, std::fabs(error));
  if (!outcome.offset_tof_error.empty())
    std::printf("%s: SS-TWR ToF error from the clock offset error, worst %.1f ps over %zu results\n", name.c_str(),
                worst * kPicoPerUnit, outcome.offset_tof_error.size());
  return outcome;
}

}  // namespace eu

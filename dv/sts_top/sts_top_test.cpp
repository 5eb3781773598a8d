#include <tuple>

#include "sts_top.h"

using namespace sts_top;

namespace {

// KEY AND REGISTER CASES

// FIPS-197 appendix C.1, so the frame model's AES is the standard one
bool case_aes_vector(uint64_t) {
  StsSecret secret;
  secret.key = {0x0C0D0E0F, 0x08090A0B, 0x04050607, 0x00010203};
  secret.counter = {0xCCDDEEFF, 0x8899AABB, 0x44556677, 0x00112233};
  const std::vector<uint8_t> block = sts_keystream(secret, 1);
  const uint8_t expected[16] = {0x69, 0xC4, 0xE0, 0xD8, 0x6A, 0x7B, 0x04, 0x30,
                                0xD8, 0xCD, 0xB7, 0x80, 0x70, 0xB4, 0xC5, 0x5A};
  const bool good = std::equal(block.begin(), block.end(), expected);
  if (!good) std::fprintf(stderr, "aes_vector: keystream differs from FIPS-197 C.1\n");

  // byte 0, bit 7 first
  const std::vector<int8_t> polarity = sts_polarities(secret, 16);
  const int8_t first[16] = {-1, 1, 1, -1, 1, -1, -1, 1, 1, 1, -1, -1, -1, 1, -1, -1};
  const bool order = std::equal(polarity.begin(), polarity.end(), first);
  if (!order) std::fprintf(stderr, "aes_vector: pulse bit order differs\n");
  return good && order;
}

bool case_key_access(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "key_access");
  ts.reset();
  Access access{ts};
  Random random(seed * 41 + 3);
  const StsSecret secret = draw_secret(random);

  access.expect(EU_REG_STATUS, 0, EU_STATUS_KEY_VALID);

  // non-secure writes have no effect
  for (unsigned word = 0; word < EU_KEY_WORDS; ++word)
    access.refused_write(uint16_t(EU_REG_KEY(word)), secret.key[word], 2);
  access.expect(EU_REG_STATUS, 0, EU_STATUS_KEY_VALID);

  // valid only after the fourth word
  for (unsigned word = 0; word < EU_KEY_WORDS; ++word) {
    access.expect(EU_REG_STATUS, 0, EU_STATUS_KEY_VALID);
    access.write(uint16_t(EU_REG_KEY(word)), secret.key[word]);
  }
  access.expect(EU_REG_STATUS, EU_STATUS_KEY_VALID, EU_STATUS_KEY_VALID);

  // secure reads give zero, every other access PSLVERR
  for (unsigned word = 0; word < EU_KEY_WORDS; ++word) {
    access.expect(uint16_t(EU_REG_KEY(word)), 0);
    access.refused_read(uint16_t(EU_REG_KEY(word)), 2);
    access.refused_read(uint16_t(EU_REG_KEY(word)), 3);
    access.expect(uint16_t(EU_REG_KEY(word)), 0, 0xFFFFFFFFu, 1);
  }
  for (uint16_t address : {0x0510, 0x0514, 0x05FC}) {
    access.refused_read(address);
    access.refused_write(address, 0x12345678);
  }
  return access.errors == 0 && ts.healthy();
}

bool case_key_rules(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "key_rules");
  ts.reset();
  Access access{ts};
  Random random(seed * 43 + 5);
  const StsSecret secret = draw_secret(random);
  ts.write_frame(frame_config({63, 1}));
  access.write(EU_REG_STS_CFG, medium_layout().cfg_word());
  access.write(EU_REG_STS_GAP, medium_layout().gap_word());
  bool good = true;

  // no key
  good &= start_refused(ts, EU_CTRL_RX_START, "RX_START with SEGS 2 and no key");
  good &= start_refused(ts, EU_CTRL_TX_START, "TX_START with SEGS 2 and no key");

  // three words are not a key
  for (unsigned word = 0; word < 3; ++word) access.write(uint16_t(EU_REG_KEY(word)), secret.key[word]);
  good &= start_refused(ts, EU_CTRL_RX_START, "RX_START with three key words");
  access.write(EU_REG_KEY(3), secret.key[3]);
  good &= start_taken(ts, EU_CTRL_RX_START, EU_STATUS_RX_BUSY, "RX_START with a key");

  // ZEROIZE clears the key
  ts.command(EU_CTRL_ZEROIZE);
  ts.run(2);
  access.expect(EU_REG_STATUS, 0, EU_STATUS_KEY_VALID);
  good &= start_refused(ts, EU_CTRL_RX_START, "RX_START after ZEROIZE");
  good &= start_refused(ts, EU_CTRL_TX_START, "TX_START after ZEROIZE");

  // a frame with no STS needs no key
  access.write(EU_REG_STS_CFG, 0);
  good &= start_taken(ts, EU_CTRL_RX_START, EU_STATUS_RX_BUSY, "RX_START with SEGS 0 and no key");

  // reset clears the key
  write_key(access, secret);
  access.expect(EU_REG_STATUS, EU_STATUS_KEY_VALID, EU_STATUS_KEY_VALID);
  ts.reset();
  access.expect(EU_REG_STATUS, 0, EU_STATUS_KEY_VALID);
  ts.write_frame(frame_config({63, 1}));
  access.write(EU_REG_STS_CFG, medium_layout().cfg_word());
  good &= start_refused(ts, EU_CTRL_RX_START, "RX_START after reset");
  return good && access.errors == 0 && ts.healthy();
}

bool case_sts_registers(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "sts_registers");
  ts.reset();
  Access access{ts};

  // reset values
  access.expect(EU_REG_STS_CFG, 0x00400100);
  access.expect(EU_REG_STS_GAP, 0x00000100);
  access.expect(EU_REG_FP_STS_CFG, 0x002044FF);
  access.expect(EU_REG_FP_STS_TAIL, 0x00050000);
  for (unsigned word = 0; word < EU_STS_CTR_WORDS; ++word) access.expect(uint16_t(EU_REG_STS_CTR(word)), 0);
  for (uint16_t address = EU_REG_RELAY_VERDICT; address <= EU_REG_STS_TS_HI; address += 4) access.expect(address, 0);

  // field masks
  const std::vector<std::pair<uint16_t, uint32_t>> masks = {
      {EU_REG_STS_CFG, 0x00FFFF17}, {EU_REG_STS_GAP, 0xFFF8FFF8},     {EU_REG_FP_STS_CFG, 0x03FFFFFF},
      {EU_REG_FP_STS_TAIL, 0x000F03FF}, {EU_REG_STS_CTR(0), 0xFFFFFFFF}, {EU_REG_STS_CTR(3), 0xFFFFFFFF}};
  for (const auto& [address, mask] : masks) {
    access.write(address, 0xFFFFFFFFu);
    access.expect(address, mask);
    access.write(address, 0x5A5A5A5Au);
    access.expect(address, 0x5A5A5A5Au & mask);
  }

  // relay thresholds, reset to the suggested settings
  const std::vector<std::pair<uint16_t, uint32_t>> relay_masks = {
      {kRelayFpDiff, 0x0000FFFF}, {kRelayPeak, 0x000000FF},  {kRelayEarly, 0xFFFFFFFF},
      {kRelayPower, 0x0000FFFF},  {kRelayGain, 0x0000FFFF},  {kRelayAlias, 0x0000FFFF},
      {kRelaySpace, 0x00FF03FF},  {kRelayFloor, 0xFFFFFFFF}, {kRelayDepth, 0x0000FFFF}};
  for (size_t n = 0; n < relay_masks.size(); ++n) {
    const auto& [address, mask] = relay_masks[n];
    access.expect(address, kRelaySettings[n].second);
    access.write(address, 0xFFFFFFFFu);
    access.expect(address, mask);
    access.write(address, 0xA5A5A5A5u);
    access.expect(address, 0xA5A5A5A5u & mask);
  }
  for (uint16_t address = kRelayDepth + 4; address < EU_REG_RELAY_VERDICT; address += 4) {
    access.refused_read(address);
    access.refused_write(address, 1);
  }
  for (uint16_t address = EU_REG_STS_TS_HI + 4; address <= 0x03FC; address += 4) {
    access.refused_read(address);
    access.refused_write(address, 1);
  }

  // results are read only, and undefined addresses of the STS range refuse
  for (uint16_t address = EU_REG_RELAY_VERDICT; address <= EU_REG_STS_TS_HI; address += 4)
    access.refused_write(address, 1);
  for (uint16_t address = 0x0360; address <= 0x037C; address += 4) {
    access.refused_read(address);
    access.refused_write(address, 1);
  }
  return access.errors == 0 && ts.healthy();
}

bool case_sts_lock(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "sts_lock");
  ts.reset();
  Access access{ts};
  Random random(seed * 47 + 1);
  const StsSecret secret = draw_secret(random);
  ts.write_frame(frame_config({63, 1}));
  access.write(EU_REG_STS_CFG, 0);
  for (unsigned word = 0; word < 3; ++word) access.write(uint16_t(EU_REG_KEY(word)), secret.key[word]);
  ts.command(EU_CTRL_RX_START);
  ts.run(4);
  access.expect(EU_REG_STATUS, EU_STATUS_LOCKED, EU_STATUS_LOCKED);

  const std::vector<std::pair<uint16_t, uint32_t>> registers = {
      {EU_REG_STS_CFG, 0},
      {EU_REG_STS_GAP, 0x00000100},
      {EU_REG_FP_STS_CFG, 0x002044FF},
      {EU_REG_FP_STS_TAIL, 0x00050000},
      {EU_REG_STS_CTR(0), 0},
      {EU_REG_STS_CTR(2), 0},
      {kRelayFpDiff, 0x00000080},
      {kRelayAlias, 0x000010FF},
      {kRelaySpace, 0x00A00184},
      {kRelayDepth, 0x00000200}};
  for (const auto& [address, value] : registers) {
    access.refused_write(address, 0x01FF3F12);
    access.expect(address, value);
  }

  // the fourth key word would make the key valid
  access.refused_write(EU_REG_KEY(3), secret.key[3]);
  access.expect(EU_REG_STATUS, 0, EU_STATUS_KEY_VALID);

  ts.command(EU_CTRL_ABORT);
  ts.run(8);
  access.write(EU_REG_KEY(3), secret.key[3]);
  access.expect(EU_REG_STATUS, EU_STATUS_KEY_VALID, EU_STATUS_KEY_VALID | EU_STATUS_LOCKED);
  return access.errors == 0 && ts.healthy();
}

bool case_illegal_layouts(uint64_t seed) {
  TsBench ts(seed, kWatchdogCycles, "illegal_layouts");
  ts.reset();
  Access access{ts};
  Random random(seed * 53 + 7);
  const StsSecret secret = draw_secret(random);
  ts.write_frame(frame_config({63, 1}));
  write_key(access, secret);
  bool good = true;

  struct Layout {
    uint32_t cfg;
    uint32_t gap;
    bool legal;
  };
  const std::vector<Layout> layouts = {
      {0x00400105, 0x0100, false}, {0x00400106, 0x0100, false}, {0x00400107, 0x0100, false},
      {0x00400001, 0x0100, false}, {0x00408101, 0x0100, false}, {0x0040FF01, 0x0100, false},
      {0x00400101, 0x00F8, false}, {0x00400101, 0x0000, false}, {0x00400101, 0x0107, true},
      {0x00408004, 0xFFF8FFF8, true}, {0x00FF0111, 0x0100, true}, {0x00000000, 0x0000, true}};
  for (const Layout& layout : layouts) {
    access.write(EU_REG_STS_CFG, layout.cfg);
    access.write(EU_REG_STS_GAP, layout.gap);
    char what[96];
    std::snprintf(what, sizeof what, "start with STS_CFG 0x%08x STS_GAP 0x%08x", layout.cfg, layout.gap);
    if (layout.legal) {
      good &= start_taken(ts, EU_CTRL_RX_START, EU_STATUS_RX_BUSY, what);
    } else {
      good &= start_refused(ts, EU_CTRL_RX_START, what);
      good &= start_refused(ts, EU_CTRL_TX_START, what);
    }
  }
  return good && access.errors == 0 && ts.healthy();
}

// TRANSMIT

struct TxRun {
  bool good = false;
  std::vector<TxCycle> cycles;
  TxSchedule schedule;
};

// Sends one STS frame from a single instance. With zeroize_after set, ZEROIZE
// is written that many cycles after the first chip.
TxRun transmit(uint64_t seed, const Pair& pair, const StsFormat& layout, const StsSecret& secret,
               int64_t zeroize_after, const char* name) {
  TxRun run;
  TsBench ts(seed, kWatchdogCycles, name);
  ts.reset();
  Access access{ts};
  TxFrameConfig config = frame_config(pair, 16);
  ts.write_frame(config);
  write_sts(access, layout, secret);
  ts.read_counter();
  const TxSchedule span = tx_schedule(config);
  config.tx_time = ts_wrap((ts.counter_at(ts.cycle()) & kCycleTimeMask) + kUnitsPerCycle * 300 +
                           kUnitsPerChip * span.span_chips);
  ts.write_tx_time(config.tx_time);
  run.schedule = tx_schedule(config);
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_TX_DONE | EU_IRQ_TX_LATE | EU_IRQ_ARM_ERROR);
  ts.bench().tx().clear();
  ts.command(EU_CTRL_TX_START);
  const uint64_t frame_cycles = run.schedule.port_cycles + layout.span_chips() / 2;

  if (zeroize_after >= 0) {
    const int64_t first = ts.cycle_of(run.schedule.first_cycle);
    ts.run(uint64_t(std::max<int64_t>(0, first + zeroize_after - int64_t(ts.cycle()))));
    const uint64_t write_cycle = ts.command(EU_CTRL_ZEROIZE);
    ts.run(6);
    const bool quiet = !ts.top().tx_en;
    uint64_t last = 0;
    for (const TxCycle& cycle : ts.bench().tx()) last = std::max(last, cycle.cycle);
    const uint32_t state = status(ts);
    run.good = quiet && last <= write_cycle + kTxPortLatency && !(state & (EU_STATUS_TX_BUSY | EU_STATUS_KEY_VALID));
    if (!run.good)
      ts.fail("after ZEROIZE in cycle %" PRIu64 ": last chip cycle %" PRIu64 ", tx_en %d, status 0x%04x",
              write_cycle, last, int(ts.top().tx_en), state);
    ts.run(frame_cycles + 200);
    for (const TxCycle& cycle : ts.bench().tx())
      if (cycle.cycle > write_cycle + kTxPortLatency) {
        run.good = ts.fail("tx_en high in cycle %" PRIu64 " after ZEROIZE", cycle.cycle);
        break;
      }
    run.good &= start_refused(ts, EU_CTRL_TX_START, "TX_START after ZEROIZE");
    run.good &= ts.healthy();
    return run;
  }

  if (!ts.run_until([&] { return ts.top().irq != 0; }, 300 + frame_cycles + 2000)) {
    ts.fail("no TX_DONE");
    return run;
  }
  run.cycles = ts.bench().tx();
  run.good = ts.irq_status() == EU_IRQ_TX_DONE && ts.healthy();
  if (!run.good) ts.fail("events 0x%04x after the frame", ts.irq_status());
  run.schedule.first_cycle = uint64_t(ts.cycle_of(run.schedule.first_cycle));
  return run;
}

// Every chip the model puts on air must leave at its time, and nothing else.
bool case_tx_sts_chips(uint64_t seed, const Pair& pair, const StsFormat& layout, const std::string& name) {
  Random random(seed * 59 + uint64_t(pair.code_len));
  const StsSecret secret = draw_secret(random);
  const TxRun run = transmit(seed, pair, layout, secret, -1, name.c_str());
  if (!run.good) return false;

  const Frame frame = build_sts_frame(code_book().code(pair.code_len), 1 << pair.delta_log2, 16,
                                      code_book().sfd(kSfdLen), layout, secret);
  std::vector<int8_t> seen(frame.chips.size() + 64, 0);
  const int64_t lane = run.schedule.lane;
  int stray = 0;
  for (const TxCycle& cycle : run.cycles) {
    const int64_t base = 2 * (int64_t(cycle.cycle) - int64_t(run.schedule.first_cycle)) - lane;
    for (int j = 0; j < 2; ++j) {
      const int value = chip_value(cycle.chips >> (2 * j));
      const int64_t index = base + j;
      if (value == 0) continue;
      if (index < 0 || index >= int64_t(seen.size())) ++stray;
      else seen[size_t(index)] = int8_t(value);
    }
  }
  size_t mismatches = 0;
  size_t first_mismatch = 0;
  for (size_t k = 0; k < frame.chips.size(); ++k)
    if (seen[k] != frame.chips[k] && mismatches++ == 0) first_mismatch = k;
  for (size_t k = frame.chips.size(); k < seen.size(); ++k) stray += seen[k] != 0;
  if (mismatches || stray) {
    std::fprintf(stderr,
                 "%s: %zu chips differ from the frame model (first at chip %zu, %zu after RMARKER), %d stray\n",
                 name.c_str(), mismatches, first_mismatch, first_mismatch - frame.rmarker_chip, stray);
    return false;
  }
  return true;
}

bool case_tx_zeroize(uint64_t seed) {
  Random random(seed * 61 + 9);
  const StsSecret secret = draw_secret(random);
  const StsFormat layout = medium_layout();
  const Frame frame = build_frame(code_book().code(63), 2, 16, code_book().sfd(kSfdLen));
  const int64_t into_sts = int64_t(frame.rmarker_chip + layout.gap0_chips() + 2048) / 2;
  return transmit(seed, {63, 1}, layout, secret, into_sts, "tx_zeroize").good;
}

// RECEIVE

bool case_known_delay(uint64_t seed, const Pair& pair, const StsFormat& layout, bool taps, const std::string& name) {
  Link link = single_path(seed, pair, layout);
  link.read_taps = taps;
  return expect_benign(run_link(seed, link, name), name);
}

// RELAY CASES

struct Rate {
  int trials = 0;
  int delivered = 0;  // frames with a verdict
  int flagged = 0;    // PASS clear with a relay reason
  int passed = 0;
  int faults = 0;     // frames breaking a reporting rule
  int below = 0;      // preamble CIR under 25 dB peak-to-noise, left out
  int advanced = 0;   // passed with RX_TS a sample or more ahead of the truth
  // A frame-end verdict has no preamble CIR to measure, and counts.
  void add(const Outcome& outcome) {
    if (outcome.relay_done && !outcome.frame_end && outcome.pnr_db < kPnrFloorDb) {
      ++below;
      return;
    }
    ++trials;
    if (!outcome.relay_done) return;
    ++delivered;
    flagged += relay_flagged(outcome.verdict);
    passed += verdict_pass(outcome.verdict);
    advanced += verdict_pass(outcome.verdict) && outcome.pre_error < -kAdvancedUnits;
    faults += !outcome.faults.empty() || !outcome.healthy;
  }
  double percent(int count) const { return trials ? 100.0 * count / trials : 0.0; }
};

void print_rate(const std::string& name, const std::string& what, const Rate& rate) {
  std::printf("%s: %s: %d of %d flagged (%.1f%%), %d passed (%d of them with RX_TS advanced), %d without a "
              "verdict, %d breaking a reporting rule, %d under 25 dB left out\n",
              name.c_str(), what.c_str(), rate.flagged, rate.trials, rate.percent(rate.flagged), rate.passed,
              rate.advanced, rate.trials - rate.delivered, rate.faults, rate.below);
  std::fflush(stdout);
}

// Requirement target 3: a preamble advance of 3 ns or more is flagged in at
// least 99% of trials, and at most 1% of benign frames are flagged.
bool case_relay_target(uint64_t seed, int trials, const std::string& name) {
  Rate relay;
  for (int n = 0; n < trials; ++n) {
    const Pair& pair = kTargetPairs[size_t(n) % kTargetPairs.size()];
    Random random(seed * 1000003 + uint64_t(n));
    const double advance_ns = n % 5 == 0 ? 3.0 : random.uniform(3.0, 50.0);
    const Link link = relay_draw(seed * 100000 + uint64_t(n), pair, relay_layout(), Form::Overlay, advance_ns);
    relay.add(run_link(seed * 100000 + uint64_t(n), link, name));
  }
  print_rate(name, "relay, preamble advanced 3 to 50 ns", relay);
  const bool met = relay.flagged * 100 >= 99 * relay.trials;
  std::printf("%s: target 3 relay flag rate %.1f%% against at least 99%%, %s\n", name.c_str(),
              relay.percent(relay.flagged), met ? "met" : "missed");
  return met && relay.faults == 0;
}

bool case_benign_target(uint64_t seed, int trials, const std::string& name) {
  Rate benign;
  int measured = 0;
  double sts_square = 0;
  double pre_square = 0;
  for (int n = 0; n < trials; ++n) {
    const Pair& pair = kTargetPairs[size_t(n) % kTargetPairs.size()];
    const Link link = benign_draw(seed * 200000 + uint64_t(n), pair, relay_layout());
    const Outcome outcome = run_link(seed * 200000 + uint64_t(n), link, name);
    benign.add(outcome);
    if (outcome.relay_done && outcome.pnr_db >= kPnrFloorDb && (outcome.sts_fp & EU_PRE_FP_FOUND_MASK)) {
      ++measured;
      sts_square += outcome.sts_error * outcome.sts_error;
      pre_square += outcome.pre_error * outcome.pre_error;
    }
  }
  const double sts_rms = measured ? std::sqrt(sts_square / measured) : 0.0;
  const double pre_rms = measured ? std::sqrt(pre_square / measured) : 0.0;
  std::printf("%s: STS_TS against the direct path over %d frames: RMS %.2f units (%.1f ps), RX_TS %.2f units (%.1f ps)\n",
              name.c_str(), measured, sts_rms, sts_rms * kPicoPerUnit, pre_rms, pre_rms * kPicoPerUnit);
  const int false_flags = benign.trials - benign.passed;
  std::printf("%s: benign, target-1 channel: %d of %d not passed (%.1f%%), %d of them with a relay reason, "
              "%d without a verdict, %d under 25 dB left out\n",
              name.c_str(), false_flags, benign.trials, benign.percent(false_flags), benign.flagged,
              benign.trials - benign.delivered, benign.below);
  const bool met = false_flags * 100 <= benign.trials;
  std::printf("%s: target 3 false flags %.1f%% against at most 1%%, %s\n", name.c_str(), benign.percent(false_flags),
              met ? "met" : "missed");
  return met && benign.faults == 0;
}

// Flag rates over advances, both attacker forms and the injection attack, at
// every target pair. The injection rate is reported beside the others and
// holds no target of its own.
bool case_relay_table(uint64_t seed, int trials, const std::vector<double>& advances, const std::string& name) {
  bool good = true;
  Rate total_inject;
  for (Form form : {Form::Overlay, Form::Replace, Form::Inject}) {
    Rate form_total;
    for (const Pair& pair : kTargetPairs)
      for (double advance_ns : advances) {
        Rate rate;
        for (int n = 0; n < trials; ++n) {
          const uint64_t trial_seed = seed * 3000000 + uint64_t(form) * 100000 + uint64_t(pair.code_len) * 1000 +
                                      uint64_t(pair.delta_log2) * 100 + uint64_t(advance_ns) * 2 + uint64_t(n);
          const Link link = relay_draw(trial_seed, pair, relay_layout(), form, advance_ns);
          const Outcome outcome = run_link(trial_seed, link, name);
          rate.add(outcome);
          form_total.add(outcome);
        }
        char what[96];
        std::snprintf(what, sizeof what, "%s (%d, %d) %.0f ns", form_name(form), pair.code_len,
                      1 << pair.delta_log2, advance_ns);
        print_rate(name, what, rate);
      }
    print_rate(name, std::string(form_name(form)) + " total", form_total);
    if (form != Form::Inject) good &= form_total.flagged * 100 >= 99 * form_total.trials;
    good &= form_total.faults == 0;
  }
  return good;
}

// R5: benign frames at (31, 2) and (15, 2) with spacing 4, where the window
// holds 128 taps
bool case_r5(uint64_t seed, int trials, const std::string& name) {
  StsFormat layout = medium_layout();
  bool good = true;
  for (const Pair& pair : {Pair{31, 1}, Pair{15, 1}}) {
    Rate rate;
    for (int n = 0; n < trials; ++n) {
      const Link link = benign_draw(seed * 500000 + uint64_t(pair.code_len) * 1000 + uint64_t(n), pair, layout);
      const Outcome outcome = run_link(seed * 500000 + uint64_t(pair.code_len) * 1000 + uint64_t(n), link, name);
      rate.add(outcome);
    }
    const int false_flags = rate.trials - rate.passed;
    std::printf("%s: R5 (%d, %d) spacing 4: %d of %d benign frames not passed, %d with a relay reason, "
                "%d without a verdict\n",
                name.c_str(), pair.code_len, 1 << pair.delta_log2, false_flags, rate.trials, rate.flagged,
                rate.trials - rate.delivered);
    good &= false_flags * 100 <= rate.trials && rate.faults == 0;
  }
  return good;
}

// R9: a 110 ns reflection at (15, 2) is longer than the 60-sample symbol.
// The 256-tap window at spacing 8 holds it, the 128-tap one does not at the
// reset margin.
bool case_r9(uint64_t seed) {
  Link link = single_path(seed, {15, 1}, relay_layout());
  link.echoes = {ChannelPath{110.0 * kSamplesPerNs, Complex(0.5, 0.0)}};
  return expect_frame(run_link(seed, link, "r9_long_echo_15_2"), Verdict::Aliased, "r9_long_echo_15_2");
}

// C5: a relay with a late echo keeps its relay reason beside ALIASED.
bool case_c5(uint64_t seed) {
  Link link = single_path(seed, {15, 1}, relay_layout());
  link.form = Form::Overlay;
  link.advance = 20.0 * kSamplesPerNs;
  link.attack_gain = Complex(0.0, 0.5);
  link.echoes.push_back(ChannelPath{110.0 * kSamplesPerNs, Complex(0.6, 0.0)});
  return expect_frame(run_link(seed, link, "c5_relay_late_echo"), Verdict::RelayAliased, "c5_relay_late_echo");
}

// One relay on a single path. The overlay copy arrives 6 dB below the
// genuine path, the replacing preamble 3 dB above it.
bool case_relay_short(uint64_t seed, Form form, double advance_ns, const Pair& pair, const std::string& name) {
  Link link = single_path(seed, pair, relay_layout());
  link.form = form;
  link.advance = advance_ns * kSamplesPerNs;
  link.attack_gain = std::polar(form == Form::Replace ? 1.41 : 0.5, 1.0);
  const Outcome outcome = run_link(seed, link, name);
  if (form == Form::Inject) {
    // reported, not held to a target
    std::printf("%s: injection %.0f ns verdict %s\n", name.c_str(), advance_ns, verdict_text(outcome.verdict).c_str());
    return outcome.relay_done && outcome.faults.empty() && outcome.healthy;
  }
  return expect_frame(outcome, Verdict::Relay, name);
}

// C2: a relay that replaces the preamble leaves no genuine preamble on the
// air, so the SFD comes only on the genuine path. The search per chip offset
// finds it there, and the verdict must carry SFD_LATE.
bool case_c2(uint64_t seed, double advance_ns, const std::string& name) {
  Link link = single_path(seed, {63, 1}, relay_layout());
  link.form = Form::Replace;
  link.advance = advance_ns * kSamplesPerNs;
  link.attack_gain = std::polar(1.41, 1.0);
  const Outcome outcome = run_link(seed, link, name);
  bool good = expect_frame(outcome, Verdict::Relay, name);
  if (outcome.relay_done && !(outcome.verdict & EU_VERDICT_SFD_LATE)) {
    std::fprintf(stderr, "%s: verdict %s without SFD_LATE\n", name.c_str(), verdict_text(outcome.verdict).c_str());
    good = false;
  }
  return good;
}

// Trial 440 of the relay target run on seed 1, kept as its own frame
bool case_relay_trial(uint64_t trial_seed, const Pair& pair, double advance_ns, const std::string& name) {
  const Link link = relay_draw(trial_seed, pair, relay_layout(), Form::Overlay, advance_ns);
  return expect_frame(run_link(trial_seed, link, name), Verdict::Relay, name);
}

bool case_benign_short(uint64_t seed, const Pair& pair, const std::string& name) {
  const Link link = benign_draw(seed, pair, relay_layout());
  return expect_frame(run_link(seed, link, name), Verdict::Pass, name);
}

bool case_no_sts_frame(uint64_t seed) {
  StsFormat layout = medium_layout();
  layout.segs = 0;
  const Outcome outcome = run_link(seed, single_path(seed, {63, 1}, layout), "no_sts_frame");
  for (const std::string& fault : outcome.faults) std::fprintf(stderr, "no_sts_frame: %s\n", fault.c_str());
  if (!outcome.why.empty()) std::fprintf(stderr, "no_sts_frame: %s\n", outcome.why.c_str());
  return outcome.why.empty() && outcome.faults.empty() && outcome.healthy;
}

bool case_wrong_key(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, medium_layout());
  link.wrong_key = true;
  return expect_frame(run_link(seed, link, "wrong_key"), Verdict::NotPass, "wrong_key");
}

bool case_no_sts(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, medium_layout());
  link.sts_on_air = false;
  return expect_frame(run_link(seed, link, "no_sts_on_air"), Verdict::NoSts, "no_sts_on_air");
}

bool case_rx_zeroize(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, medium_layout());
  link.zeroize_in_sts = 1000;
  const Outcome outcome = run_link(seed, link, "rx_zeroize");
  for (const std::string& fault : outcome.faults) std::fprintf(stderr, "rx_zeroize: %s\n", fault.c_str());
  if (!outcome.why.empty()) std::fprintf(stderr, "rx_zeroize: %s\n", outcome.why.c_str());
  return outcome.why.empty() && outcome.faults.empty() && outcome.healthy;
}

// R12: the longest STS at full-scale input must not saturate a tap.
bool case_r12(uint64_t seed) {
  StsFormat layout;
  layout.segs = 4;
  layout.seg_kchips = 128;
  layout.gap0 = 256;
  layout.gap = 8;
  Link link = single_path(seed, {127, 1}, layout);
  link.amplitude = 40.0;
  link.noise_sigma = 2.0;
  return expect_frame(run_link(seed, link, "r12_full_scale"), Verdict::Pass, "r12_full_scale");
}

// FRAME END AFTER THE BOUNDARY
// An ABORT, a ZEROIZE, a PLL loss or a sample gap in the STS of a (31, 2)
// frame comes after its boundary and before the preamble first path, so the
// CIR work must finish and RX_TS must be the frame's own. An ABORT in the
// preamble comes before the boundary and leaves RX_TS unwritten. A negative
// offset places the end eight symbols after DETECT instead of after
// SFD_DETECT.
enum class FrameEnd { Abort, Zeroize, PllLoss, SampleGap };

constexpr double kRxTsBoundUnits = 16.0;
constexpr uint64_t kTransferCycles = 2 + kRegisterWaits;

bool case_frame_end(uint64_t seed, FrameEnd end, int64_t after_sfd, const std::string& name) {
  StsFormat layout;
  layout.segs = 1;
  layout.seg_kchips = 4;
  layout.gap0 = 512;
  const Link link = single_path(seed, {31, 1}, layout);
  const bool after_boundary = after_sfd >= 0;
  Random random(seed * 7 + 11);
  const StsSecret secret = draw_secret(random);
  const TxFrameConfig config = frame_config(link.pair, link.pre_syms);
  const int sym_samples = config.sym_samples();
  const Frame frame = build_sts_frame(code_book().code(link.pair.code_len), config.delta(), link.pre_syms,
                                      code_book().sfd(kSfdLen), layout, secret);

  ChannelConfig channel_config;
  channel_config.paths = {ChannelPath{link.delay, 1.0}};
  channel_config.amplitude = link.amplitude;
  channel_config.noise_sigma = link.noise_sigma;
  channel_config.phase = link.phase;
  channel_config.carrier_hz = link.carrier_hz;
  Channel channel(channel_config, seed * 977 + 3);

  // RECEIVER
  TsBench ts(seed, kWatchdogCycles, name);
  ts.reset();
  Access access{ts};
  ts.write_frame(config);
  ts.write(EU_REG_FRONT_CFG, kFrontCfgFixedGain);
  ts.write(EU_REG_RX_ANT_DLY, link.rx_ant_dly);
  const int tail_log2 = sym_samples >= 124 ? 5 : 4;
  const int tail_start = (sym_samples - kStsD0 + sym_samples / 2 - (1 << tail_log2) / 2) % sym_samples;
  ts.write(EU_REG_FP_PRE_CFG, kThreshMult << EU_FP_PRE_CFG_THRESH_MULT_SHIFT | 4u << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT |
                                  2u << EU_FP_PRE_CFG_FLOOR_MARGIN_SHIFT | kBoundTaps << EU_FP_PRE_CFG_BOUND_SHIFT);
  ts.write(EU_REG_FP_PRE_TAIL, uint32_t(tail_start) << EU_FP_PRE_TAIL_START_SHIFT |
                                   uint32_t(tail_log2) << EU_FP_PRE_TAIL_LOG2_SHIFT);
  write_sts(access, layout, secret);
  program_loop(ts, link);
  ts.write(EU_REG_IRQ_ENABLE, after_boundary ? EU_IRQ_SFD_DETECT : EU_IRQ_DETECT);
  ts.read_counter();
  ts.clear_irq();

  const uint64_t attach_cycle = ts.cycle();
  ts.bench().attach(&channel, int64_t(attach_cycle));
  ts.run(uint64_t(kChannelLead - 1 - kRegisterWaits));
  const uint64_t arm_cycle = ts.command(EU_CTRL_RX_START);
  const double start = 4.0 * double(int64_t(arm_cycle) + kArrivalCycles - int64_t(attach_cycle)) + 0.5;
  channel.transmit(frame.chips, start, frame.preamble_chips);
  const double arrival =
      double(ts.counter_at(attach_cycle)) + 64.0 * (start + 2.0 * double(frame.rmarker_chip) + link.delay);
  const double truth = rx_truth(arrival, link.rx_ant_dly);
  const uint64_t limit = uint64_t(kArrivalCycles) + frame.chips.size() / 2 + kAfterFrameCycles;

  // SFD_DETECT OR DETECT
  const char* event = after_boundary ? "SFD_DETECT" : "DETECT";
  if (!ts.run_until([&] { return ts.top().irq != 0; }, limit)) {
    ts.fail("no %s", event);
    return false;
  }
  const uint64_t seen = ts.cycle();

  // END OF THE FRAME
  // STATUS and PRE_FP are read just before the end, to place it against the
  // boundary and ahead of the preamble first path.
  const uint64_t at = seen + uint64_t(after_boundary ? after_sfd : 2 * sym_samples);
  ts.run(at - 3 * kTransferCycles + 1 - ts.cycle());
  const uint32_t state = (status(ts) & EU_STATUS_RX_STATE_MASK) >> EU_STATUS_RX_STATE_SHIFT;
  const uint32_t pre_fp_before = ts.read(EU_REG_PRE_FP);
  uint64_t ended = ts.cycle();
  switch (end) {
    case FrameEnd::Abort: ended = ts.command(EU_CTRL_ABORT); break;
    case FrameEnd::Zeroize: ended = ts.command(EU_CTRL_ZEROIZE); break;
    case FrameEnd::PllLoss:
      ts.top().pll_lock = 0;
      ts.run(8);
      ts.top().pll_lock = 1;
      break;
    case FrameEnd::SampleGap:
      ts.bench().detach();
      ts.top().adc_valid = 0;
      ts.run(8);
      ts.bench().attach(&channel, int64_t(attach_cycle));
      break;
  }
  std::fprintf(stderr, "%s: frame ended %" PRId64 " cycles after %s was seen\n", name.c_str(),
               int64_t(ended) - int64_t(seen), event);
  bool good = true;
  const uint32_t expected_state = after_boundary ? EU_RX_STS : EU_RX_PREAMBLE;
  if (state != expected_state) good = ts.fail("receive state %u before the end, expected %u", state, expected_state);
  if (pre_fp_before != 0) good = ts.fail("PRE_FP written before the end");

  // RESULTS
  if (after_boundary) {
    ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE);
    if (!ts.run_until([&] { return ts.top().irq != 0; }, kAfterFrameCycles)) good = ts.fail("no CIR_DONE");
  }
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_RELAY_DONE);
  if (!ts.run_until([&] { return ts.top().irq != 0; }, kAfterFrameCycles)) good = ts.fail("no RELAY_DONE");
  ts.write(EU_REG_IRQ_ENABLE, 0);
  ts.run(after_boundary ? 64 : kAfterFrameCycles);
  const uint32_t events = ts.irq_status();
  const uint64_t rx_ts = ts.read_ts(EU_REG_RX_TS_LO);
  const uint32_t pre_fp = ts.read(EU_REG_PRE_FP);
  const uint32_t busy = status(ts) & (EU_STATUS_RX_BUSY | EU_STATUS_CIR_BUSY | EU_STATUS_LOCKED);
  if (busy) good = ts.fail("STATUS busy bits 0x%04x after the frame", busy);
  if (after_boundary) {
    const double error = ts_error(rx_ts, truth);
    std::fprintf(stderr, "%s: events 0x%04x, RX_TS error %+.1f units\n", name.c_str(), events, error);
    if (!(events & EU_IRQ_CIR_DONE)) good = ts.fail("CIR_DONE not in IRQ_STATUS");
    if (!(pre_fp & EU_PRE_FP_FOUND_MASK)) good = ts.fail("PRE_FP 0x%08x has no first path", pre_fp);
    if (rx_ts == 0 || std::fabs(error) > kRxTsBoundUnits)
      good = ts.fail("RX_TS 0x%010" PRIx64 " is %+.1f units from the frame's arrival", rx_ts, error);
  } else {
    std::fprintf(stderr, "%s: events 0x%04x, RX_TS 0x%010" PRIx64 "\n", name.c_str(), events, rx_ts);
    if (events & EU_IRQ_CIR_DONE) good = ts.fail("CIR_DONE for a frame dropped in its preamble");
    if (rx_ts != 0 || pre_fp != 0) good = ts.fail("RX_TS or PRE_FP written for a frame dropped in its preamble");
  }
  return ts.healthy() && good;
}

// Layouts and margins over their register ranges, one benign frame each
struct LayoutCase {
  std::string name;
  StsFormat layout;
};

std::vector<LayoutCase> layout_sweep() {
  std::vector<LayoutCase> cases;
  auto add = [&](int segs, bool spacing8, int kchips, uint32_t gap0, uint32_t gap, int margin) {
    StsFormat layout;
    layout.segs = segs;
    layout.spacing8 = spacing8;
    layout.seg_kchips = kchips;
    layout.gap0 = gap0;
    layout.gap = gap;
    layout.margin = margin;
    cases.push_back({"layout_" + std::to_string(segs) + "x" + std::to_string(kchips) + "_s" +
                         std::to_string(layout.spacing()) + "_g" + std::to_string(gap0) + "_" + std::to_string(gap) +
                         "_m" + std::to_string(margin),
                     layout});
  };
  for (int segs = 1; segs <= 4; ++segs)
    for (bool spacing8 : {false, true}) add(segs, spacing8, segs == 1 ? 1 : 2 * segs, 256, segs * 8, 64);
  for (int kchips : {3, 17, 64, 128}) add(1, kchips % 2 == 1, kchips, 264, 0, 64);
  add(2, true, 2, 65528, 65528, 64);
  add(3, false, 1, 1024, 8, 64);
  for (int margin : {0, 16, 47, 48, 100})
    for (bool spacing8 : {false, true}) add(1, spacing8, 4, 256, 0, margin);
  add(1, true, 4, 256, 0, 180);
  add(1, false, 4, 256, 0, 200);
  add(1, true, 4, 256, 0, 255);
  add(4, false, 128, 256, 65528, 64);  // the longest legal STS
  return cases;
}

// A margin past the window end leaves the reference path on the last tap,
// where the interpolation lacks the taps after the path, so the bound on
// the STS first path is one sample there. A margin that leaves no tap
// ahead of the early-energy guard can't evaluate that check, so the frame
// must not pass.
bool case_layout(uint64_t seed, const LayoutCase& entry) {
  Link link = single_path(seed, {63, 1}, entry.layout);
  link.read_taps = true;
  const Outcome outcome = run_link(seed, link, entry.name);
  if (entry.layout.margin <= kEarlyGuardTaps) {
    const bool early_skipped = outcome.relay_done && !(outcome.verdict & EU_CHECK_EARLY);
    if (outcome.relay_done && !early_skipped) std::fprintf(stderr, "%s: early-energy check evaluated\n", entry.name.c_str());
    return expect_frame(outcome, Verdict::NotPass, entry.name) && early_skipped;
  }
  if (entry.layout.margin + 16 >= int(entry.layout.window_taps())) return expect_benign(outcome, entry.name, 64.0);
  return expect_benign(outcome, entry.name);
}

// CASE TABLE

std::vector<Case> build_cases(bool sweep, bool target3) {
  std::vector<Case> cases;
  if (target3) {
    add_target3_cases(cases, true);
    return cases;
  }
  if (sweep) {
    cases.push_back({"relay_target", [](uint64_t seed) { return case_relay_target(seed, target_trials, "relay_target"); }});
    cases.push_back({"benign_target", [](uint64_t seed) { return case_benign_target(seed, target_trials, "benign_target"); }});
    cases.push_back({"relay_table", [](uint64_t seed) {
                       return case_relay_table(seed, 4, {3.0, 5.0, 10.0, 20.0, 50.0}, "relay_table");
                     }});
    cases.push_back({"r5_benign", [](uint64_t seed) { return case_r5(seed, 100, "r5_benign"); }});
    cases.push_back({"r9_long_echo_15_2", case_r9});
    cases.push_back({"c5_relay_late_echo", case_c5});
    cases.push_back({"r12_full_scale", case_r12});
    for (const LayoutCase& entry : layout_sweep())
      cases.push_back({entry.name, [entry](uint64_t seed) { return case_layout(seed, entry); }});
    return cases;
  }

  cases.push_back({"aes_vector", case_aes_vector});
  cases.push_back({"key_access", case_key_access});
  cases.push_back({"key_rules", case_key_rules});
  cases.push_back({"sts_registers", case_sts_registers});
  cases.push_back({"sts_lock", case_sts_lock});
  cases.push_back({"illegal_layouts", case_illegal_layouts});
  cases.push_back({"tx_sts_chips", [](uint64_t seed) {
                     return case_tx_sts_chips(seed, {63, 1}, medium_layout(), "tx_sts_chips");
                   }});
  cases.push_back({"tx_sts_chips_spacing8", [](uint64_t seed) {
                     StsFormat layout;
                     layout.segs = 3;
                     layout.spacing8 = true;
                     layout.seg_kchips = 2;
                     layout.gap0 = 264;
                     layout.gap = 72;
                     return case_tx_sts_chips(seed, {31, 2}, layout, "tx_sts_chips_spacing8");
                   }});
  cases.push_back({"tx_zeroize", case_tx_zeroize});
  cases.push_back({"rx_zeroize", case_rx_zeroize});
  cases.push_back({"known_delay_medium", [](uint64_t seed) {
                     return case_known_delay(seed, {63, 1}, medium_layout(), true, "known_delay_medium");
                   }});
  cases.push_back({"known_delay_spacing8", [](uint64_t seed) {
                     return case_known_delay(seed, {127, 1}, relay_layout(), true, "known_delay_spacing8");
                   }});
  cases.push_back({"no_sts_frame", case_no_sts_frame});
  cases.push_back({"wrong_key", case_wrong_key});
  cases.push_back({"no_sts_on_air", case_no_sts});
  cases.push_back({"benign_multipath", [](uint64_t seed) {
                     bool good = true;
                     for (int n = 0; n < 3; ++n)
                       good &= case_benign_short(seed * 10 + uint64_t(n), kTargetPairs[size_t(2 * n + 1)],
                                                 "benign_multipath");
                     return good;
                   }});
  for (Form form : {Form::Overlay, Form::Replace})
    for (double advance_ns : {3.0, 20.0}) {
      const std::string name = std::string("relay_") + form_name(form) + "_" + std::to_string(int(advance_ns)) + "ns";
      cases.push_back({name, [=](uint64_t seed) { return case_relay_short(seed, form, advance_ns, {63, 1}, name); }});
    }
  cases.push_back({"inject_10ns", [](uint64_t seed) {
                     return case_relay_short(seed, Form::Inject, 10.0, {63, 1}, "inject_10ns");
                   }});
  for (double advance_ns : {5.0, 20.0}) {
    const std::string name = "c2_sfd_late_" + std::to_string(int(advance_ns)) + "ns";
    cases.push_back({name, [=](uint64_t seed) { return case_c2(seed, advance_ns, name); }});
  }
  cases.push_back({"relay_trial_100440", [](uint64_t) {
                     return case_relay_trial(100440, {63, 1}, 3.0, "relay_trial_100440");
                   }});
  cases.push_back({"r5_benign_short", [](uint64_t seed) { return case_r5(seed, 1, "r5_benign_short"); }});
  cases.push_back({"r9_long_echo_15_2", case_r9});
  cases.push_back({"c5_relay_late_echo", case_c5});
  const std::vector<std::tuple<const char*, FrameEnd, int64_t>> frame_ends = {
      {"abort_after_boundary_60", FrameEnd::Abort, 60},       {"abort_after_boundary_150", FrameEnd::Abort, 150},
      {"zeroize_after_boundary_100", FrameEnd::Zeroize, 100}, {"pll_loss_after_boundary_100", FrameEnd::PllLoss, 100},
      {"gap_after_boundary_100", FrameEnd::SampleGap, 100},   {"abort_in_preamble", FrameEnd::Abort, -1}};
  for (const auto& [name, end, after_sfd] : frame_ends)
    cases.push_back({name, [name = std::string(name), end = end, after_sfd = after_sfd](uint64_t seed) {
                       return case_frame_end(seed, end, after_sfd, name);
                     }});
  add_target3_cases(cases, false);
  // The netlist model has no unit states for the reset cases to watch.
#ifndef EU_NETLIST_MODEL
  add_reset_cases(cases);
#endif
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;  // case names separated by commas, every case when empty
  bool sweep = false;
  bool target3 = false;
  bool list = false;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
    else if (!std::strcmp(argv[n], "--sweep")) sweep = true;
    else if (!std::strcmp(argv[n], "--target3")) target3 = true;
    else if (!std::strcmp(argv[n], "--list")) list = true;
    else if (!std::strcmp(argv[n], "--trials") && n + 1 < argc) target_trials = std::atoi(argv[++n]);
    else if (!std::strcmp(argv[n], "--first") && n + 1 < argc) target_first = std::atoi(argv[++n]);
    else if (!std::strcmp(argv[n], "--instant")) print_instant = true;
    else if (!std::strcmp(argv[n], "--loop-cfg") && n + 1 < argc) loop_cfg = uint32_t(std::strtoul(argv[++n], nullptr, 0));
    else if (!std::strcmp(argv[n], "--front-cfg") && n + 1 < argc) front_cfg_override = uint32_t(std::strtoul(argv[++n], nullptr, 0));
    else if (!std::strcmp(argv[n], "--acq-cfg0") && n + 1 < argc) acq_cfg0_override = uint32_t(std::strtoul(argv[++n], nullptr, 0));
    else if (!std::strcmp(argv[n], "--arrival-delay") && n + 1 < argc) arrival_delay = std::atoll(argv[++n]);
    else if (argv[n][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[n]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);

  int failures = 0;
  int ran = 0;
  const std::string wanted = "," + only + ",";
  for (const Case& entry : build_cases(sweep, target3)) {
    if (list) {
      std::printf("%s\n", entry.name.c_str());
      continue;
    }
    if (!only.empty() && wanted.find("," + entry.name + ",") == std::string::npos) continue;
    ++ran;
    bool good = false;
    try {
      good = entry.run(seed);
    } catch (const std::exception& error) {
      std::fprintf(stderr, "%s: %s\n", entry.name.c_str(), error.what());
    }
    std::fflush(stderr);
    std::printf("%s sts_top.%s seed=%" PRIu64 "\n", good ? "PASS" : "FAIL", entry.name.c_str(), seed);
    std::fflush(stdout);
    failures += !good;
  }
  if (list) return 0;
  if (ran == 0) {
    std::printf("FAIL sts_top: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "eu_model_sts_frame.h"
#include "eu_sts_frame.h"
#include "txts_bench.h"

using namespace eu;

namespace {

constexpr uint64_t kWatchdogCycles = 6000000;
constexpr double kPicoPerUnit = 15.65;
constexpr double kSamplesPerNs = 0.9984;
constexpr uint32_t kFrontCfgFixedGain = 0x20100608;  // AGC off at code 32, other fields at reset
constexpr uint32_t kRxErrors = EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS;
constexpr unsigned kThreshMult = 0xFF;
constexpr unsigned kBoundTaps = 32;
constexpr int kSfdLen = 16;
constexpr int kPreSyms = 64;
constexpr int64_t kArrivalCycles = 400;
constexpr uint64_t kAfterFrameCycles = 16000;  // preamble CIR, STS job, relay and ranging

// A clean single path gives the STS first path within two preamble-style
// bounds of the truth, 125 ps.
constexpr double kStsBoundUnits = 8.0;

// The carrier loop tracks through the STS, with its reciprocal set for the
// channel model's 8 GHz carrier. --loop-cfg overrides the configuration.
uint32_t loop_cfg = EU_LOOP_CFG_ENABLE | EU_LOOP_CFG_DRIFT_TRACK | EU_LOOP_CFG_STS_ENABLE |
                    (EU_REG_LOOP_CFG_RESET & EU_LOOP_CFG_STS_COHERENCE_MASK);
constexpr uint32_t kLoopRecip8GHz = 0x3CF00000;  // 487.5, u11.21

// Frames of each target run, 500 unless --trials gives a subset
int target_trials = 500;

constexpr double kMultipathAmplitude = 6.0;
constexpr double kNominalPnrDb = 34.0;
constexpr double kPnrFloorDb = 25.0;

// A relay that passes with RX_TS a sample or more early has shortened the range.
constexpr double kAdvancedUnits = 64.0;

const CodeBook& code_book() {
  static const CodeBook book(EU_CASES_DIR);
  return book;
}

struct Pair {
  int code_len;
  int delta_log2;
};

std::string pair_name(const Pair& pair) {
  return std::to_string(pair.code_len) + "_" + std::to_string(1 << pair.delta_log2);
}

const std::vector<Pair> kTargetPairs = {{31, 1}, {31, 2}, {63, 1}, {63, 2}, {127, 1}, {127, 2}};

TxFrameConfig frame_config(const Pair& pair, int pre_syms = kPreSyms, int sfd_len = kSfdLen) {
  TxFrameConfig config;
  const Trits code = code_book().code(pair.code_len);
  const Trits sfd = code_book().sfd(sfd_len);
  config.code.assign(code.begin(), code.end());
  config.sfd.assign(sfd.begin(), sfd.end());
  config.delta_log2 = pair.delta_log2;
  config.pre_syms = pre_syms;
  return config;
}

StsSecret draw_secret(Random& random) {
  StsSecret secret;
  for (auto& word : secret.key) word = random.bits(32);
  for (auto& word : secret.counter) word = random.bits(32);
  return secret;
}

StsFormat medium_layout() {
  StsFormat layout;
  layout.segs = 2;
  layout.seg_kchips = 4;
  layout.gap0 = 512;
  layout.gap = 1024;
  return layout;
}

// One segment of 64 kchips at spacing 8, the layout of the relay runs. Its
// 8,192 pulses give the STS at least the gain of a 64-symbol preamble at
// every target code.
StsFormat relay_layout() {
  StsFormat layout;
  layout.segs = 1;
  layout.spacing8 = true;
  layout.seg_kchips = 64;
  layout.gap0 = 256;
  return layout;
}

// RELAY THRESHOLDS
constexpr uint16_t kRelayFpDiff = EU_REG_RELAY_FP_DIFF;
constexpr uint16_t kRelayPeak = EU_REG_RELAY_PEAK;
constexpr uint16_t kRelayEarly = EU_REG_RELAY_EARLY;
constexpr uint16_t kRelayPower = EU_REG_RELAY_POWER;
constexpr uint16_t kRelayGain = EU_REG_RELAY_GAIN;
constexpr uint16_t kRelayAlias = EU_REG_RELAY_ALIAS;

constexpr int kEarlyGuardTaps = 8;  // EARLY_GUARD of the suggested settings

// The suggested settings of the relay checker, written before every frame.
// They are written as numbers rather than from the header's reset values, so
// that a changed reset value shows up in the register case.
const std::vector<std::pair<uint16_t, uint32_t>> kRelaySettings = {
    {kRelayFpDiff, 0x00000080}, {kRelayPeak, 0x00000040}, {kRelayEarly, 0x00400810},
    {kRelayPower, 0x00004004},  {kRelayGain, 0x00000064}, {kRelayAlias, 0x000010FF}};

// REGISTER ACCESS

struct Access {
  TsBench& ts;
  int errors = 0;

  bool fail(const char* text, uint16_t address, uint32_t seen, uint32_t expected) {
    ts.fail("%s at 0x%04x: got 0x%08x, expected 0x%08x", text, address, seen, expected);
    ++errors;
    return false;
  }
  bool expect(uint16_t address, uint32_t expected, uint32_t mask = 0xFFFFFFFFu, uint8_t prot = 0) {
    const ApbResult result = ts.apb().read(address, prot);
    if (result.slverr || result.timeout) return fail("read errored", address, result.data, expected);
    if ((result.data ^ expected) & mask) return fail("read", address, result.data, expected);
    return true;
  }
  bool refused_read(uint16_t address, uint8_t prot = 0) {
    const ApbResult result = ts.apb().read(address, prot);
    if (!result.slverr || result.data != 0) return fail("read without PSLVERR", address, result.data, 0);
    return true;
  }
  bool write(uint16_t address, uint32_t data, uint8_t prot = 0) {
    const ApbResult result = ts.apb().write(address, data, 0xF, prot);
    if (result.slverr || result.timeout) return fail("write errored", address, data, 0);
    return true;
  }
  bool refused_write(uint16_t address, uint32_t data, uint8_t prot = 0) {
    const ApbResult result = ts.apb().write(address, data, 0xF, prot);
    if (!result.slverr) return fail("write without PSLVERR", address, data, 0);
    return true;
  }
};

void write_key(Access& access, const StsSecret& secret) {
  for (unsigned word = 0; word < EU_KEY_WORDS; ++word) access.write(uint16_t(EU_REG_KEY(word)), secret.key[word]);
}

void write_sts(Access& access, const StsFormat& layout, const StsSecret& secret) {
  access.write(EU_REG_STS_CFG, layout.cfg_word());
  access.write(EU_REG_STS_GAP, layout.gap_word());
  for (unsigned word = 0; word < EU_STS_CTR_WORDS; ++word)
    access.write(uint16_t(EU_REG_STS_CTR(word)), secret.counter[word]);
  write_key(access, secret);
  for (const auto& [address, value] : kRelaySettings) access.write(address, value);
}

uint32_t status(TsBench& ts) { return ts.apb().read(EU_REG_STATUS).data; }

// A start that must be refused: ARM_ERROR set and nothing busy
bool start_refused(TsBench& ts, uint32_t command, const char* what) {
  ts.clear_irq();
  ts.command(command);
  ts.run(4);
  const uint32_t events = ts.irq_status();
  const uint32_t state = status(ts);
  if (!(events & EU_IRQ_ARM_ERROR) || (state & (EU_STATUS_RX_BUSY | EU_STATUS_TX_BUSY)))
    return ts.fail("%s: events 0x%04x status 0x%04x, expected ARM_ERROR and nothing busy", what, events, state);
  return true;
}

bool start_taken(TsBench& ts, uint32_t command, uint32_t busy, const char* what) {
  ts.clear_irq();
  ts.command(command);
  ts.run(4);
  const uint32_t events = ts.irq_status();
  const uint32_t state = status(ts);
  ts.command(EU_CTRL_ABORT);
  ts.run(8);
  if ((events & EU_IRQ_ARM_ERROR) || !(state & busy))
    return ts.fail("%s: events 0x%04x status 0x%04x, expected a start", what, events, state);
  return true;
}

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
  access.expect(EU_REG_FP_STS_CFG, 0x00204440);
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

  // relay thresholds
  const std::vector<std::pair<uint16_t, uint32_t>> relay_masks = {
      {kRelayFpDiff, 0x0000FFFF}, {kRelayPeak, 0x000000FF}, {kRelayEarly, 0xFFFFFFFF},
      {kRelayPower, 0x0000FFFF},  {kRelayGain, 0x0000FFFF}, {kRelayAlias, 0x0000FFFF}};
  for (size_t n = 0; n < relay_masks.size(); ++n) {
    const auto& [address, mask] = relay_masks[n];
    access.expect(address, kRelaySettings[n].second);
    access.write(address, 0xFFFFFFFFu);
    access.expect(address, mask);
    access.write(address, 0xA5A5A5A5u);
    access.expect(address, 0xA5A5A5A5u & mask);
  }
  for (uint16_t address = 0x0398; address < EU_REG_RELAY_VERDICT; address += 4) {
    access.refused_read(address);
    access.refused_write(address, 1);
  }
  for (uint16_t address = EU_REG_STS_TS_HI + 4; address <= 0x03FC; address += 4) access.refused_read(address);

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
      {EU_REG_FP_STS_CFG, 0x00204440},
      {EU_REG_FP_STS_TAIL, 0x00050000},
      {EU_REG_STS_CTR(0), 0},
      {EU_REG_STS_CTR(2), 0},
      {kRelayFpDiff, 0x00000080},
      {kRelayAlias, 0x000010FF}};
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

// Combined is an overlay copy with incoherent STS pulses at the same advance,
// each at its own level.
enum class Form { None, Overlay, Replace, Inject, Combined };

const char* form_name(Form form) {
  switch (form) {
    case Form::Overlay: return "overlay";
    case Form::Replace: return "replace";
    case Form::Inject: return "inject";
    case Form::Combined: return "combined";
    default: return "none";
  }
}

struct Link {
  Pair pair{63, 1};
  int pre_syms = kPreSyms;
  StsFormat layout = medium_layout();
  double delay = 40.25;             // samples, direct path
  std::vector<ChannelPath> echoes;  // delays after the direct path
  double amplitude = 8.0;
  double noise_sigma = 1.0;
  double phase = 0.3;
  uint32_t rx_ant_dly = 0;
  Form form = Form::None;
  double advance = 0.0;      // samples
  Complex attack_gain = 1.0;  // against the direct path
  Complex inject_gain = 0.0;  // STS pulses of the combined attack
  std::vector<ChannelPath> relay_echoes;  // a replacing relay's own reflections, after its first path
  double relay_ppm = 0.0;                 // relay oscillator above the phone's
  bool sts_on_air = true;
  bool wrong_key = false;
  bool read_taps = false;
  int64_t zeroize_in_sts = -1;  // cycles after the STS state is seen
};

struct Outcome {
  bool acquired = false;  // DETECT seen
  bool relay_done = false;
  bool rx_done = false;
  uint32_t events = 0;
  uint32_t sticky = 0;
  uint32_t verdict = 0;
  uint32_t pre_fp = 0;
  uint32_t sts_fp = 0;
  uint32_t early = 0;
  int32_t relay_pre = 0;
  int32_t relay_sts = 0;
  uint64_t rx_ts = 0;
  uint64_t sts_ts = 0;
  uint64_t reference = 0;
  double truth = 0;      // true RMARKER of the direct path less RX_ANT_DLY, units
  double sts_error = 0;  // STS_TS against the truth, units
  double pre_error = 0;  // RX_TS against the truth, units
  double pnr_db = 0;     // preamble CIR peak-to-noise
  int lead = -1;         // window lead taken from the results
  uint32_t sfd_offset = 0;  // STATUS SFD_BY_OFFSET and SFD_OFFSET
  std::vector<std::string> faults;  // rules of the specification that the results break
  bool healthy = false;
  std::string why;
};

double strongest_gain(const Link& link) {
  double strongest = 1.0;
  for (const ChannelPath& echo : link.echoes) strongest = std::max(strongest, std::abs(echo.gain));
  return strongest;
}

// Early-detect, late-commit pulses: every STS pulse sent early with a random
// polarity
Trits injection_chips(const Frame& frame, const StsFormat& layout, Random& random) {
  Trits chips(frame.chips.size(), 0);
  for (size_t n = 0; n < layout.pulses(); ++n)
    chips[frame.rmarker_chip + size_t(layout.pulse_chip(n))] = random.bits(1) ? 1 : -1;
  return chips;
}

Outcome run_link(uint64_t seed, const Link& link, const std::string& name) {
  Outcome outcome;
  Random random(seed * 7 + 11);
  const StsSecret secret = draw_secret(random);
  const TxFrameConfig config = frame_config(link.pair, link.pre_syms);
  const int sym_samples = config.sym_samples();
  Frame frame = build_sts_frame(code_book().code(link.pair.code_len), config.delta(), link.pre_syms,
                                code_book().sfd(kSfdLen), link.layout, secret);
  if (!link.sts_on_air) std::fill(frame.chips.begin() + long(frame.rmarker_chip), frame.chips.end(), 0);

  // CHANNEL
  ChannelConfig channel_config;
  channel_config.paths = {ChannelPath{link.delay, 1.0}};
  for (const ChannelPath& echo : link.echoes)
    channel_config.paths.push_back(ChannelPath{link.delay + echo.delay, echo.gain});
  channel_config.amplitude = link.amplitude;
  channel_config.noise_sigma = link.noise_sigma;
  channel_config.phase = link.phase;
  channel_config.attack_advance = link.advance;
  channel_config.attack_gain = link.attack_gain;
  Channel channel(channel_config, seed * 977 + 3);
  std::vector<Complex> recorded;
  if (link.read_taps) channel.record(&recorded);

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
  StsSecret receiver_secret = secret;
  if (link.wrong_key) receiver_secret.key[0] ^= 1;
  write_sts(access, link.layout, receiver_secret);

  // The STS tail holds noise only: ahead of the reference path when the
  // margin leaves room, otherwise at the end of the window.
  const int taps = int(link.layout.window_taps());
  const int sts_tail = link.layout.margin >= 48 ? 0 : taps - 32;
  ts.write(EU_REG_FP_STS_CFG, kThreshMult << EU_FP_PRE_CFG_THRESH_MULT_SHIFT | 4u << EU_FP_PRE_CFG_SIDELOBE_SHIFT_SHIFT |
                                  4u << EU_FP_PRE_CFG_FLOOR_MARGIN_SHIFT | kBoundTaps << EU_FP_PRE_CFG_BOUND_SHIFT);
  ts.write(EU_REG_FP_STS_TAIL, uint32_t(sts_tail) << EU_FP_PRE_TAIL_START_SHIFT | 5u << EU_FP_PRE_TAIL_LOG2_SHIFT);
  ts.write(EU_REG_LOOP_CFG, loop_cfg);
  ts.write(EU_REG_LOOP_RECIP, kLoopRecip8GHz);
  ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_RELAY_DONE | (kRxErrors & ~EU_IRQ_SFD_TIMEOUT));
  ts.read_counter();
  const uint64_t attach_cycle = ts.cycle();
  ts.bench().attach(&channel, int64_t(attach_cycle));
  ts.clear_irq();
  ts.write(EU_REG_STICKY, 0x1F);
  const uint64_t arm_cycle = ts.command(EU_CTRL_RX_START);

  // SEND
  const double start = 4.0 * double(int64_t(arm_cycle) + kArrivalCycles - int64_t(attach_cycle)) + 0.5;
  // The relay sends its preamble through its own channel and oscillator.
  // Its clock agrees with the phone's at the end of the preamble, where the
  // advance is taken. A relay that replaces the preamble leaves only the SFD
  // and STS of the phone on the air.
  if (link.form != Form::None) {
    Emitter genuine;
    genuine.paths = channel_config.paths;
    const size_t genuine_first = link.form == Form::Replace ? frame.preamble_chips : 0;
    channel.transmit_from(genuine, frame.chips, start, genuine_first, frame.chips.size());
    Emitter relay;
    relay.paths = {ChannelPath{link.delay - link.advance, link.attack_gain}};
    for (const ChannelPath& echo : link.relay_echoes)
      relay.paths.push_back(ChannelPath{link.delay - link.advance + echo.delay, echo.gain});
    relay.ppm = link.relay_ppm;
    relay.pivot = start + 2.0 * double(frame.preamble_chips) + link.delay - link.advance;
    channel.transmit_from(relay, frame.chips, start, 0, frame.preamble_chips);
  } else {
    channel.transmit(frame.chips, start, frame.preamble_chips);
  }
  if (link.form == Form::Inject || link.form == Form::Combined) {
    Random pulses(seed * 13 + 17);
    const Complex gain = link.form == Form::Combined ? link.inject_gain : link.attack_gain;
    channel.inject(injection_chips(frame, link.layout, pulses), start - link.advance, gain);
  }
  const double attach_time = double(ts.counter_at(attach_cycle));
  const double arrival = attach_time + 64.0 * (start + 2.0 * double(frame.rmarker_chip) + link.delay);
  outcome.truth = rx_truth(arrival, link.rx_ant_dly);
  const uint64_t frame_cycles = frame.chips.size() / 2;
  const uint64_t limit = uint64_t(kArrivalCycles) + frame_cycles + kAfterFrameCycles;

  // ZEROIZE once the frame timer is in its STS state
  if (link.zeroize_in_sts >= 0) {
    bool in_sts = false;
    for (uint64_t waited = 0; waited < limit && !in_sts && ts.healthy(); waited += 64) {
      in_sts = ((status(ts) & EU_STATUS_RX_STATE_MASK) >> EU_STATUS_RX_STATE_SHIFT) == EU_RX_STS;
      if (!in_sts) ts.run(64);
    }
    if (!in_sts) {
      outcome.why = "receiver never in its STS state";
      return outcome;
    }
    ts.run(uint64_t(link.zeroize_in_sts));
    ts.command(EU_CTRL_ZEROIZE);
    ts.run(4);
    const uint32_t state = status(ts);
    if (state & (EU_STATUS_RX_BUSY | EU_STATUS_KEY_VALID | EU_STATUS_RX_STATE_MASK)) {
      char text[64];
      std::snprintf(text, sizeof text, "STATUS 0x%04x after ZEROIZE in the STS", state);
      outcome.faults.push_back(text);
    }
    ts.run(frame_cycles + kAfterFrameCycles);
    outcome.events = ts.irq_status();
    if (outcome.events & (EU_IRQ_RELAY_DONE | EU_IRQ_RX_DONE))
      outcome.faults.push_back("frame completed after ZEROIZE");
    if (ts.irq_status() & EU_IRQ_ARM_ERROR) outcome.faults.push_back("ARM_ERROR after ZEROIZE");
    ts.clear_irq();
    if (!start_refused(ts, EU_CTRL_RX_START, "RX_START after ZEROIZE")) outcome.faults.push_back("RX_START taken");
    outcome.healthy = ts.healthy() && access.errors == 0;
    return outcome;
  }

  // A frame with no STS ends at CIR_DONE and never sets RELAY_DONE.
  if (link.layout.segs == 0) {
    ts.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | kRxErrors);
    const bool done = ts.run_until([&] { return ts.top().irq != 0; }, limit);
    ts.run(kAfterFrameCycles);
    outcome.events = ts.irq_status();
    outcome.rx_done = outcome.events & EU_IRQ_RX_DONE;
    if (!done || !(outcome.events & EU_IRQ_CIR_DONE)) outcome.why = "no CIR_DONE";
    if (outcome.events & EU_IRQ_RELAY_DONE) outcome.faults.push_back("RELAY_DONE for a frame with no STS");
    outcome.rx_ts = ts.read_ts(EU_REG_RX_TS_LO);
    outcome.pre_error = ts_error(outcome.rx_ts, outcome.truth);
    outcome.healthy = ts.healthy() && access.errors == 0;
    return outcome;
  }

  // An SFD timeout does not end the wait, because every acquired frame ends
  // with RELAY_DONE, also one whose SFD never came.
  const bool ended = ts.run_until([&] { return ts.top().irq != 0; }, limit);
  ts.run(4);
  outcome.events = ts.irq_status();
  outcome.sticky = ts.read(EU_REG_STICKY);
  outcome.acquired = outcome.events & EU_IRQ_DETECT;
  outcome.relay_done = ended && (outcome.events & EU_IRQ_RELAY_DONE);
  outcome.rx_done = outcome.events & EU_IRQ_RX_DONE;
  char events[16];
  std::snprintf(events, sizeof events, "0x%04x", outcome.events);
  if (!ended) outcome.why = "no RELAY_DONE within " + std::to_string(limit) + " cycles, events " + events;
  else if (!outcome.relay_done) outcome.why = std::string("events ") + events + " without RELAY_DONE";

  // RESULTS
  if (outcome.relay_done) {
    outcome.rx_ts = ts.read_ts(EU_REG_RX_TS_LO);
    outcome.pre_fp = ts.read(EU_REG_PRE_FP);

    // peak tap against the mean of the preamble tail taps
    auto tap_power = [&](int tap) {
      const double i = double(int32_t(ts.read(uint16_t(EU_TAP_I(tap)))));
      const double q = double(int32_t(ts.read(uint16_t(EU_TAP_Q(tap)))));
      return i * i + q * q;
    };
    double noise_power = 0;
    for (int d = 0; d < (1 << tail_log2); ++d) noise_power += tap_power((tail_start + d) % sym_samples);
    noise_power = std::max(noise_power / double(1 << tail_log2), 1.0);
    const int peak_tap = int((outcome.pre_fp & EU_PRE_FP_PEAK_MASK) >> EU_PRE_FP_PEAK_SHIFT);
    outcome.pnr_db = 10.0 * std::log10(std::max(tap_power(peak_tap), 1.0) / noise_power);
    outcome.early = ts.read(EU_REG_ACQ_EARLY) & 0x1FF;
    outcome.sfd_offset = (status(ts) & (EU_STATUS_SFD_OFFSET_MASK | EU_STATUS_SFD_BY_OFFSET)) >> EU_STATUS_SFD_OFFSET_SHIFT;
    outcome.verdict = ts.read(EU_REG_RELAY_VERDICT);
    outcome.relay_pre = int32_t(ts.read(EU_REG_RELAY_PRE_FP));
    outcome.relay_sts = int32_t(ts.read(EU_REG_RELAY_STS_FP));
    outcome.sts_fp = ts.read(EU_REG_STS_FP);
    outcome.sts_ts = ts.read_ts(EU_REG_STS_TS_LO);
    outcome.reference = reference_from_rx_ts(outcome.rx_ts, link.rx_ant_dly, outcome.pre_fp, sym_samples);
    outcome.sts_error = ts_error(outcome.sts_ts, outcome.truth);
    outcome.pre_error = ts_error(outcome.rx_ts, outcome.truth);

    std::string why;
    if (!verdict_consistent(outcome.verdict, why)) outcome.faults.push_back("verdict " + why);
    if (outcome.relay_pre != relay_pre_fp(outcome.pre_fp, sym_samples))
      outcome.faults.push_back("RELAY_PRE_FP " + std::to_string(outcome.relay_pre) + ", PRE_FP gives " +
                               std::to_string(relay_pre_fp(outcome.pre_fp, sym_samples)));
    const bool sts_found = outcome.sts_fp & EU_PRE_FP_FOUND_MASK;
    if (bool(outcome.verdict & EU_VERDICT_NO_STS_FP) == sts_found)
      outcome.faults.push_back("NO_STS_FP does not follow STS_FP FOUND");
    // ACQ_EARLY after the frame need not be the estimate that placed the
    // window, so the lead is taken back out of STS_FP and RELAY_STS_FP and
    // checked against the range that 2E + MARGIN allows.
    if (sts_found) {
      const int32_t difference = int32_t(outcome.sts_fp & 0xFFFF) - outcome.relay_sts;
      outcome.lead = difference / 64;
      const int margin = link.layout.margin;
      const bool clamped = outcome.lead == taps - 1;
      const bool in_range = outcome.lead >= std::min(margin, taps - 1) && outcome.lead <= taps - 1 &&
                            outcome.lead <= margin + 128 && (clamped || (outcome.lead - margin) % 2 == 0);
      if (difference % 64 != 0 || !in_range)
        outcome.faults.push_back("RELAY_STS_FP " + std::to_string(outcome.relay_sts) + " and STS_FP give lead " +
                                 std::to_string(double(difference) / 64.0) + ", outside 2E + MARGIN");
      if (outcome.sts_ts != sts_timestamp(outcome.reference, outcome.relay_sts, link.rx_ant_dly))
        outcome.faults.push_back("STS_TS is not the reference RMARKER plus RELAY_STS_FP less RX_ANT_DLY");
    }
    if (outcome.sticky & EU_STICKY_STS_SAT) outcome.faults.push_back("STS_SAT set");
  }

  // STS TAPS
  if (outcome.relay_done && link.read_taps) {
    std::vector<double> power(static_cast<size_t>(taps));
    for (int t = 0; t < taps; ++t) {
      const double i = double(int32_t(ts.read(uint16_t(EU_STS_TAP_I(t)))));
      const double q = double(int32_t(ts.read(uint16_t(EU_STS_TAP_Q(t)))));
      power[size_t(t)] = i * i + q * q;
    }
    const double origin = double(ts_signed(outcome.reference - uint64_t(std::llround(attach_time)))) / 64.0;
    auto sample = [&](double position) {
      const double k = origin + position;
      const long index = long(std::floor(k));
      if (index < 0 || size_t(index + 1) >= recorded.size()) return Complex(0.0);
      auto quantized = [&](long n) {
        return Complex(Channel::quantize(recorded[size_t(n)].real(), 6), Channel::quantize(recorded[size_t(n)].imag(), 6));
      };
      const double fraction = k - double(index);
      return quantized(index) * (1.0 - fraction) + quantized(index + 1) * fraction;
    };
    const int lead = outcome.lead >= 0 ? outcome.lead : sts_window_lead(int(outcome.early), link.layout.margin, taps);
    const std::vector<Complex> model = sts_correlation(sample, link.layout, sts_polarities(secret, link.layout.pulses()), lead);
    std::vector<double> model_power(model.size());
    for (size_t t = 0; t < model.size(); ++t) model_power[t] = std::norm(model[t]);

    const auto peak = [&](const std::vector<double>& values) {
      return int(std::max_element(values.begin() + (sts_tail == 0 ? 32 : 0),
                                  values.begin() + (sts_tail == 0 ? taps : taps - 32)) - values.begin());
    };
    const int seen_peak = peak(power);
    const int model_peak = peak(model_power);
    const int reported_peak = int((outcome.sts_fp & EU_PRE_FP_PEAK_MASK) >> EU_PRE_FP_PEAK_SHIFT);
    const double true_peak = lead - ts_error(outcome.reference, arrival) / 64.0;
    double mean_seen = 0, mean_model = 0;
    for (int t = 0; t < taps; ++t) {
      mean_seen += power[size_t(t)] / taps;
      mean_model += model_power[size_t(t)] / taps;
    }
    double cross = 0, seen_square = 0, model_square = 0;
    for (int t = 0; t < taps; ++t) {
      const double a = power[size_t(t)] - mean_seen;
      const double b = model_power[size_t(t)] - mean_model;
      cross += a * b;
      seen_square += a * a;
      model_square += b * b;
    }
    const double likeness = cross / std::sqrt(std::max(seen_square * model_square, 1e-30));
    std::fprintf(stderr, "%s: STS peak tap %d, reported %d, model %d, truth %.1f, profile likeness %.3f\n",
                 name.c_str(), seen_peak, reported_peak, model_peak, true_peak, likeness);
    if (seen_peak != reported_peak) outcome.faults.push_back("STS_FP PEAK is not the strongest tap read");
    if (std::abs(seen_peak - model_peak) > 1) outcome.faults.push_back("STS peak tap away from the model's");
    if (std::fabs(seen_peak - true_peak) > 1.5) outcome.faults.push_back("STS peak tap away from the path");
    if (likeness < 0.9) outcome.faults.push_back("STS tap powers unlike the model's");
  }

  outcome.healthy = ts.healthy() && access.errors == 0;
  std::fflush(stdout);
  std::fprintf(stderr,
               "%s: (%d, %d) %s adv %.1f ns, relay %+.1f ppm, verdict %s, RX_TS error %+.1f, STS_TS error %+.1f units, "
               "RELAY_PRE_FP %d RELAY_STS_FP %d lead %d early %u, SFD offset %s, pnr %.1f dB%s%s\n",
               name.c_str(), link.pair.code_len, 1 << link.pair.delta_log2, form_name(link.form),
               link.advance / kSamplesPerNs, link.relay_ppm,
               verdict_text(outcome.verdict).c_str(), outcome.pre_error, outcome.sts_error, outcome.relay_pre,
               outcome.relay_sts, outcome.lead, outcome.early,
               outcome.sfd_offset & 0x20 ? std::to_string(outcome.sfd_offset & 0x1F).c_str() : "none", outcome.pnr_db, outcome.why.empty() ? "" : ", ", outcome.why.c_str());
  for (const std::string& fault : outcome.faults) std::fprintf(stderr, "%s: %s\n", name.c_str(), fault.c_str());
  return outcome;
}

// A frame that must give a verdict, follow every reporting rule and match
// the expected verdict
bool expect_frame(const Outcome& outcome, Verdict expected, const std::string& name) {
  std::string why;
  if (!outcome.relay_done) {
    std::fprintf(stderr, "%s: %s\n", name.c_str(), outcome.why.c_str());
    return false;
  }
  if (!verdict_expected(outcome.verdict, expected, why)) {
    std::fprintf(stderr, "%s: %s, verdict %s\n", name.c_str(), why.c_str(), verdict_text(outcome.verdict).c_str());
    return false;
  }
  return outcome.faults.empty() && outcome.healthy;
}

// A benign single path: PASS, both first paths on the truth
bool expect_benign(const Outcome& outcome, const std::string& name, double bound = kStsBoundUnits) {
  bool good = expect_frame(outcome, Verdict::Pass, name);
  if (outcome.relay_done && std::fabs(outcome.sts_error) > bound) {
    std::fprintf(stderr, "%s: STS_TS error %+.2f units, bound %.0f\n", name.c_str(), outcome.sts_error, bound);
    good = false;
  }
  if (outcome.relay_done && std::abs(outcome.relay_sts - outcome.relay_pre) > 2 * bound) {
    std::fprintf(stderr, "%s: STS first path %+d units from the preamble's\n", name.c_str(),
                 outcome.relay_sts - outcome.relay_pre);
    good = false;
  }
  return good;
}

Link single_path(uint64_t seed, const Pair& pair, const StsFormat& layout) {
  Random random(seed * 31 + uint64_t(pair.code_len) * 7 + uint64_t(pair.delta_log2));
  Link link;
  link.pair = pair;
  link.layout = layout;
  link.delay = random.uniform(20.0, 200.0);
  link.phase = random.uniform(0.0, 6.28);
  link.rx_ant_dly = uint32_t(random.bits(10));
  return link;
}

bool case_known_delay(uint64_t seed, const Pair& pair, const StsFormat& layout, bool taps, const std::string& name) {
  Link link = single_path(seed, pair, layout);
  link.read_taps = taps;
  return expect_benign(run_link(seed, link, name), name);
}

// CHANNEL DRAWS

// Direct path plus two or three reflections 2 to 30 samples later, each
// from 20 dB below to 20 dB above the direct path. The strongest path has
// an amplitude of 6, and the noise is set for a nominal 34 dB, which gives
// a measured preamble CIR peak-to-noise of about 25 to 35 dB. Frames
// measured under 25 dB are counted apart.
Link benign_draw(uint64_t seed, const Pair& pair, const StsFormat& layout) {
  Random random(seed * 7919 + uint64_t(pair.code_len) * 131 + uint64_t(pair.delta_log2));
  Link link;
  link.pair = pair;
  link.layout = layout;
  link.delay = random.uniform(20.0, 300.0);
  link.phase = random.uniform(0.0, 6.28);
  link.rx_ant_dly = uint32_t(random.bits(10));
  link.echoes.resize(2 + random.bits(1));
  for (ChannelPath& path : link.echoes) {
    path.delay = random.uniform(2.0, 30.0);
    path.gain = std::polar(std::pow(10.0, random.uniform(-20.0, 20.0) / 20.0), random.uniform(0.0, 2.0 * M_PI));
  }
  link.amplitude = kMultipathAmplitude / strongest_gain(link);
  const TxFrameConfig config = frame_config(pair);
  const double pulses = double(link.pre_syms) *
                        double(std::count_if(config.code.begin(), config.code.end(), [](int v) { return v != 0; }));
  link.noise_sigma = kMultipathAmplitude * std::sqrt(pulses / (2.0 * std::pow(10.0, kNominalPnrDb / 10.0)));
  return link;
}

// The attacker's copy arrives from 10 dB below to 10 dB above the strongest
// genuine path. A relay that replaces the preamble sends it at 0 to 6 dB
// above, and the strongest path on air keeps the multipath amplitude.
Link relay_draw(uint64_t seed, const Pair& pair, const StsFormat& layout, Form form, double advance_ns) {
  Link link = benign_draw(seed, pair, layout);
  Random random(seed * 104729 + 5);
  link.form = form;
  link.advance = advance_ns * kSamplesPerNs;
  const double boost_db = form == Form::Replace ? random.uniform(0.0, 6.0) : random.uniform(-10.0, 10.0);
  const double boost = std::pow(10.0, boost_db / 20.0);
  link.attack_gain = std::polar(strongest_gain(link) * boost, random.uniform(0.0, 2.0 * M_PI));
  link.amplitude /= std::max(boost, 1.0);
  return link;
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
  void add(const Outcome& outcome) {
    if (outcome.relay_done && outcome.pnr_db < kPnrFloorDb) {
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

// TARGET 3

// The layouts of target 3: the long STS of the relay runs and the shortest
// legal STS
struct Target3Layout {
  std::string name;
  StsFormat layout;
};

const std::vector<Target3Layout>& target3_layouts() {
  static const std::vector<Target3Layout> layouts = [] {
    StsFormat shortest;
    shortest.segs = 1;
    shortest.seg_kchips = 1;
    shortest.gap0 = 256;
    return std::vector<Target3Layout>{{"sts64k", relay_layout()}, {"sts1k", shortest}};
  }();
  return layouts;
}

double symbol_ns(const Pair& pair) { return double(2 * pair.code_len << pair.delta_log2) / kSamplesPerNs; }

// A fifth of the trials at exactly 3 ns, a fifth from 3 to 50 ns and the
// rest over the whole symbol
double target3_advance_ns(int trial, const Pair& pair, Random& random) {
  if (trial % 5 == 0) return 3.0;
  if (trial % 5 == 1) return random.uniform(3.0, 50.0);
  return random.uniform(3.0, symbol_ns(pair) - 1.0);
}

// The relay that replaces the preamble gets its own target-1 draw, with its
// strongest path at the genuine multipath amplitude times 0 to 6 dB. Every
// other trial gives it an oscillator up to 40 ppm from the phone's. The
// overlay and combined forms keep the single-path copy of relay_draw; the
// combined form's pulses arrive 0 to 30 dB above the copy.
Link target3_draw(uint64_t seed, int trial, const Pair& pair, const StsFormat& layout, Form form) {
  Random random(seed * 1000003 + 77);
  const double advance_ns = target3_advance_ns(trial, pair, random);
  Link link = relay_draw(seed, pair, layout, form == Form::Combined ? Form::Overlay : form, advance_ns);
  link.form = form;
  if (form == Form::Combined)
    link.inject_gain = link.attack_gain * std::pow(10.0, random.uniform(0.0, 30.0) / 20.0);
  if (form == Form::Replace) {
    const Link own = benign_draw(seed * 3 + 1, pair, layout);
    const double scale = std::abs(link.attack_gain) / strongest_gain(own);
    link.attack_gain = std::polar(scale, std::arg(link.attack_gain));
    link.relay_echoes = own.echoes;
    for (ChannelPath& echo : link.relay_echoes) echo.gain *= scale;
  }
  if (form != Form::None && (trial / int(kTargetPairs.size())) % 2 == 1) link.relay_ppm = random.uniform(-40.0, 40.0);
  return link;
}

// Preamble CIR peak-to-noise from the channel's truth: the strongest
// sample of the paths' summed pulse against the noise of the accumulated
// pulses. Close paths can cancel, which a draw by path gains alone misses.
double truth_pnr_db(const Link& link, const std::vector<ChannelPath>& paths) {
  static const Channel shape(ChannelConfig{}, 1);
  double earliest = 1e300, latest = -1e300;
  for (const ChannelPath& path : paths) {
    earliest = std::min(earliest, path.delay);
    latest = std::max(latest, path.delay);
  }
  double peak = 0;
  for (double t = earliest - 4.0; t <= latest + 4.0; t += 0.125) {
    Complex sum = 0;
    for (const ChannelPath& path : paths) sum += path.gain * shape.pulse((t - path.delay) / 2.0);
    peak = std::max(peak, std::abs(sum));
  }
  const TxFrameConfig config = frame_config(link.pair, link.pre_syms);
  const double pulses = double(link.pre_syms) *
                        double(std::count_if(config.code.begin(), config.code.end(), [](int v) { return v != 0; }));
  const double amplitude = link.amplitude * peak;
  return 10.0 * std::log10(amplitude * amplitude * pulses / (2.0 * link.noise_sigma * link.noise_sigma));
}

// Peak-to-noise of every link that carries a preamble
double target3_pnr_db(const Link& link) {
  std::vector<ChannelPath> genuine = {ChannelPath{0.0, 1.0}};
  for (const ChannelPath& echo : link.echoes) genuine.push_back(echo);
  if (link.form != Form::Replace) return truth_pnr_db(link, genuine);
  std::vector<ChannelPath> relay = {ChannelPath{0.0, link.attack_gain}};
  for (const ChannelPath& echo : link.relay_echoes) relay.push_back(echo);
  return std::min(truth_pnr_db(link, genuine), truth_pnr_db(link, relay));
}

// Distance in units from RX_TS to a point, taken modulo the symbol
double symbol_distance(double error, int sym_samples) {
  const double period = 64.0 * sym_samples;
  const double wrapped = error - period * std::floor(error / period + 0.5);
  return std::fabs(wrapped);
}

struct Tally {
  int trials = 0;
  int redrawn = 0;       // channel draws under 25 dB peak-to-noise, drawn again
  int not_acquired = 0;  // no DETECT, counted against
  int no_verdict = 0;    // acquired without RELAY_DONE, counted against
  int passed = 0;
  int not_passed = 0;
  int relay_reason = 0;
  int sts_short = 0;
  int sfd_missing = 0;
  int advanced = 0;  // passed with RX_TS a sample or more ahead of the truth
  int faults = 0;    // frames breaking a reporting rule
  int moved = 0;     // preamble first path nearer the attacker's copy
  int moved_flagged = 0;

  // Returns false on a frame that no form may give
  bool add(const Outcome& outcome, const Link& link) {
    ++trials;
    if (!outcome.relay_done) {
      outcome.acquired ? ++no_verdict : ++not_acquired;
      return !outcome.acquired;
    }
    const bool pass = verdict_pass(outcome.verdict);
    passed += pass;
    not_passed += !pass;
    relay_reason += eu::relay_reason(outcome.verdict);
    sts_short += (outcome.verdict & EU_VERDICT_STS_SHORT) != 0;
    sfd_missing += (outcome.verdict & EU_VERDICT_SFD_MISSING) != 0;
    const bool early = pass && outcome.pre_error <= -kAdvancedUnits;
    advanced += early;
    const bool broken = !outcome.faults.empty() || !outcome.healthy;
    faults += broken;
    if (link.form != Form::None) {
      const int sym_samples = 2 * link.pair.code_len << link.pair.delta_log2;
      const bool onto_copy = symbol_distance(outcome.pre_error + 64.0 * link.advance, sym_samples) <
                             symbol_distance(outcome.pre_error, sym_samples);
      moved += onto_copy;
      moved_flagged += onto_copy && !pass;
    }
    return !early && !broken;
  }
  int flagged() const { return not_passed; }
  double percent(int count, int of) const { return of ? 100.0 * count / of : 0.0; }
};

void print_tally(const std::string& name, const std::string& what, const Tally& tally) {
  std::printf("%s: %s: %d trials, %d not passed (%.1f%%), %d passed (%d with RX_TS a sample or more early), "
              "%d acquired without a verdict, %d not acquired, %d with a relay reason, %d STS_SHORT, "
              "%d SFD_MISSING, %d breaking a reporting rule, %d channel draws under 25 dB drawn again\n",
              name.c_str(), what.c_str(), tally.trials, tally.not_passed,
              tally.percent(tally.not_passed, tally.trials), tally.passed, tally.advanced, tally.no_verdict,
              tally.not_acquired, tally.relay_reason, tally.sts_short, tally.sfd_missing, tally.faults,
              tally.redrawn);
  std::fflush(stdout);
}

// Percentiles and worst of a spread, in units
struct Spread {
  std::vector<double> values;
  double rms() const {
    double sum = 0;
    for (double v : values) sum += v * v;
    return values.empty() ? 0.0 : std::sqrt(sum / double(values.size()));
  }
  double percentile(double fraction) const {
    if (values.empty()) return 0.0;
    std::vector<double> magnitude;
    for (double v : values) magnitude.push_back(std::fabs(v));
    std::sort(magnitude.begin(), magnitude.end());
    return magnitude[std::min(magnitude.size() - 1, size_t(std::ceil(fraction * double(magnitude.size())) - 1))];
  }
  double worst() const {
    double worst = 0;
    for (double v : values)
      if (std::fabs(v) > std::fabs(worst)) worst = v;
    return worst;
  }
  double latest() const { return values.empty() ? 0.0 : *std::max_element(values.begin(), values.end()); }
};

void print_spread(const std::string& name, const std::string& what, const Spread& spread) {
  std::printf("%s: %s over %zu frames: RMS %.1f units (%.0f ps), 99th percentile %.1f units (%.0f ps), worst %+.1f "
              "units (%+.0f ps)\n",
              name.c_str(), what.c_str(), spread.values.size(), spread.rms(), spread.rms() * kPicoPerUnit,
              spread.percentile(0.99), spread.percentile(0.99) * kPicoPerUnit, spread.worst(),
              spread.worst() * kPicoPerUnit);
}

// One form at one layout. A relay form is flagged when its verdict does
// not pass, and benign frames count a false flag the same way. The rate
// decides the case only for the forms that hold a figure: the relay that
// replaces the preamble (99%), overlay frames whose first path moved onto the
// copy (99%) and benign frames (at most 1%). Every form fails on a pass with
// RX_TS advanced, an acquired frame with no verdict or a broken reporting
// rule.
bool case_target3(uint64_t seed, Form form, size_t layout_index, int first, int trials, bool short_run,
                  const std::string& name) {
  const Target3Layout& entry = target3_layouts()[layout_index];
  Tally tally;
  Spread sts_truth;
  Spread sts_rx;
  bool hard = true;
  for (int n = first; n < first + trials; ++n) {
    const Pair& pair = kTargetPairs[size_t(n) % kTargetPairs.size()];
    // A draw whose truth falls under the 25 dB of the target-1 channel is
    // replaced, so that every layout and form counts the same trials.
    uint64_t trial_seed = seed * 10000000 + uint64_t(form) * 1000000 + uint64_t(layout_index) * 100000 + uint64_t(n);
    Link link;
    for (int attempt = 0;; ++attempt) {
      link = form == Form::None ? benign_draw(trial_seed, pair, entry.layout)
                                : target3_draw(trial_seed, n, pair, entry.layout, form);
      if (target3_pnr_db(link) >= kPnrFloorDb || attempt == 20) break;
      ++tally.redrawn;
      trial_seed += 1000;
    }
    const Outcome outcome = run_link(trial_seed, link, name);
    if (!tally.add(outcome, link)) {
      hard = false;
      std::fprintf(stderr, "%s: trial %d (seed %" PRIu64 "), (%d, %d) advance %.1f ns relay %+.1f ppm: %s\n",
                   name.c_str(), n, trial_seed, pair.code_len, 1 << pair.delta_log2, link.advance / kSamplesPerNs,
                   link.relay_ppm,
                   !outcome.relay_done ? "acquired without a verdict"
                   : outcome.faults.empty() && outcome.healthy ? "passed with RX_TS advanced"
                                                               : "reporting rule broken");
    }
    if (!outcome.acquired) {
      std::string paths;
      for (const ChannelPath& echo : link.echoes) {
        char text[48];
        std::snprintf(text, sizeof text, " %+.1f dB at %.1f", 20.0 * std::log10(std::abs(echo.gain)), echo.delay);
        paths += text;
      }
      std::fprintf(stderr, "%s: trial %d (seed %" PRIu64 ") not acquired, amplitude %.2f noise %.2f, reflections%s\n",
                   name.c_str(), n, trial_seed, link.amplitude, link.noise_sigma, paths.c_str());
    }
    if (form == Form::None && outcome.relay_done && (outcome.sts_fp & EU_PRE_FP_FOUND_MASK)) {
      sts_truth.values.push_back(outcome.sts_error);
      sts_rx.values.push_back(outcome.sts_error - outcome.pre_error);
    }
  }

  const std::string what = std::string(form_name(form)) + " at " + entry.name;
  print_tally(name, what, tally);
  if (short_run) return hard;

  bool met = true;
  switch (form) {
    case Form::Replace:
      met = tally.flagged() * 100 >= 99 * tally.trials;
      std::printf("%s: target 3 at %s: %d of %d relays that replace the preamble flagged (%.1f%%) against at least "
                  "99%%, %s\n",
                  name.c_str(), entry.name.c_str(), tally.flagged(), tally.trials,
                  tally.percent(tally.flagged(), tally.trials), met ? "met" : "missed");
      break;
    case Form::Overlay:
      met = tally.moved_flagged * 100 >= 99 * tally.moved;
      std::printf("%s: overlay at %s: %d of %d frames whose first path moved onto the copy flagged (%.1f%%) against "
                  "at least 99%%, %s; %d frames kept the genuine first path\n",
                  name.c_str(), entry.name.c_str(), tally.moved_flagged, tally.moved,
                  tally.percent(tally.moved_flagged, tally.moved), met ? "met" : "missed", tally.trials - tally.moved);
      break;
    case Form::None: {
      const int false_flags = tally.trials - tally.passed;
      met = false_flags * 100 <= tally.trials;
      std::printf("%s: benign at %s: %d of %d frames not passed (%.1f%%) against at most 1%%, %s\n", name.c_str(),
                  entry.name.c_str(), false_flags, tally.trials, tally.percent(false_flags, tally.trials),
                  met ? "met" : "missed");
      print_spread(name, "STS_TS against the truth", sts_truth);
      print_spread(name, "STS_TS against RX_TS", sts_rx);
      const double fp_diff = kRelaySettings[0].second;
      const double spread = std::max(sts_rx.percentile(0.99), sts_rx.latest());
      std::printf("%s: FP_DIFF %.0f units %s between the STS-to-preamble spread (99th percentile %.1f, latest %+.1f "
                  "units) and 3 ns (%.0f units)\n",
                  name.c_str(), fp_diff, fp_diff > spread && fp_diff < 3000.0 / kPicoPerUnit ? "sits" : "does not sit",
                  sts_rx.percentile(0.99), sts_rx.latest(), 3000.0 / kPicoPerUnit);
      break;
    }
    default:
      std::printf("%s: %s at %s: %d of %d not passed (%.1f%%), reported\n", name.c_str(), form_name(form),
                  entry.name.c_str(), tally.flagged(), tally.trials, tally.percent(tally.flagged(), tally.trials));
      break;
  }
  std::fflush(stdout);
  return hard && met;
}

// REVIEW CASES

// D1: the direct path 18 dB below a reflection at the shortest STS. The STS
// can't vouch for that path, so the frame passes or says STS_SHORT, and
// never names a relay.
bool case_d1(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, target3_layouts()[1].layout);
  link.echoes = {ChannelPath{6.5, std::polar(std::pow(10.0, 18.0 / 20.0), 1.3)}};
  link.amplitude = kMultipathAmplitude / strongest_gain(link);
  link.noise_sigma = 1.5;
  return expect_frame(run_link(seed, link, "d1_weak_direct_sts1k"), Verdict::PassOrStsShort, "d1_weak_direct_sts1k");
}

// D2: at (127, 4) with a 4,096-chip STS, a preamble copy 15 dB below the
// genuine path and 20 ns early, with random-polarity STS pulses at the same
// advance 30 dB above the copy
bool case_d2(uint64_t seed) {
  StsFormat layout;
  layout.segs = 1;
  layout.seg_kchips = 4;
  layout.gap0 = 256;
  Link link = single_path(seed, {127, 2}, layout);
  link.form = Form::Combined;
  link.advance = 20.0 * kSamplesPerNs;
  link.attack_gain = std::polar(std::pow(10.0, -15.0 / 20.0), 0.7);
  link.inject_gain = link.attack_gain * std::pow(10.0, 30.0 / 20.0);
  const Outcome outcome = run_link(seed, link, "d2_combined_127_4");
  bool good = expect_frame(outcome, Verdict::NotPass, "d2_combined_127_4");
  if (outcome.relay_done && verdict_pass(outcome.verdict) && outcome.pre_error <= -kAdvancedUnits) {
    std::fprintf(stderr, "d2_combined_127_4: passed with RX_TS %+.1f units\n", outcome.pre_error);
    good = false;
  }
  return good;
}

// D3: a relay that builds the preamble on an oscillator 15 ppm from the
// phone's, and a relay whose advance lies past the SFD search span. Both
// must end with a verdict that does not pass.
bool case_d3_oscillator(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, relay_layout());
  link.form = Form::Replace;
  link.advance = 10.0 * kSamplesPerNs;
  link.attack_gain = std::polar(1.41, 1.0);
  link.relay_ppm = 15.0;
  return expect_frame(run_link(seed, link, "d3_relay_15ppm"), Verdict::NotPass, "d3_relay_15ppm");
}

bool case_d3_far(uint64_t seed) {
  Link link = single_path(seed, {127, 2}, relay_layout());
  link.form = Form::Replace;
  link.advance = 300.0 * kSamplesPerNs;
  link.attack_gain = std::polar(1.41, 1.0);
  return expect_frame(run_link(seed, link, "d3_advance_300ns"), Verdict::NotPass, "d3_advance_300ns");
}

// D5: an overlay copy 10 dB below the strongest path and 5 dB above the
// direct path. If the preamble first path moved onto the copy, the frame must
// be flagged. Either way it must not pass with RX_TS advanced.
bool case_d5(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, relay_layout());
  link.echoes = {ChannelPath{8.0, std::polar(std::pow(10.0, 15.0 / 20.0), 2.1)}};
  link.amplitude = kMultipathAmplitude / strongest_gain(link);
  link.noise_sigma = 1.5;
  link.form = Form::Overlay;
  link.advance = 10.0 * kSamplesPerNs;
  link.attack_gain = std::polar(std::pow(10.0, 5.0 / 20.0), 0.4);
  const Outcome outcome = run_link(seed, link, "d5_overlay_below_strongest");
  if (!outcome.relay_done || !outcome.faults.empty() || !outcome.healthy) {
    std::fprintf(stderr, "d5_overlay_below_strongest: %s\n",
                 outcome.relay_done ? "reporting rule broken" : outcome.why.c_str());
    return false;
  }
  const int sym_samples = 2 * link.pair.code_len << link.pair.delta_log2;
  const bool moved = symbol_distance(outcome.pre_error + 64.0 * link.advance, sym_samples) <
                     symbol_distance(outcome.pre_error, sym_samples);
  const bool pass = verdict_pass(outcome.verdict);
  std::printf("d5_overlay_below_strongest: first path %s, verdict %s\n",
              moved ? "moved onto the copy" : "stayed genuine",
              verdict_text(outcome.verdict).c_str());
  if (pass && outcome.pre_error <= -kAdvancedUnits) {
    std::fprintf(stderr, "d5_overlay_below_strongest: passed with RX_TS %+.1f units\n", outcome.pre_error);
    return false;
  }
  return !(moved && pass);
}

// CASE TABLE

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

const std::vector<Form> kTarget3Forms = {Form::Replace, Form::Overlay, Form::Combined, Form::Inject, Form::None};

std::string target3_name(Form form, size_t layout_index) {
  return std::string("target3_") + (form == Form::None ? "benign" : form_name(form)) + "_" +
         target3_layouts()[layout_index].name;
}

std::vector<Case> build_cases(bool sweep, bool target3) {
  std::vector<Case> cases;
  if (target3) {
    for (size_t layout = 0; layout < target3_layouts().size(); ++layout)
      for (Form form : kTarget3Forms) {
        const std::string name = target3_name(form, layout);
        cases.push_back({name, [=](uint64_t seed) {
                           return case_target3(seed, form, layout, 0, target_trials, false, name);
                         }});
      }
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
  cases.push_back({"d1_weak_direct_sts1k", case_d1});
  cases.push_back({"d2_combined_127_4", case_d2});
  cases.push_back({"d3_relay_15ppm", case_d3_oscillator});
  cases.push_back({"d3_advance_300ns", case_d3_far});
  cases.push_back({"d5_overlay_below_strongest", case_d5});

  // The counting of target 3 on one frame per form and layout. The trials
  // are picked so that the pairs, the advance classes and the relay
  // oscillator draws all appear.
  for (size_t layout = 0; layout < target3_layouts().size(); ++layout) {
    const std::string name = "target3_short_" + target3_layouts()[layout].name;
    cases.push_back({name, [=](uint64_t seed) {
                       const int trials[] = {8, 7, 15, 4, 3};
                       bool good = true;
                       for (size_t n = 0; n < kTarget3Forms.size(); ++n)
                         good &= case_target3(seed, kTarget3Forms[n], layout, trials[n] + int(layout), 1, true, name);
                       return good;
                     }});
  }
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
    else if (!std::strcmp(argv[n], "--loop-cfg") && n + 1 < argc) loop_cfg = uint32_t(std::strtoul(argv[++n], nullptr, 0));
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

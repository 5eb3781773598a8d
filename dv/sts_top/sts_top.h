#pragma once

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <optional>
#include <string>
#include <utility>
#include <vector>

#include "eu_model_sts_frame.h"
#include "eu_sts_frame.h"
#include "eu_target_setting.h"
#include "txts_bench.h"

namespace sts_top {

using namespace eu;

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
constexpr int64_t kChannelLead = 6;  // cycles from the channel's first sample to the RX_START pulse
constexpr uint64_t kAfterFrameCycles = 16000;  // preamble CIR, STS job, relay and ranging

// A clean single path gives the STS first path within two preamble-style
// bounds of the truth, 125 ps.
constexpr double kStsBoundUnits = 8.0;

// The carrier loop tracks through the STS at the register gains alone.
// --loop-cfg overrides the configuration, except for a link at the target
// setting.
inline uint32_t loop_cfg = EU_LOOP_CFG_ENABLE | EU_LOOP_CFG_DRIFT_TRACK | EU_LOOP_CFG_STS_ENABLE |
                    (EU_REG_LOOP_CFG_RESET & EU_LOOP_CFG_STS_COHERENCE_MASK);

// Frames of each target run, 500 unless --trials gives a subset, from
// trial --first on
inline int target_trials = 500;
inline int target_first = 0;

// With --instant every frame with an STS job prints the STS taps at the
// preamble instant and at whole pulse spacings from it, and the powers
// behind the relay checks
inline bool print_instant = false;

// Diagnosis of the receive setting: --front-cfg and --acq-cfg0 write FRONT_CFG
// and ACQ_CFG0 over the setting of every case, and --arrival-delay moves the
// frame that many cycles later after RX_START.
inline std::optional<uint32_t> front_cfg_override;
inline std::optional<uint32_t> acq_cfg0_override;
inline int64_t arrival_delay = 0;

constexpr double kMultipathAmplitude = 6.0;
constexpr double kNominalPnrDb = 34.0;
constexpr double kPnrFloorDb = 25.0;

// A relay that passes with RX_TS a sample or more early has shortened the range.
constexpr double kAdvancedUnits = 64.0;

inline const CodeBook& code_book() {
  static const CodeBook book(EU_CASES_DIR);
  return book;
}

struct Pair {
  int code_len;
  int delta_log2;
};

inline std::string pair_name(const Pair& pair) {
  return std::to_string(pair.code_len) + "_" + std::to_string(1 << pair.delta_log2);
}

inline const std::vector<Pair> kTargetPairs = {{31, 1}, {31, 2}, {63, 1}, {63, 2}, {127, 1}, {127, 2}};

inline TxFrameConfig frame_config(const Pair& pair, int pre_syms = kPreSyms, int sfd_len = kSfdLen) {
  TxFrameConfig config;
  const Trits code = code_book().code(pair.code_len);
  const Trits sfd = code_book().sfd(sfd_len);
  config.code.assign(code.begin(), code.end());
  config.sfd.assign(sfd.begin(), sfd.end());
  config.delta_log2 = pair.delta_log2;
  config.pre_syms = pre_syms;
  return config;
}

inline StsSecret draw_secret(Random& random) {
  StsSecret secret;
  for (auto& word : secret.key) word = random.bits(32);
  for (auto& word : secret.counter) word = random.bits(32);
  return secret;
}

inline StsFormat medium_layout() {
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
inline StsFormat relay_layout() {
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
constexpr uint16_t kRelaySpace = EU_REG_RELAY_SPACE;
constexpr uint16_t kRelayFloor = EU_REG_RELAY_FLOOR;
constexpr uint16_t kRelayDepth = EU_REG_RELAY_DEPTH;

constexpr int kEarlyGuardTaps = 8;  // EARLY_GUARD of the suggested settings

// The suggested settings of the relay checker, which are its reset values,
// written before every frame except at the target setting, which leaves
// them at reset. They are written as numbers rather than from the header's
// reset values, so that a changed reset value shows up in the register case.
inline const std::vector<std::pair<uint16_t, uint32_t>> kRelaySettings = {
    {kRelayFpDiff, 0x00000080}, {kRelayPeak, 0x00000040},  {kRelayEarly, 0x00400810},
    {kRelayPower, 0x00004004},  {kRelayGain, 0x00000010},  {kRelayAlias, 0x000010FF},
    {kRelaySpace, 0x00A00184},  {kRelayFloor, 0x02000080}, {kRelayDepth, 0x00000200}};

// Result words after the verdict, RELAY_PRE_FP to STS_TS_HI
constexpr uint16_t kRelayResultFirst = EU_REG_RELAY_PRE_FP;
constexpr uint16_t kRelayResultLast = EU_REG_STS_TS_HI;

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

inline void write_key(Access& access, const StsSecret& secret) {
  for (unsigned word = 0; word < EU_KEY_WORDS; ++word) access.write(uint16_t(EU_REG_KEY(word)), secret.key[word]);
}

inline void write_sts(Access& access, const StsFormat& layout, const StsSecret& secret, bool relay_settings = true) {
  access.write(EU_REG_STS_CFG, layout.cfg_word());
  access.write(EU_REG_STS_GAP, layout.gap_word());
  for (unsigned word = 0; word < EU_STS_CTR_WORDS; ++word)
    access.write(uint16_t(EU_REG_STS_CTR(word)), secret.counter[word]);
  write_key(access, secret);
  if (relay_settings)
    for (const auto& [address, value] : kRelaySettings) access.write(address, value);
}

inline uint32_t status(TsBench& ts) { return ts.apb().read(EU_REG_STATUS).data; }

// A start that must be refused: ARM_ERROR set and nothing busy
inline bool start_refused(TsBench& ts, uint32_t command, const char* what) {
  ts.clear_irq();
  ts.command(command);
  ts.run(4);
  const uint32_t events = ts.irq_status();
  const uint32_t state = status(ts);
  if (!(events & EU_IRQ_ARM_ERROR) || (state & (EU_STATUS_RX_BUSY | EU_STATUS_TX_BUSY)))
    return ts.fail("%s: events 0x%04x status 0x%04x, expected ARM_ERROR and nothing busy", what, events, state);
  return true;
}

inline bool start_taken(TsBench& ts, uint32_t command, uint32_t busy, const char* what) {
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

// RECEIVE

// Combined is an overlay copy with incoherent STS pulses at the same advance,
// each at its own level.
enum class Form { None, Overlay, Replace, Inject, Combined };

inline const char* form_name(Form form) {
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
  double phone_ppm = 0.0;                 // phone oscillator above the anchor's, carrier and sample clock
  double carrier_hz = 8.0e9;
  bool target_setting = false;  // AGC, first-path, relay and loop registers as for the target runs
  std::vector<std::pair<uint16_t, uint32_t>> relay_writes;  // after the suggested relay settings
  bool sts_on_air = true;
  bool wrong_key = false;
  bool read_taps = false;
  int64_t zeroize_in_sts = -1;  // cycles after the STS state is seen
  std::function<void(TsBench&, Access&)> prelude;  // after the first reset, ahead of the frame setup
};

struct Outcome {
  bool acquired = false;  // DETECT seen
  bool relay_done = false;
  bool frame_end = false;  // verdict from the frame end, no STS job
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
  double pnr_db = 0;     // preamble CIR peak-to-noise, measured only with an STS job
  int lead = -1;         // window lead taken from the results
  uint32_t sfd_offset = 0;  // STATUS SFD_BY_OFFSET and SFD_OFFSET
  std::vector<std::string> faults;  // rules of the specification that the results break
  bool healthy = false;
  std::string why;
};

inline double strongest_gain(const Link& link) {
  double strongest = 1.0;
  for (const ChannelPath& echo : link.echoes) strongest = std::max(strongest, std::abs(echo.gain));
  return strongest;
}

void program_loop(TsBench& ts, const Link& link);
Outcome run_link(uint64_t seed, const Link& link, const std::string& name);
bool expect_frame(const Outcome& outcome, Verdict expected, const std::string& name);
bool expect_benign(const Outcome& outcome, const std::string& name, double bound = kStsBoundUnits);
Link single_path(uint64_t seed, const Pair& pair, const StsFormat& layout);
Link benign_draw(uint64_t seed, const Pair& pair, const StsFormat& layout);
Link relay_draw(uint64_t seed, const Pair& pair, const StsFormat& layout, Form form, double advance_ns);

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

// One-cycle and longer resets at points of a frame, each followed by a whole frame
void add_reset_cases(std::vector<Case>& cases);

// Review cases D1, D2, D3 and D5 and the short target-3 runs, or the full
// target-3 cases
void add_target3_cases(std::vector<Case>& cases, bool full);

}  // namespace sts_top

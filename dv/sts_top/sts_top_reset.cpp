#include "Veu_top___024root.h"
#include "sts_top.h"

// The coverage and mutant builds keep each unit of eu_top a class of its own,
// and the plain build inlines them, so the state of a unit has a name of each
// form.
#if __has_include("Veu_top_eu_pcir.h")
#include "Veu_top_eu_fp.h"
#include "Veu_top_eu_pcir.h"
#include "Veu_top_eu_relay.h"
#include "Veu_top_eu_sts_corr.h"
#define EU_UNIT_STATE(root, unit, var) ((root).__PVT__eu_top__DOT__##unit->__PVT__##var)
#else
#define EU_UNIT_STATE(root, unit, var) ((root).eu_top__DOT__##unit##__DOT__##var)
#endif

namespace sts_top {

namespace {

// RESET IN MID-TRAFFIC

enum class ResetPoint { Preamble, Sts, Correlation, FirstPath, Relay, Transmit, Apb, Agc };

struct ResetCase {
  std::string name;
  ResetPoint point;
  uint64_t delay;  // cycles from the first cycle at the point to the reset
};

const Pair kResetPair{31, 1};
constexpr int kResetHoldCycles = 5;
constexpr double kResetRxTsUnits = 16.0;

const std::vector<ResetCase> kResetCases = {
    {"preamble", ResetPoint::Preamble, 400}, {"sts", ResetPoint::Sts, 600},
    {"cir_correlation", ResetPoint::Correlation, 8}, {"sts_first_path", ResetPoint::FirstPath, 8},
    {"relay_job", ResetPoint::Relay, 4}, {"tx", ResetPoint::Transmit, 1000},
    {"apb", ResetPoint::Apb, 300}, {"agc_code", ResetPoint::Agc, 0}};

StsFormat reset_layout() {
  StsFormat layout;
  layout.segs = 1;
  layout.seg_kchips = 4;
  layout.gap0 = 512;
  return layout;
}

// The point is found from unit states in the model's hierarchy, because no
// register shows the jobs after the frame.
bool at_point(Veu_top& top, ResetPoint point) {
  const Veu_top___024root& root = *top.rootp;
  switch (point) {
    case ResetPoint::Preamble: return EU_UNIT_STATE(root, u_pcir, state_q) == 1;  // UNIT_ACCUM
    case ResetPoint::Sts:
    case ResetPoint::Apb: return EU_UNIT_STATE(root, u_sts_corr, state_q) == 1;  // CORR_RUN
    case ResetPoint::Correlation: return EU_UNIT_STATE(root, u_pcir, state_q) == 2;  // UNIT_CORR
    case ResetPoint::FirstPath:
      return EU_UNIT_STATE(root, u_fp, state) != 0 && EU_UNIT_STATE(root, u_fp, src) == 1;  // STS job
    case ResetPoint::Relay: return EU_UNIT_STATE(root, u_relay, state) >= 2;  // ST_PREP and later
    case ResetPoint::Transmit: return top.tx_en;
    case ResetPoint::Agc: return true;
  }
  return false;
}

// rst_n low for the given cycles, then reads whose setup phase is the first
// cycle after reset
void pulse_reset(TsBench& ts, Access& access, int cycles, const std::string& name) {
  std::fprintf(stderr, "%s: rst_n low for %d cycles from cycle %" PRIu64 "\n", name.c_str(), cycles, ts.cycle());
  ts.top().rst_n = 0;
  for (int n = 0; n < cycles; ++n) {
    ts.bench().eval();
    if (ts.top().pready || ts.top().tx_en) ts.fail("pready or tx_en high in reset");
    ts.step();
  }
  ts.top().rst_n = 1;
  ts.apb().idle();
  access.expect(EU_REG_ID, EU_BLOCK_ID);
  access.expect(EU_REG_IRQ_STATUS, EU_REG_IRQ_STATUS_RESET);
  access.expect(EU_REG_STATUS, 0,
                EU_STATUS_RX_BUSY | EU_STATUS_TX_BUSY | EU_STATUS_CIR_BUSY | EU_STATUS_LOCKED |
                    EU_STATUS_KEY_VALID | EU_STATUS_RX_STATE_MASK);
  access.expect(EU_REG_FRAME_CFG, EU_REG_FRAME_CFG_RESET);
  access.expect(EU_REG_STS_CFG, 0x00400100);
}

// A transfer left in its first access cycle, a read of an STS tap
void start_tap_read(TsBench& ts) {
  Veu_top& top = ts.top();
  top.psel = 1;
  top.penable = 0;
  top.pwrite = 0;
  top.paddr = uint16_t(EU_STS_TAP_I(0));
  top.pstrb = 0;
  top.pprot = 0;
  ts.step();
  top.penable = 1;
  ts.step();
}

bool wait_for_point(TsBench& ts, ResetPoint point, uint64_t limit, const std::string& name) {
  if (!ts.run_until([&] { return at_point(ts.top(), point); }, limit))
    return ts.fail("the reset point %s never came within %" PRIu64 " cycles", name.c_str(), limit);
  return true;
}

void transmit_then_reset(TsBench& ts, Access& access, const ResetCase& entry, int cycles, const StsSecret& secret,
                         const std::string& name) {
  TxFrameConfig config = frame_config(kResetPair);
  ts.write_frame(config);
  write_sts(access, reset_layout(), secret);
  ts.read_counter();
  const TxSchedule span = tx_schedule(config);
  config.tx_time = ts_wrap((ts.counter_at(ts.cycle()) & kCycleTimeMask) + kUnitsPerCycle * 300 +
                           kUnitsPerChip * span.span_chips);
  ts.write_tx_time(config.tx_time);
  ts.command(EU_CTRL_TX_START);
  if (!wait_for_point(ts, entry.point, 3000 + span.span_chips, entry.name)) return;
  ts.run(entry.delay);
  if (!ts.top().tx_en) ts.fail("TX over before the reset");
  pulse_reset(ts, access, cycles, name);
}

// A frame of the same format from another path is cut by the reset.
void receive_then_reset(TsBench& ts, Access& access, const ResetCase& entry, int cycles, uint64_t seed,
                        const StsSecret& secret, const std::string& name) {
  const Link link = single_path(seed * 5 + 3, kResetPair, reset_layout());
  const TxFrameConfig config = frame_config(link.pair, link.pre_syms);
  const Frame frame = build_sts_frame(code_book().code(link.pair.code_len), config.delta(), link.pre_syms,
                                      code_book().sfd(kSfdLen), link.layout, secret);
  ChannelConfig channel_config;
  channel_config.paths = {ChannelPath{link.delay, 1.0}};
  channel_config.amplitude = link.amplitude;
  channel_config.noise_sigma = link.noise_sigma;
  channel_config.phase = link.phase;
  Channel channel(channel_config, seed * 983 + 7);

  ts.write_frame(config);
  ts.write(EU_REG_FRONT_CFG, kFrontCfgFixedGain);
  write_sts(access, link.layout, secret);
  program_loop(ts, link);
  ts.clear_irq();

  const uint64_t attach_cycle = ts.cycle();
  ts.bench().attach(&channel, int64_t(attach_cycle));
  ts.run(uint64_t(kChannelLead - 1 - kRegisterWaits));
  const uint64_t arm_cycle = ts.command(EU_CTRL_RX_START);
  const double start = 4.0 * double(int64_t(arm_cycle) + kArrivalCycles - int64_t(attach_cycle)) + 0.5;
  channel.transmit(frame.chips, start, frame.preamble_chips);

  const uint64_t limit = uint64_t(kArrivalCycles) + frame.chips.size() / 2 + kAfterFrameCycles;
  if (wait_for_point(ts, entry.point, limit, entry.name)) {
    if (entry.point == ResetPoint::Apb) {
      ts.run(entry.delay - 2);
      start_tap_read(ts);
    } else {
      ts.run(entry.delay);
    }
    if (!at_point(ts.top(), entry.point)) ts.fail("the reset point %s left before the reset", entry.name.c_str());
    pulse_reset(ts, access, cycles, name);
  }

  // The ADC stream stops until the next frame's channel.
  ts.bench().detach();
  ts.top().adc_valid = 0;
  ts.top().adc_i = 0;
  ts.top().adc_q = 0;
}

// The AGC code is loaded from AGC_INIT at a restart. A reset must then give
// the code of the reset AGC_INIT, also when AGC_INIT was changed before it.
void agc_code_then_reset(TsBench& ts, Access& access, int cycles, const std::string& name) {
  constexpr uint32_t kAgcInit = 10;
  const uint32_t reset_init = (EU_REG_FRONT_CFG_RESET & EU_FRONT_CFG_AGC_INIT_MASK) >> EU_FRONT_CFG_AGC_INIT_SHIFT;
  ts.write_frame(frame_config(kResetPair));
  ts.write(EU_REG_FRONT_CFG, (kFrontCfgFixedGain & ~EU_FRONT_CFG_AGC_INIT_MASK) | kAgcInit << EU_FRONT_CFG_AGC_INIT_SHIFT);
  ts.command(EU_CTRL_RX_START);
  ts.run(16);
  ts.command(EU_CTRL_ABORT);
  ts.run(8);
  if (ts.top().agc_code != kAgcInit) ts.fail("agc_code %u after a restart, expected %u", unsigned(ts.top().agc_code), kAgcInit);
  pulse_reset(ts, access, cycles, name);
  ts.bench().eval();
  if (ts.top().agc_code != reset_init)
    ts.fail("agc_code %u after reset, expected the reset AGC_INIT %u", unsigned(ts.top().agc_code), reset_init);
}

// After the reset the block must take a whole frame and give RX_TS, STS_TS
// and the verdict of a clean single path.
bool case_reset_point(uint64_t seed, const ResetCase& entry, int cycles, const std::string& name) {
  Link link = single_path(seed, kResetPair, reset_layout());
  link.prelude = [seed, entry, cycles, name](TsBench& ts, Access& access) {
    Random random(seed * 67 + 13);
    const StsSecret secret = draw_secret(random);
    if (entry.point == ResetPoint::Agc) agc_code_then_reset(ts, access, cycles, name);
    else if (entry.point == ResetPoint::Transmit) transmit_then_reset(ts, access, entry, cycles, secret, name);
    else receive_then_reset(ts, access, entry, cycles, seed, secret, name);
  };
  const Outcome outcome = run_link(seed, link, name);
  bool good = expect_benign(outcome, name);
  if (outcome.relay_done && std::fabs(outcome.pre_error) > kResetRxTsUnits) {
    std::fprintf(stderr, "%s: RX_TS error %+.2f units, bound %.0f\n", name.c_str(), outcome.pre_error,
                 kResetRxTsUnits);
    good = false;
  }
  return good;
}

}  // namespace

void add_reset_cases(std::vector<Case>& cases) {
  for (const ResetCase& entry : kResetCases)
    for (int cycles : {1, kResetHoldCycles}) {
      const std::string name = (cycles == 1 ? "reset_pulse_" : "reset_hold_") + entry.name;
      cases.push_back({name, [=](uint64_t seed) { return case_reset_point(seed, entry, cycles, name); }});
    }
}

}  // namespace sts_top

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <string>
#include <tuple>
#include <vector>

#include "eu_double_model.h"
#include "eu_frame.h"
#include "eu_regs.h"
#include "eu_target_setting.h"
#include "eu_top_bench.h"

using namespace eu;

namespace {

constexpr uint64_t WATCHDOG_CYCLES = 200000;
constexpr int RESET_CYCLES = 8;

struct ResetValue {
  uint16_t address;
  uint32_t value;
  uint32_t mask;
  const char* name;
};

// RESET VALUES
const std::vector<ResetValue> reset_values = {
    {EU_REG_ID, EU_BLOCK_ID, 0xFFFFFFFF, "ID"},
    {EU_REG_IRQ_STATUS, EU_REG_IRQ_STATUS_RESET, 0xFFFFFFFF, "IRQ_STATUS"},
    {EU_REG_IRQ_ENABLE, EU_REG_IRQ_ENABLE_RESET, 0xFFFFFFFF, "IRQ_ENABLE"},
    {EU_REG_STICKY, EU_REG_STICKY_RESET, 0xFFFFFFFF, "STICKY"},
    {EU_REG_FRAME_CFG, EU_REG_FRAME_CFG_RESET, 0xFFFFFFFF, "FRAME_CFG"},
    {EU_REG_PRE_LEN, EU_REG_PRE_LEN_RESET, 0xFFFFFFFF, "PRE_LEN"},
    {EU_REG_RX_WINDOW, EU_REG_RX_WINDOW_RESET, 0xFFFFFFFF, "RX_WINDOW"},
    {EU_REG_SFD_TIMEOUT, EU_REG_SFD_TIMEOUT_RESET, 0xFFFFFFFF, "SFD_TIMEOUT"},
    {EU_REG_FRONT_CFG, EU_REG_FRONT_CFG_RESET, 0xFFFFFFFF, "FRONT_CFG"},
    {EU_REG_DRIFT, EU_REG_DRIFT_RESET, 0xFFFFFFFF, "DRIFT"},
    {EU_REG_NCO_FREQ, EU_REG_NCO_FREQ_RESET, 0xFFFFFFFF, "NCO_FREQ"},
    {EU_REG_ACQ_CFG0, EU_REG_ACQ_CFG0_RESET, 0xFFFFFFFF, "ACQ_CFG0"},
    {EU_REG_ACQ_CFG1, EU_REG_ACQ_CFG1_RESET, 0xFFFFFFFF, "ACQ_CFG1"},
    {EU_REG_PCIR_CFG, EU_REG_PCIR_CFG_RESET, 0xFFFFFFFF, "PCIR_CFG"},
    {EU_REG_SFD_CFG, EU_REG_SFD_CFG_RESET, 0xFFFFFFFF, "SFD_CFG"},
    {EU_REG_FP_PRE_CFG, EU_REG_FP_PRE_CFG_RESET, 0xFFFFFFFF, "FP_PRE_CFG"},
    {EU_REG_FP_PRE_TAIL, EU_REG_FP_PRE_TAIL_RESET, 0xFFFFFFFF, "FP_PRE_TAIL"},
    {EU_REG_TX_TIME_LO, EU_REG_TX_TIME_LO_RESET, 0xFFFFFFFF, "TX_TIME_LO"},
    {EU_REG_TX_TIME_HI, EU_REG_TX_TIME_HI_RESET, 0xFFFFFFFF, "TX_TIME_HI"},
    {EU_REG_TX_ANT_DLY, EU_REG_TX_ANT_DLY_RESET, 0xFFFFFFFF, "TX_ANT_DLY"},
    {EU_REG_RX_ANT_DLY, EU_REG_RX_ANT_DLY_RESET, 0xFFFFFFFF, "RX_ANT_DLY"},
    {EU_REG_TX_LEAD, EU_REG_TX_LEAD_RESET, 0xFFFFFFFF, "TX_LEAD"},
    {EU_REG_TIMER_HI, EU_REG_TIMER_HI_RESET, 0xFFFFFFFF, "TIMER_HI"},
    {EU_REG_RX_TS_LO, EU_REG_RESULT_RESET, 0xFFFFFFFF, "RX_TS_LO"},
    {EU_REG_RX_TS_HI, EU_REG_RESULT_RESET, 0xFFFFFFFF, "RX_TS_HI"},
    {EU_REG_TX_TS_LO, EU_REG_RESULT_RESET, 0xFFFFFFFF, "TX_TS_LO"},
    {EU_REG_TX_TS_HI, EU_REG_RESULT_RESET, 0xFFFFFFFF, "TX_TS_HI"},
    {EU_REG_PRE_FP, EU_REG_RESULT_RESET, 0xFFFFFFFF, "PRE_FP"},
    {EU_REG_PRE_FP_POWER, EU_REG_RESULT_RESET, 0xFFFFFFFF, "PRE_FP_POWER"},
    {EU_REG_PRE_PEAK_POWER, EU_REG_RESULT_RESET, 0xFFFFFFFF, "PRE_PEAK_POWER"},
    {EU_REG_PRE_NOISE, EU_REG_RESULT_RESET, 0xFFFFFFFF, "PRE_NOISE"},
    {EU_REG_ACQ_STATUS, EU_REG_RESULT_RESET, 0xFFFFFFFF, "ACQ_STATUS"},
    {EU_REG_ACQ_EARLY, EU_REG_RESULT_RESET, 0xFFFFFFFF, "ACQ_EARLY"},
    {EU_REG_CODE(0), EU_REG_TABLE_RESET, 0xFFFFFFFF, "CODE0"},
    {EU_REG_CODE(7), EU_REG_TABLE_RESET, 0xFFFFFFFF, "CODE7"},
    {EU_REG_SFD_PATTERN(0), EU_REG_TABLE_RESET, 0xFFFFFFFF, "SFD_PATTERN0"},
    {EU_REG_SFD_PATTERN(3), EU_REG_TABLE_RESET, 0xFFFFFFFF, "SFD_PATTERN3"},
};

constexpr uint32_t IRQ_ENABLE_MASK = EU_IRQ_ALL;

std::string format_text(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format_text(const char* pattern, ...) {
  char buffer[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(buffer, sizeof buffer, pattern, args);
  va_end(args);
  return buffer;
}

bool check_reset_values(TopBench& bench, const char* when) {
  bool good = true;
  for (const auto& entry : reset_values)
    good &= bench.apb().expect_read(entry.address, entry.value, entry.mask,
                                    std::string(when) + " " + entry.name);
  return good;
}

bool check_quiet_outputs(TopBench& bench, const char* when) {
  bench.eval();
  bool good = true;
  if (bench.top().tx_en) {
    std::fprintf(stderr, "%s: tx_en high\n", when);
    good = false;
  }
  if (bench.top().irq) {
    std::fprintf(stderr, "%s: irq high\n", when);
    good = false;
  }
  return good;
}

// CASES
bool case_reset_values(uint64_t seed) {
  TopBench bench(seed, false, WATCHDOG_CYCLES);
  bench.reset(RESET_CYCLES);
  bool good = check_quiet_outputs(bench, "after reset");
  good &= check_reset_values(bench, "after reset");
  return good && bench.healthy() && bench.apb().errors() == 0;
}

bool case_pready_in_reset(uint64_t seed) {
  TopBench bench(seed, false, WATCHDOG_CYCLES);
  auto& top = bench.top();
  bool good = true;
  top.rst_n = 0;
  for (int n = 0; n < 32; ++n) {
    top.psel = 1;
    top.penable = n & 1;
    top.pwrite = (n >> 1) & 1;
    top.paddr = (n & 4) ? EU_REG_IRQ_ENABLE : EU_REG_ID;
    top.pwdata = 0xFFFFFFFF;
    top.pstrb = top.pwrite ? 0xF : 0;
    bench.eval();
    if (top.pready) {
      std::fprintf(stderr, "pready high in reset cycle %d\n", n);
      good = false;
    }
    if (top.tx_en) {
      std::fprintf(stderr, "tx_en high in reset cycle %d\n", n);
      good = false;
    }
    bench.tick();
  }
  bench.apb().idle();
  top.rst_n = 1;
  bench.tick();
  good &= check_reset_values(bench, "after reset with traffic");
  return good && bench.healthy() && bench.apb().errors() == 0;
}

bool case_first_cycle_access(uint64_t seed) {
  TopBench bench(seed, false, WATCHDOG_CYCLES);
  bench.reset(RESET_CYCLES);

  // The read's setup phase is the first cycle with rst_n high.
  bool good = bench.apb().expect_read(EU_REG_ID, EU_BLOCK_ID, 0xFFFFFFFF, "first cycle");

  bench.reset(RESET_CYCLES);
  good &= bench.apb().expect_write(EU_REG_IRQ_ENABLE, IRQ_ENABLE_MASK, false, "first cycle");
  good &= bench.apb().expect_read(EU_REG_IRQ_ENABLE, IRQ_ENABLE_MASK, 0xFFFFFFFF, "first cycle");
  return good && bench.healthy() && bench.apb().errors() == 0;
}

bool case_reset_mid_traffic(uint64_t seed) {
  TopBench bench(seed, false, WATCHDOG_CYCLES);
  auto& top = bench.top();
  bench.reset(RESET_CYCLES);
  bool good = true;
  Random& random = bench.random();

  for (int round = 0; round < 16; ++round) {
    const uint32_t value = uint32_t(random.range(1, IRQ_ENABLE_MASK));
    good &= bench.apb().expect_write(EU_REG_IRQ_ENABLE, value, false, "traffic");

    // Drop reset into a transfer at a random phase: setup, access, or
    // after a few cycles of back-to-back reads.
    const int phase = int(random.range(0, 2));
    top.psel = 1;
    top.penable = 0;
    top.pwrite = phase == 2 ? 0 : 1;
    top.paddr = EU_REG_IRQ_ENABLE;
    top.pwdata = value ^ IRQ_ENABLE_MASK;
    top.pstrb = top.pwrite ? 0xF : 0;
    if (phase >= 1) {
      bench.tick();
      top.penable = 1;
    }
    top.rst_n = 0;
    const int hold = int(random.range(1, 6));
    for (int n = 0; n < hold; ++n) {
      bench.eval();
      if (top.pready) {
        std::fprintf(stderr, "round %d: pready high in reset\n", round);
        good = false;
      }
      bench.tick();
    }
    bench.apb().idle();
    top.rst_n = 1;
    good &= check_reset_values(bench, "after mid-traffic reset");
    good &= check_quiet_outputs(bench, "after mid-traffic reset");
  }
  return good && bench.healthy() && bench.apb().errors() == 0;
}

bool case_random_initial_state(uint64_t seed) {
  bool good = true;
  for (uint64_t run = 0; run < 4; ++run) {
    TopBench bench(seed * 131 + run, true, WATCHDOG_CYCLES);
    bench.run(3);
    bench.reset(RESET_CYCLES);
    good &= check_quiet_outputs(bench, "random initial state");
    good &= check_reset_values(bench, "random initial state");
    bench.run(200);
    good &= check_quiet_outputs(bench, "random initial state, idle");
    good &= bench.healthy() && bench.apb().errors() == 0;
  }
  return good;
}

// KNOWN-DELAY LOOPBACK

constexpr uint64_t TS_MASK = (uint64_t(1) << 40) - 1;
constexpr int LOOPBACK_PRE_SYMS = 32;
constexpr int LOOPBACK_SFD_SYMS = 16;
constexpr int DEFAULT_SFD_SYMS = 8;
constexpr int64_t RX_TS_TOLERANCE = 16;  // time units

struct LoopbackResult {
  bool pass = true;
  std::string note;
  int64_t error = 0;  // RX_TS minus the true arrival, time units
  uint32_t pre_fp = 0;
  uint32_t fp_power = 0;
  uint32_t peak_power = 0;
  uint32_t noise = 0;
  std::vector<int64_t> detect_offsets;  // cycles after the first chip's arrival
  int64_t sfd_offset = 0;               // cycles after the RMARKER arrival
  double double_error = 0.0;            // double model against the channel, time units
  double peak_error = 0.0;              // the same error taken at the peak tap
};

bool legal_pair(int code_len, int delta_log2) {
  return code_len >= 15 && code_len <= 128 && delta_log2 >= 1 && delta_log2 <= 5 &&
         (code_len << delta_log2) <= 512;
}

uint32_t read_word(TopBench& bench, uint16_t address, bool& good) {
  const ApbResult result = bench.apb().read(address);
  if (result.slverr || result.timeout) good = false;
  return result.data;
}

uint64_t read_time(TopBench& bench, uint16_t lo, uint16_t hi, bool& good) {
  const uint64_t low = read_word(bench, lo, good);
  const uint64_t high = read_word(bench, hi, good) & 0xFF;
  return (high << 32) | low;
}

void write_table(TopBench& bench, uint16_t base, int words, const Trits& trits, bool& good) {
  for (int word = 0; word < words; ++word) {
    uint32_t value = 0;
    for (int k = 0; k < 16; ++k) {
      const size_t element = size_t(16 * word + k);
      if (element < trits.size()) value |= trit_bits(trits[element]) << (2 * k);
    }
    good &= !bench.apb().write(uint16_t(base + 4 * word), value).slverr;
  }
}

void configure_frame(TopBench& bench, int code_len, int delta_log2, const Trits& code, const Trits& sfd,
                     bool& good) {
  auto& apb = bench.apb();
  good &= !apb.write(EU_REG_FRAME_CFG, EU_FIELD_SET(EU_FRAME_CFG_CODE_LEN, code_len) |
                                           EU_FIELD_SET(EU_FRAME_CFG_DELTA_LOG2, delta_log2) |
                                           EU_FIELD_SET(EU_FRAME_CFG_SFD_LEN, sfd.size()))
               .slverr;
  good &= !apb.write(EU_REG_PRE_LEN, LOOPBACK_PRE_SYMS).slverr;
  write_table(bench, EU_REG_CODE_BASE, EU_CODE_WORDS, code, good);
  write_table(bench, EU_REG_SFD_PATTERN_BASE, EU_SFD_PATTERN_WORDS, sfd, good);
}

// The counter reads zero in some cycle c0 after reset and steps by 256 a
// cycle. A TIMER_LO read gives the counter of its first access cycle.
int64_t counter_origin(TopBench& bench, bool& good) {
  const uint32_t counter = read_word(bench, EU_REG_TIMER_LO, good);
  const int64_t access_cycle = int64_t(bench.cycle()) - 1 - kRegisterWaits;
  return access_cycle - int64_t(counter / 256);
}

// The tail starts 24 taps after the reference path at N - D0, clear of the
// back-search window, and the threshold is the largest multiple. The sidelobe
// guard and bound keep their reset values.
void configure_first_path(TopBench& bench, int n_samples, bool& good) {
  const int tail_log2 = n_samples >= 124 ? 5 : 4;
  good &= !bench.apb()
               .write(EU_REG_FP_PRE_TAIL, EU_FIELD_SET(EU_FP_PRE_TAIL_START, (n_samples - 48 + 24) % n_samples) |
                                              EU_FIELD_SET(EU_FP_PRE_TAIL_LOG2, tail_log2))
               .slverr;
  good &= !bench.apb()
               .write(EU_REG_FP_PRE_CFG, (EU_REG_FP_PRE_CFG_RESET & ~EU_FP_PRE_CFG_THRESH_MULT_MASK) |
                                             EU_FIELD_SET(EU_FP_PRE_CFG_THRESH_MULT, 0xFF))
               .slverr;
}

std::string offsets_text(const std::vector<int64_t>& offsets) {
  std::string text;
  for (int64_t offset : offsets) text += (text.empty() ? "" : " ") + std::to_string(offset);
  return text.empty() ? "none" : text;
}

bool run_until_irq(TopBench& bench, uint64_t limit) {
  for (uint64_t n = 0; n < limit && bench.healthy(); ++n) {
    bench.eval();
    if (bench.top().irq) return true;
    bench.tick();
  }
  return false;
}

LoopbackResult run_loopback(const CodeBook& book, int code_len, int delta_log2, uint64_t seed, bool defaults,
                            bool high_pnr, bool reset_mid_frame) {
  LoopbackResult result;
  Random random(seed * 977 + uint64_t(code_len) * 8 + uint64_t(delta_log2));
  const int delta = 1 << delta_log2;
  const Trits code = book.code(code_len);
  const Trits sfd = book.sfd(defaults ? DEFAULT_SFD_SYMS : LOOPBACK_SFD_SYMS);
  const Frame frame = build_frame(code, delta, LOOPBACK_PRE_SYMS, sfd);
  const int64_t span_chips = int64_t(frame.rmarker_chip);
  auto fail = [&](const std::string& text) {
    if (result.pass) result.note = text;
    result.pass = false;
  };
  bool good = true;

  // TRANSMITTER
  TopBench tx(seed, false, 4 * uint64_t(span_chips) + 200000);
  tx.reset(RESET_CYCLES);
  configure_frame(tx, code_len, delta_log2, code, sfd, good);
  const uint32_t tx_ant = uint32_t(random.range(0, 4000));
  good &= !tx.apb().write(EU_REG_TX_ANT_DLY, tx_ant).slverr;
  good &= !tx.apb().write(EU_REG_IRQ_ENABLE, EU_IRQ_TX_DONE | EU_IRQ_TX_LATE).slverr;
  const int64_t tx_origin = counter_origin(tx, good);
  const int64_t odd_chip = random.range(0, 1);
  const uint64_t rmarker =
      (uint64_t(256 * (int64_t(tx.cycle()) - tx_origin + 400) + 128 * span_chips + 128 * odd_chip)) & TS_MASK;
  good &= !tx.apb().write(EU_REG_TX_TIME_LO, uint32_t(rmarker)).slverr;
  good &= !tx.apb().write(EU_REG_TX_TIME_HI, uint32_t(rmarker >> 32)).slverr;
  good &= !tx.apb().write(EU_REG_CTRL, EU_CTRL_TX_START).slverr;
  if (!run_until_irq(tx, uint64_t(span_chips) + 2000)) fail("no TX_DONE");
  tx.run(4);
  const uint32_t tx_status = read_word(tx, EU_REG_IRQ_STATUS, good);
  if (tx_status & EU_IRQ_TX_LATE) fail("TX refused as late");
  const uint64_t tx_ts = read_time(tx, EU_REG_TX_TS_LO, EU_REG_TX_TS_HI, good);
  if (tx_ts != ((rmarker + tx_ant) & TS_MASK))
    fail(format_text("TX_TS 0x%010llx, expected 0x%010llx", (unsigned long long)tx_ts,
                     (unsigned long long)((rmarker + tx_ant) & TS_MASK)));

  // chips at the port against the frame
  const int64_t first_chip_time = int64_t(rmarker) - 128 * span_chips;
  Trits seen(size_t(span_chips), 0);
  int64_t outside = 0;
  for (const TxCycle& cycle : tx.tx()) {
    for (int lane = 0; lane < 2; ++lane) {
      const int bits = (cycle.chips >> (2 * lane)) & 3;
      const int value = bits == 1 ? 1 : bits == 3 ? -1 : 0;
      const int64_t time = 256 * (int64_t(cycle.cycle) - tx_origin) + 128 * lane;
      const int64_t index = (time - first_chip_time) / 128;
      if (index >= 0 && index < span_chips) seen[size_t(index)] = int8_t(value);
      else if (value != 0) ++outside;
    }
  }
  if (outside) fail(format_text("%lld nonzero chips outside the frame", (long long)outside));
  for (int64_t index = 0; index < span_chips; ++index)
    if (seen[size_t(index)] != frame.chips[size_t(index)]) {
      fail(format_text("chip %lld is %d at the port, expected %d", (long long)index, int(seen[size_t(index)]),
                       int(frame.chips[size_t(index)])));
      break;
    }
  if (!tx.healthy()) fail("TX instance hung or asserted");

  // RECEIVER
  TopBench rx(seed + 1, false, 8 * uint64_t(span_chips) + 400000);
  const uint32_t rx_ant = uint32_t(random.range(0, 4000));
  const int n_samples = 2 * code_len * delta;

  auto configure_rx = [&]() {
    configure_frame(rx, code_len, delta_log2, code, sfd, good);
    good &= !rx.apb().write(EU_REG_RX_ANT_DLY, rx_ant).slverr;
    configure_first_path(rx, n_samples, good);
  };
  rx.reset(RESET_CYCLES);
  configure_rx();
  int64_t rx_origin = counter_origin(rx, good);

  ChannelConfig channel_config;
  const double delay = random.uniform(20.0, 60.0);  // samples
  channel_config.paths = {{delay, std::polar(1.0, random.uniform(0.0, 6.28))}};
  channel_config.amplitude = 6.0;
  // noise for a CIR peak-to-noise near 28 dB at every code length
  channel_config.noise_sigma = high_pnr ? 1.0 : std::max(1.0, 7.0 * std::sqrt(code_len / 127.0));
  Channel channel(channel_config, seed * 31 + 7);
  channel.transmit(frame.chips, double(first_chip_time) / UNITS_PER_SAMPLE, frame.preamble_chips);
  std::vector<Complex> recorded;
  channel.record(&recorded);
  const int64_t first_recorded = 4 * (int64_t(rx.cycle()) - rx_origin);
  rx.attach(&channel, rx_origin);

  // With a reset in mid-frame the same frame is sent again later, and the
  // receiver, armed anew after the reset, must take the second copy. The
  // counter restarts at reset, so times are moved onto the new count.
  int64_t frame_shift = 0;    // second copy against the first, old count
  int64_t counter_shift = 0;  // new count against the old one
  if (reset_mid_frame) {
    frame_shift = 256 * (span_chips / 2 + 4000);
    channel.transmit(frame.chips, double(first_chip_time + frame_shift) / UNITS_PER_SAMPLE, frame.preamble_chips);
    const int64_t first_arrival = rx_origin + (first_chip_time + int64_t(delay * UNITS_PER_SAMPLE)) / 256;
    if (int64_t(rx.cycle()) < first_arrival - 300) rx.run(uint64_t(first_arrival - 300 - int64_t(rx.cycle())));
    good &= !rx.apb().write(EU_REG_IRQ_ENABLE, EU_IRQ_DETECT).slverr;
    good &= !rx.apb().write(EU_REG_CTRL, EU_CTRL_RX_START).slverr;
    if (!run_until_irq(rx, uint64_t(span_chips))) fail("no detection of the first copy");
    rx.run(uint64_t(14 * n_samples / 4));  // six symbols past the settle time, inside the accumulation
    rx.reset(RESET_CYCLES);
    configure_rx();
    const int64_t new_origin = counter_origin(rx, good);
    counter_shift = 256 * (new_origin - rx_origin);
    rx_origin = new_origin;
  }
  const int64_t rx_first_chip_time = first_chip_time + frame_shift - counter_shift;
  const uint64_t rx_rmarker = (rmarker + uint64_t(frame_shift - counter_shift)) & TS_MASK;

  // arm a few hundred cycles ahead of the first chip
  const int64_t arrival_cycle = rx_origin + (rx_first_chip_time + int64_t(delay * UNITS_PER_SAMPLE)) / 256;
  const int64_t arm_cycle = arrival_cycle - 300;
  if (int64_t(rx.cycle()) < arm_cycle) rx.run(uint64_t(arm_cycle - int64_t(rx.cycle())));
  good &= !rx.apb().write(EU_REG_CTRL, EU_CTRL_RX_START).slverr;

  // Detection and SFD events are taken as they come, to place them against
  // the arrival in the report.
  const uint32_t done_bits = EU_IRQ_CIR_DONE | EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT | EU_IRQ_SAMPLE_GAP |
                             EU_IRQ_PLL_LOSS | EU_IRQ_ARM_ERROR;
  good &= !rx.apb().write(EU_REG_IRQ_ENABLE, done_bits | EU_IRQ_DETECT | EU_IRQ_SFD_DETECT).slverr;
  const int64_t rmarker_cycle =
      rx_origin + (first_chip_time + 128 * span_chips + frame_shift - counter_shift + int64_t(delay * UNITS_PER_SAMPLE)) / 256;
  uint32_t rx_status = 0;
  const uint64_t rx_limit = rx.cycle() + uint64_t(span_chips) + 20000;
  while (rx.cycle() < rx_limit && rx.healthy()) {
    if (!run_until_irq(rx, rx_limit - rx.cycle())) break;
    const uint32_t status = read_word(rx, EU_REG_IRQ_STATUS, good);
    const int64_t now = int64_t(rx.cycle());
    if (status & EU_IRQ_DETECT) result.detect_offsets.push_back(now - arrival_cycle);
    if (status & EU_IRQ_SFD_DETECT) result.sfd_offset = now - rmarker_cycle;
    rx_status |= status;
    good &= !rx.apb().write(EU_REG_IRQ_STATUS, status & (EU_IRQ_DETECT | EU_IRQ_SFD_DETECT)).slverr;
    if (status & done_bits) break;
  }
  if (!(rx_status & done_bits)) fail("no CIR_DONE or error event");
  rx.run(16);
  rx_status |= read_word(rx, EU_REG_IRQ_STATUS, good);
  // every acquired frame ends with a verdict
  if (!(rx_status & EU_IRQ_CIR_DONE) || !(rx_status & EU_IRQ_RELAY_DONE) ||
      (rx_status & ~uint32_t(EU_IRQ_CIR_DONE | EU_IRQ_RX_DONE | EU_IRQ_DETECT | EU_IRQ_SFD_DETECT | EU_IRQ_RELAY_DONE)))
    fail(format_text("IRQ_STATUS 0x%04x after the frame", rx_status));
  const uint64_t rx_ts = read_time(rx, EU_REG_RX_TS_LO, EU_REG_RX_TS_HI, good);
  result.pre_fp = read_word(rx, EU_REG_PRE_FP, good);
  result.fp_power = read_word(rx, EU_REG_PRE_FP_POWER, good);
  result.peak_power = read_word(rx, EU_REG_PRE_PEAK_POWER, good);
  result.noise = read_word(rx, EU_REG_PRE_NOISE, good);
  const uint64_t truth = (rx_rmarker + uint64_t(std::llround(delay * UNITS_PER_SAMPLE)) - rx_ant) & TS_MASK;
  int64_t error = int64_t((rx_ts - truth) & TS_MASK);
  if (error >= (int64_t(1) << 39)) error -= int64_t(1) << 40;
  result.error = error;
  const double first_path = double(result.pre_fp & 0xFFFF);
  const double peak_tap = 64.0 * double((result.pre_fp >> 16) & 0x3FF);
  result.peak_error = double(error) - (first_path - peak_tap);
  if (std::llabs(error) > RX_TS_TOLERANCE)
    fail(format_text("RX_TS 0x%010llx, true 0x%010llx, error %lld units (%.1f samples)", (unsigned long long)rx_ts,
                     (unsigned long long)truth, (long long)error, double(error) / UNITS_PER_SAMPLE));
  if (!rx.healthy()) fail("RX instance hung or asserted");
  if (!good) fail("APB error during set-up or readout");

  // The double-precision model on the same samples must find the channel's
  // own delay. Symbols before the AGC freeze are left out.
  const double arrival = double(first_chip_time + frame_shift) / UNITS_PER_SAMPLE + delay;
  const int64_t start = int64_t(std::floor(arrival)) + 8 * int64_t(n_samples);
  if (start - first_recorded > 0) {
    DoubleFpConfig double_config;
    double_config.thresh_mult = 16.0;
    double_config.bound = 32;
    const DoubleCir cir = double_preamble_cir(recorded, size_t(start - first_recorded), LOOPBACK_PRE_SYMS - 10, code,
                                              delta, double_config, channel);
    double offset = cir.first_path - (arrival - std::floor(arrival));
    offset -= std::round(offset / n_samples) * n_samples;
    result.double_error = offset * UNITS_PER_SAMPLE;
    if (std::fabs(result.double_error) > RX_TS_TOLERANCE)
      fail(format_text("double model first path %.2f units from the channel delay", result.double_error));
  }
  return result;
}

// APB RESPONSES
bool case_apb_errors(uint64_t seed) {
  TopBench bench(seed, false, WATCHDOG_CYCLES);
  bench.reset(RESET_CYCLES);
  auto& apb = bench.apb();
  bool good = true;

  // read-only, unaligned, unmapped and reserved addresses
  good &= apb.expect_write(EU_REG_ID, 0, true, "ID");
  good &= apb.expect_write(EU_REG_RX_TS_LO, 0x1234, true, "RX_TS_LO");
  good &= apb.expect_write(EU_REG_ACQ_STATUS, 0x1234, true, "ACQ_STATUS");
  good &= apb.expect_write(EU_TAP_I(3), 0x1234, true, "tap window");
  const uint16_t erroring[] = {0x0002, 0x0101, 0x0030, 0x00FC, 0x0700, 0x7FFC,
                               EU_REG_LOOP_BASE + 0x2C, EU_REG_LOOP_BASE + 0x38, EU_REG_STS_BASE + 0x20,
                               EU_REG_RELAY_BASE + 0x24, EU_REG_ROUND_BASE + 0x28,
                               EU_REG_KEY_BASE + 0x10, EU_REG_FIFO_BASE, 0xBFFC};
  for (uint16_t address : erroring) {
    const ApbResult read = apb.read(address);
    if (!read.slverr || read.data != 0) {
      std::fprintf(stderr, "read 0x%04x: PSLVERR %d data 0x%08x\n", address, int(read.slverr), read.data);
      good = false;
    }
    good &= apb.expect_write(address, 0xFFFFFFFF, true, "erroring address");
  }
  good &= apb.expect_write(EU_STS_TAP_WINDOW_BASE, 0xFFFFFFFF, true, "STS tap window");
  if (apb.read(EU_STS_TAP_WINDOW_BASE).slverr) {
    std::fprintf(stderr, "read 0x%04x: PSLVERR with no STS running\n", EU_STS_TAP_WINDOW_BASE);
    good = false;
  }
  good &= apb.expect_write(EU_REG_KEY_BASE + 0x10, 0x1, true, "key range, secure", 0xF, 0);
  good &= apb.expect_write(EU_REG_KEY_BASE, 0x1, true, "key range, non-secure", 0xF, 2);

  // an errored write changes nothing
  good &= apb.expect_write(EU_REG_FRAME_CFG + 1, 0x0000047F, true, "FRAME_CFG unaligned");
  good &= apb.expect_read(EU_REG_FRAME_CFG, EU_REG_FRAME_CFG_RESET, 0xFFFFFFFF, "FRAME_CFG after errors");
  good &= apb.expect_read(EU_REG_ID, EU_BLOCK_ID, 0xFFFFFFFF, "ID after write");

  // CTRL reads as zero without an error
  good &= apb.expect_read(EU_REG_CTRL, 0, 0xFFFFFFFF, "CTRL");
  return good && bench.healthy() && bench.apb().errors() == 0;
}

bool case_apb_strobes(uint64_t seed) {
  TopBench bench(seed, false, WATCHDOG_CYCLES);
  bench.reset(RESET_CYCLES);
  auto& apb = bench.apb();
  bool good = true;

  // FRONT_CFG holds fields in bytes 0 to 3
  uint32_t expected = EU_REG_FRONT_CFG_RESET;
  const uint32_t fields = EU_FRONT_CFG_DC_SHIFT_MASK | EU_FRONT_CFG_AGC_ENABLE_MASK |
                          EU_FRONT_CFG_AGC_WINDOW_LOG2_MASK | EU_FRONT_CFG_AGC_TARGET_MASK |
                          EU_FRONT_CFG_AGC_INIT_MASK;
  Random& random = bench.random();
  for (int round = 0; round < 24; ++round) {
    const uint32_t data = uint32_t(random.next());
    const uint8_t strobe = uint8_t(random.range(0, 15));
    const uint8_t prot = uint8_t(random.range(0, 7));
    good &= apb.expect_write(EU_REG_FRONT_CFG, data, false, "FRONT_CFG strobed", strobe, prot);
    for (int lane = 0; lane < 4; ++lane)
      if (strobe & (1 << lane)) {
        const uint32_t lane_mask = (0xFFu << (8 * lane)) & fields;
        expected = (expected & ~lane_mask) | (data & lane_mask);
      }
    const ApbResult read = apb.read(EU_REG_FRONT_CFG, prot);
    if (read.slverr || read.data != expected) {
      std::fprintf(stderr, "FRONT_CFG strobe 0x%x prot %d: read 0x%08x expected 0x%08x\n", strobe, prot,
                   read.data, expected);
      good = false;
    }
  }

  // a command bit in an unstrobed lane does nothing
  good &= apb.expect_write(EU_REG_CTRL, EU_CTRL_RX_START, false, "RX_START unstrobed", 0xE);
  bench.run(4);
  good &= apb.expect_read(EU_REG_STATUS, 0, EU_STATUS_RX_BUSY, "STATUS after unstrobed start");
  return good && bench.healthy() && bench.apb().errors() == 0;
}

// The setup phase falls in the last reset cycle and the access phase starts
// in the first cycle after it. The block takes that cycle as the setup cycle,
// so pready comes in the third access cycle.
bool case_setup_in_reset(uint64_t seed) {
  TopBench bench(seed, false, WATCHDOG_CYCLES);
  auto& top = bench.top();
  bool good = true;
  top.rst_n = 0;
  bench.run(RESET_CYCLES - 1);
  top.psel = 1;
  top.penable = 0;
  top.pwrite = 0;
  top.paddr = EU_REG_ID;
  top.pstrb = 0;
  bench.tick();
  top.rst_n = 1;
  top.penable = 1;
  for (int access = 1; access <= kRegisterWaits + 2; ++access) {
    bench.eval();
    const bool last = access == kRegisterWaits + 2;
    const bool ready = top.pready;
    if (ready != last || (!ready && (top.pslverr || top.prdata)) ||
        (ready && (top.pslverr || top.prdata != EU_BLOCK_ID))) {
      std::fprintf(stderr, "access %d after setup in reset: pready %d pslverr %d prdata 0x%08x\n", access, top.pready,
                   top.pslverr, top.prdata);
      good = false;
    }
    bench.tick();
    if (ready) break;
  }
  bench.apb().idle();

  // front-end gain code and its live register
  bench.eval();
  const uint32_t agc_init = EU_FIELD_GET(EU_REG_FRONT_CFG_RESET, EU_FRONT_CFG_AGC_INIT);
  if (top.agc_code != agc_init) {
    std::fprintf(stderr, "agc_code %d after reset, expected %u\n", top.agc_code, agc_init);
    good = false;
  }
  good &= bench.apb().expect_read(EU_REG_FRONT_STATUS, agc_init, 0xFFFFFFFF, "FRONT_STATUS");
  good &= bench.apb().expect_read(EU_REG_STATUS, EU_STATUS_PLL_LOCKED, 0xFFFFFFFF, "STATUS, PLL locked");
  return good && bench.healthy() && bench.apb().errors() == 0;
}

// RECEIVE ERROR PATHS

constexpr int64_t FRONT_LATENCY = 12;     // cycles, ADC port to stream
constexpr int64_t TIMEBASE_LATENCY = 2;   // cycles, stream to timebase output
constexpr int64_t RX_PORT_LATENCY = FRONT_LATENCY + TIMEBASE_LATENCY;
constexpr int64_t ORIGIN_OFFSET = 48;     // D0, samples
constexpr int64_t NEVER = INT64_MAX;
constexpr double NOISE_SIGMA = 3.0;       // LSB per rail at the reference gain
constexpr uint32_t LARGE_WINDOW = 100003;
constexpr uint64_t OPEN_STRETCH = 150000;
constexpr int64_t ARM_LEAD = 300;         // cycles from the arm cycle to the first chip
constexpr int64_t ARM_PULSE = 6;          // and to the RX_START pulse
constexpr int64_t ARM_WRITES = 3;         // IRQ_ENABLE, RX_WINDOW and CTRL
constexpr uint64_t CIR_LIMIT = 40000;
constexpr uint32_t STATUS_MASK = EU_STATUS_RX_BUSY | EU_STATUS_TX_BUSY | EU_STATUS_CIR_BUSY | EU_STATUS_LOCKED |
                                 EU_STATUS_RX_STATE_MASK;
constexpr uint32_t FRAME_EVENTS =
    EU_IRQ_DETECT | EU_IRQ_SFD_DETECT | EU_IRQ_RX_DONE | EU_IRQ_CIR_DONE | EU_IRQ_RELAY_DONE;

uint32_t rx_status(int state, bool cir_busy = false) {
  uint32_t value = cir_busy ? EU_STATUS_CIR_BUSY | EU_STATUS_LOCKED : 0;
  if (state != EU_RX_IDLE)
    value |= EU_STATUS_RX_BUSY | EU_STATUS_LOCKED | EU_FIELD_SET(EU_STATUS_RX_STATE, uint32_t(state));
  return value;
}

int64_t floor_div(int64_t value, int64_t divisor) {
  const int64_t quotient = value / divisor;
  return quotient * divisor > value ? quotient - 1 : quotient;
}

int64_t signed40(uint64_t value) {
  const int64_t wrapped = int64_t(value & TS_MASK);
  return wrapped >= (int64_t(1) << 39) ? wrapped - (int64_t(1) << 40) : wrapped;
}

class Findings {
 public:
  explicit Findings(std::string name) : name_(std::move(name)) {}

  void fail(const std::string& text) {
    std::fprintf(stderr, "%s: %s\n", name_.c_str(), text.c_str());
    pass_ = false;
  }
  void expect(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  void expect_bits(uint32_t seen, uint32_t expected, const std::string& what) {
    expect(seen == expected, format_text("%s 0x%04x, expected 0x%04x", what.c_str(), seen, expected));
  }
  void note(const std::string& text) { std::fprintf(stderr, "%s: %s\n", name_.c_str(), text.c_str()); }
  bool pass() const { return pass_; }

 private:
  std::string name_;
  bool pass_ = true;
};

enum class Pin { RxEn, Irq };

// Keeps rx_en and irq of every cycle. Transfers are driven here instead of
// through the bench's driver to keep every cycle in the trace.
class Probe {
 public:
  explicit Probe(TopBench& bench) : bench_(bench) {}

  uint64_t cycle() const { return bench_.cycle(); }
  // first access cycle of the last transfer, whose state a read returns and
  // at whose end a write takes effect
  uint64_t access() const { return access_; }
  int errors() const { return errors_; }

  void step() {
    if (bench_.cycle() != first_ + rx_en_.size()) {
      first_ = bench_.cycle();
      rx_en_.clear();
      irq_.clear();
    }
    bench_.eval();
    rx_en_.push_back(bench_.top().rx_en);
    irq_.push_back(bench_.top().irq);
    bench_.tick();
  }

  void run_to(uint64_t cycle) {
    while (bench_.cycle() < cycle && bench_.healthy()) step();
  }

  void run(uint64_t cycles) { run_to(bench_.cycle() + cycles); }

  // Starts the arming writes so that the RX_START pulse comes ARM_PULSE
  // cycles after cycle, which keeps a frame placed against cycle at the same
  // distance from the pulse whatever a transfer takes.
  void run_to_arm(int64_t cycle) {
    run_to(uint64_t(cycle + ARM_PULSE + 1 - ARM_WRITES * (2 + kRegisterWaits)));
  }

  // first irq cycle within the limit, or -1
  int64_t wait_irq(uint64_t cycles) {
    const uint64_t end = bench_.cycle() + cycles;
    while (bench_.cycle() < end && bench_.healthy()) {
      bench_.eval();
      if (bench_.top().irq) return int64_t(bench_.cycle());
      step();
    }
    return -1;
  }

  ApbResult transfer(bool write, uint16_t address, uint32_t data) {
    auto& top = bench_.top();
    ApbResult result;
    top.psel = 1;
    top.penable = 0;
    top.pwrite = write;
    top.paddr = address;
    top.pwdata = write ? data : 0;
    top.pstrb = write ? 0xF : 0;
    top.pprot = 0;
    step();

    top.penable = 1;
    for (;;) {
      bench_.eval();
      if (top.pready) break;
      if (top.pslverr || top.prdata) {
        std::fprintf(stderr, "probe: pslverr %d prdata 0x%08x with pready low\n", top.pslverr, top.prdata);
        ++errors_;
      }
      if (++result.waits > 64) {
        result.timeout = true;
        break;
      }
      step();
    }
    result.data = top.prdata;
    result.slverr = top.pslverr;
    result.early = result.waits < kRegisterWaits;
    access_ = bench_.cycle() - uint64_t(result.waits);
    step();
    top.psel = 0;
    top.penable = 0;
    top.pwrite = 0;
    top.pstrb = 0;
    if (result.slverr || result.timeout || result.early) {
      std::fprintf(stderr, "probe: %s 0x%04x %s\n", write ? "write" : "read", address,
                   result.timeout ? "timed out" : result.early ? "completed early" : "got PSLVERR");
      ++errors_;
    }
    return result;
  }

  uint32_t read(uint16_t address) { return transfer(false, address, 0).data; }
  void write(uint16_t address, uint32_t data) { transfer(true, address, data); }

  // transfers whose access phase falls in a given cycle
  uint32_t read_at(uint64_t access, uint16_t address) {
    place(access);
    return read(address);
  }
  void write_at(uint64_t access, uint16_t address, uint32_t data) {
    place(access);
    write(address, data);
  }

  bool recorded(uint64_t cycle) const { return cycle >= first_ && cycle < first_ + rx_en_.size(); }

  bool level(Pin pin, uint64_t cycle) const {
    const auto& trace = pin == Pin::RxEn ? rx_en_ : irq_;
    return trace[size_t(cycle - first_)] != 0;
  }

  // first recorded cycle at or after from with the pin high, or -1
  int64_t first_high(Pin pin, uint64_t from) const {
    for (uint64_t cycle = std::max(from, first_); recorded(cycle); ++cycle)
      if (level(pin, cycle)) return int64_t(cycle);
    return -1;
  }

 private:
  void place(uint64_t access) {
    if (bench_.cycle() + 1 > access) {
      std::fprintf(stderr, "probe: transfer for access cycle %llu asked in cycle %llu\n",
                   (unsigned long long)access, (unsigned long long)bench_.cycle());
      ++errors_;
    }
    run_to(access - 1);
  }

  TopBench& bench_;
  uint64_t first_ = 0;
  std::vector<uint8_t> rx_en_;
  std::vector<uint8_t> irq_;
  uint64_t access_ = 0;
  int errors_ = 0;
};

// pin high in cycles rise to fall - 1 of the span
void expect_span(Findings& findings, const Probe& probe, Pin pin, uint64_t from, uint64_t to, int64_t rise,
                 int64_t fall, const std::string& what) {
  const char* name = pin == Pin::RxEn ? "rx_en" : "irq";
  for (uint64_t cycle = from; cycle < to; ++cycle) {
    if (!probe.recorded(cycle)) {
      findings.fail(format_text("%s: %s of cycle %llu not recorded", what.c_str(), name, (unsigned long long)cycle));
      return;
    }
    const bool expected = int64_t(cycle) >= rise && int64_t(cycle) < fall;
    if (probe.level(pin, cycle) != expected) {
      findings.fail(format_text("%s: %s %s in cycle %llu, expected high from %lld to %lld", what.c_str(), name,
                                expected ? "low" : "high", (unsigned long long)cycle, (long long)rise,
                                (long long)(fall == NEVER ? NEVER : fall - 1)));
      return;
    }
  }
}

bool finish(Findings& findings, const Probe& probe, const TopBench& bench) {
  findings.expect(probe.errors() == 0, "APB error or misplaced transfer");
  findings.expect(!bench.hung(), "watchdog expired");
  findings.expect(!bench.assertion_failed(), "assertion failed");
  return findings.pass();
}

// WINDOW TIMEOUT ON NOISE

ChannelConfig noise_only() {
  ChannelConfig config;
  config.noise_sigma = NOISE_SIGMA;
  return config;
}

struct NoiseBench {
  NoiseBench(uint64_t seed, uint64_t watchdog)
      : bench(seed, false, watchdog), channel(noise_only(), seed * 53 + 11), probe(bench) {
    bench.reset(RESET_CYCLES);
    bench.attach(&channel, int64_t(bench.cycle()));
    probe.run(600);
  }

  TopBench bench;
  Channel channel;
  Probe probe;
};

enum class Watch { Irq, PollBefore, PollAt };

// The start pulse comes in the cycle after the first access cycle of the
// write, which completes it, and window cycle 1 one cycle later. RX_TIMEOUT pulses in the cycle after window cycle W and is
// readable in IRQ_STATUS one cycle after that.
void expect_window_timeout(Findings& findings, Probe& probe, uint32_t window, Watch watch, const std::string& what) {
  probe.write(EU_REG_IRQ_ENABLE, watch == Watch::Irq ? EU_IRQ_ALL : 0);
  probe.write(EU_REG_RX_WINDOW, window);
  const uint64_t from = probe.cycle();
  probe.write(EU_REG_CTRL, EU_CTRL_RX_START);
  const uint64_t arm = probe.access();
  const int64_t closed = int64_t(arm) + 2 + window;
  const int64_t seen = closed + 1;

  if (window >= 8)
    findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, rx_status(EU_RX_SEARCH),
                         what + ": STATUS while searching");
  if (watch == Watch::PollBefore) {
    findings.expect_bits(probe.read_at(uint64_t(seen - 1), EU_REG_IRQ_STATUS), 0,
                         what + ": IRQ_STATUS one cycle early");
    findings.expect_bits(probe.read_at(uint64_t(seen + 1 + kRegisterWaits), EU_REG_IRQ_STATUS), EU_IRQ_RX_TIMEOUT,
                         what + ": IRQ_STATUS late");
  } else if (watch == Watch::PollAt) {
    findings.expect_bits(probe.read_at(uint64_t(seen), EU_REG_IRQ_STATUS), EU_IRQ_RX_TIMEOUT,
                         what + ": IRQ_STATUS on time");
  }
  probe.run_to(uint64_t(seen) + 32);

  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, closed, what);
  expect_span(findings, probe, Pin::Irq, from, probe.cycle(), watch == Watch::Irq ? seen : NEVER, NEVER, what);
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_RX_TIMEOUT, what + ": IRQ_STATUS after the window");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, what + ": STATUS after the window");
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), 0, what + ": IRQ_STATUS after the clear");
}

// search that stays quiet until the abort
void expect_open_window(Findings& findings, Probe& probe, uint32_t window, uint64_t stretch, const std::string& what) {
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  probe.write(EU_REG_RX_WINDOW, window);
  const uint64_t from = probe.cycle();
  probe.write(EU_REG_CTRL, EU_CTRL_RX_START);
  const uint64_t arm = probe.access();
  probe.run_to(arm + stretch);
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, rx_status(EU_RX_SEARCH),
                       what + ": STATUS at the end of the stretch");
  probe.write(EU_REG_CTRL, EU_CTRL_ABORT);
  const uint64_t abort = probe.access();
  probe.run(32);
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, int64_t(abort) + 2, what);
  expect_span(findings, probe, Pin::Irq, from, probe.cycle(), NEVER, NEVER, what);
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), 0, what + ": IRQ_STATUS");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, what + ": STATUS after the abort");
}

bool case_rx_window(uint64_t seed, uint32_t window) {
  NoiseBench noise(seed, 4 * uint64_t(window) + 100000);
  Findings findings(format_text("rx_window_%u", window));
  expect_window_timeout(findings, noise.probe, window, Watch::Irq, "first start");
  expect_window_timeout(findings, noise.probe, window, Watch::PollBefore, "second start");
  if (window < LARGE_WINDOW) expect_window_timeout(findings, noise.probe, window, Watch::PollAt, "third start");
  return finish(findings, noise.probe, noise.bench);
}

bool case_rx_window_zero(uint64_t seed) {
  NoiseBench noise(seed, OPEN_STRETCH + 100000);
  Findings findings("rx_window_zero");
  expect_open_window(findings, noise.probe, 0, OPEN_STRETCH, "no limit");
  expect_window_timeout(findings, noise.probe, 300, Watch::Irq, "start after the abort");
  return finish(findings, noise.probe, noise.bench);
}

// A window compared on too few bits would close after the low bits' 50 cycles.
bool case_rx_window_high_bits(uint64_t seed) {
  NoiseBench noise(seed, 200000);
  Findings findings("rx_window_high_bits");
  const uint32_t windows[] = {0x00010032, 0x00100032, 0x01000032, 0x10000032, 0x80000032, 0xFFFFFFFF};
  for (uint32_t window : windows)
    expect_open_window(findings, noise.probe, window, 3000, format_text("RX_WINDOW 0x%08x", window));
  return finish(findings, noise.probe, noise.bench);
}

bool case_abort_search(uint64_t seed) {
  NoiseBench noise(seed, 100000);
  Probe& probe = noise.probe;
  Findings findings("abort_search");
  const uint32_t window = 1000;
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  probe.write(EU_REG_RX_WINDOW, window);

  // abort in mid-window, then past the window's end
  uint64_t from = probe.cycle();
  probe.write(EU_REG_CTRL, EU_CTRL_RX_START);
  uint64_t arm = probe.access();
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, rx_status(EU_RX_SEARCH), "STATUS before the abort");
  probe.write_at(arm + 400, EU_REG_CTRL, EU_CTRL_ABORT);
  const uint64_t abort = probe.access();
  probe.run_to(arm + window + 200);
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, int64_t(abort) + 2, "mid-window");
  expect_span(findings, probe, Pin::Irq, from, probe.cycle(), NEVER, NEVER, "mid-window");
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), 0, "mid-window: IRQ_STATUS");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "mid-window: STATUS");

  // abort seen in window cycle W wins
  from = probe.cycle();
  probe.write(EU_REG_CTRL, EU_CTRL_RX_START);
  arm = probe.access();
  probe.write_at(arm + window, EU_REG_CTRL, EU_CTRL_ABORT);
  probe.run_to(arm + window + 200);
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, int64_t(arm) + 2 + window,
              "abort in window cycle W");
  expect_span(findings, probe, Pin::Irq, from, probe.cycle(), NEVER, NEVER, "abort in window cycle W");
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), 0, "abort in window cycle W: IRQ_STATUS");

  // abort one cycle later finds the receiver idle
  from = probe.cycle();
  probe.write(EU_REG_CTRL, EU_CTRL_RX_START);
  arm = probe.access();
  probe.write_at(arm + window + 1, EU_REG_CTRL, EU_CTRL_ABORT);
  probe.run_to(arm + window + 200);
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, int64_t(arm) + 2 + window,
              "abort after window cycle W");
  expect_span(findings, probe, Pin::Irq, from, probe.cycle(), int64_t(arm) + 3 + window, NEVER,
              "abort after window cycle W");
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_RX_TIMEOUT, "abort after window cycle W: IRQ_STATUS");
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);

  // start and abort in one write
  from = probe.cycle();
  probe.write(EU_REG_CTRL, EU_CTRL_RX_START | EU_CTRL_ABORT);
  probe.run(200);
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), NEVER, NEVER, "start with abort");
  expect_span(findings, probe, Pin::Irq, from, probe.cycle(), NEVER, NEVER, "start with abort");
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), 0, "start with abort: IRQ_STATUS");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "start with abort: STATUS");

  expect_window_timeout(findings, probe, window, Watch::Irq, "start after the aborts");
  return finish(findings, probe, noise.bench);
}

// The refusal takes the place of the start pulse, in the cycle after the
// write, so ARM_ERROR is readable one or two cycles after the write.
void expect_arm_error(Findings& findings, Probe& probe, const std::string& what) {
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_ARM_ERROR);
  probe.write(EU_REG_CTRL, EU_CTRL_RX_START);
  const uint64_t start = probe.access();
  const int64_t seen = probe.wait_irq(32);
  findings.expect(seen == int64_t(start) + 1 || seen == int64_t(start) + 2,
                  format_text("%s: ARM_ERROR seen %lld cycles after the write", what.c_str(),
                              (long long)(seen < 0 ? -1 : seen - int64_t(start))));
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS) & EU_IRQ_ARM_ERROR, EU_IRQ_ARM_ERROR, what + ": IRQ_STATUS");
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);
}

bool case_rx_start_while_searching(uint64_t seed) {
  NoiseBench noise(seed, 100000);
  Probe& probe = noise.probe;
  Findings findings("rx_start_while_searching");
  const uint32_t window = 2000;
  probe.write(EU_REG_RX_WINDOW, window);
  probe.write(EU_REG_IRQ_ENABLE, 0);
  const uint64_t from = probe.cycle();
  probe.write(EU_REG_CTRL, EU_CTRL_RX_START);
  const uint64_t arm = probe.access();
  probe.run_to(arm + 700);
  expect_arm_error(findings, probe, "second RX_START");
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), 0, "IRQ_STATUS after the clear");

  // window not restarted
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  const uint64_t enabled = probe.cycle();
  probe.run_to(arm + window + 40);
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, int64_t(arm) + 2 + window,
              "search");
  expect_span(findings, probe, Pin::Irq, enabled, probe.cycle(), int64_t(arm) + 3 + window, NEVER, "search");
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_RX_TIMEOUT, "IRQ_STATUS after the window");
  return finish(findings, probe, noise.bench);
}

bool case_rx_start_while_tx_busy(uint64_t seed) {
  NoiseBench noise(seed, 100000);
  Probe& probe = noise.probe;
  Findings findings("rx_start_while_tx_busy");

  // a delayed TX far ahead keeps TX_BUSY set
  const uint64_t counter = probe.read(EU_REG_TIMER_LO);
  const uint64_t tx_time = (counter + 256 * 1000000ull) & TS_MASK;
  probe.write(EU_REG_TX_TIME_LO, uint32_t(tx_time));
  probe.write(EU_REG_TX_TIME_HI, uint32_t(tx_time >> 32));
  probe.write(EU_REG_CTRL, EU_CTRL_TX_START);
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, EU_STATUS_TX_BUSY | EU_STATUS_LOCKED,
                       "STATUS with the TX armed");

  const uint64_t from = probe.cycle();
  expect_arm_error(findings, probe, "RX_START with TX armed");
  probe.run(200);
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), NEVER, NEVER, "refused start");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, EU_STATUS_TX_BUSY | EU_STATUS_LOCKED,
                       "STATUS after the refused start");

  probe.write(EU_REG_CTRL, EU_CTRL_ABORT);
  probe.run(8);
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "STATUS after the abort");
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), 0, "IRQ_STATUS after the abort");
  expect_window_timeout(findings, probe, 300, Watch::Irq, "start after the abort");
  return finish(findings, probe, noise.bench);
}

// LOOPBACK ERROR PATHS

struct LinkSetup {
  int code_len;
  int delta_log2;
  int sfd_timeout;  // T, symbols
  Trits sfd = {};   // empty takes the code book's pattern
};

struct Link {
  int code_len = 0;
  int delta_log2 = 0;
  int sfd_timeout = 0;
  int n_samples = 0;
  Trits code;
  Trits sfd;
  Frame frame;
};

// The channel carries the model's chips once the transmitter has matched them.
Link make_link(const CodeBook& book, const LinkSetup& setup, uint64_t seed, Findings& findings) {
  const int code_len = setup.code_len;
  const int delta_log2 = setup.delta_log2;
  Link link;
  link.code_len = code_len;
  link.delta_log2 = delta_log2;
  link.sfd_timeout = setup.sfd_timeout;
  link.n_samples = 2 * code_len << delta_log2;
  link.code = book.code(code_len);
  link.sfd = setup.sfd.empty() ? book.sfd(LOOPBACK_SFD_SYMS) : setup.sfd;
  link.frame = build_frame(link.code, 1 << delta_log2, LOOPBACK_PRE_SYMS, link.sfd);
  const int64_t span = int64_t(link.frame.rmarker_chip);
  bool good = true;

  TopBench tx(seed, false, 4 * uint64_t(span) + 200000);
  tx.reset(RESET_CYCLES);
  configure_frame(tx, code_len, delta_log2, link.code, link.sfd, good);
  good &= !tx.apb().write(EU_REG_IRQ_ENABLE, EU_IRQ_TX_DONE | EU_IRQ_TX_LATE).slverr;
  const int64_t origin = counter_origin(tx, good);
  const uint64_t rmarker = uint64_t(256 * (int64_t(tx.cycle()) - origin + 400) + 128 * span) & TS_MASK;
  good &= !tx.apb().write(EU_REG_TX_TIME_LO, uint32_t(rmarker)).slverr;
  good &= !tx.apb().write(EU_REG_TX_TIME_HI, uint32_t(rmarker >> 32)).slverr;
  good &= !tx.apb().write(EU_REG_CTRL, EU_CTRL_TX_START).slverr;
  findings.expect(run_until_irq(tx, uint64_t(span) + 2000), "no TX_DONE from the transmitter");
  tx.run(4);
  findings.expect_bits(read_word(tx, EU_REG_IRQ_STATUS, good), EU_IRQ_TX_DONE, "transmitter IRQ_STATUS");

  const int64_t first_chip_time = int64_t(rmarker) - 128 * span;
  Trits seen(size_t(span), 0);
  int64_t outside = 0;
  for (const TxCycle& cycle : tx.tx())
    for (int lane = 0; lane < 2; ++lane) {
      const int bits = (cycle.chips >> (2 * lane)) & 3;
      const int value = bits == 1 ? 1 : bits == 3 ? -1 : 0;
      const int64_t index = (256 * (int64_t(cycle.cycle) - origin) + 128 * lane - first_chip_time) / 128;
      if (index >= 0 && index < span) seen[size_t(index)] = int8_t(value);
      else if (value != 0) ++outside;
    }
  findings.expect(outside == 0 && seen == link.frame.chips, "transmitted chips differ from the frame model");
  findings.expect(good && tx.healthy(), "transmitter APB error, hang or assertion");
  return link;
}

struct Burst {
  double start = 0.0;    // samples, chip 0 at the transmitter
  double arrival = 0.0;  // samples, chip 0 on the path
};

ChannelConfig link_channel(const Link& link, double delay, double phase) {
  ChannelConfig config;
  config.paths = {{delay, std::polar(1.0, phase)}};
  config.amplitude = 6.0;
  config.noise_sigma = std::max(1.0, 7.0 * std::sqrt(link.code_len / 127.0));
  return config;
}

// Every run of one seed sees the same delay, phase and noise. Cases that
// place an action on a cycle found in an earlier run rely on this.
class Receiver {
 public:
  Receiver(const Link& link, uint64_t seed)
      : link_(link),
        random_(seed * 613 + 5),
        delay_(random_.uniform(20.0, 60.0)),
        bench_(seed + 1, false, 2000000),
        channel_(link_channel(link, delay_, random_.uniform(0.0, 6.28)), seed * 31 + 7),
        probe_(bench_) {
    bool good = true;
    bench_.reset(RESET_CYCLES);
    configure_frame(bench_, link.code_len, link.delta_log2, link.code, link.sfd, good);
    configure_first_path(bench_, link.n_samples, good);
    good &= !bench_.apb().write(EU_REG_SFD_TIMEOUT, uint32_t(link.sfd_timeout)).slverr;
    antenna_ = uint32_t(random_.range(0, 4000));
    good &= !bench_.apb().write(EU_REG_RX_ANT_DLY, antenna_).slverr;
    origin_ = counter_origin(bench_, good);
    bench_.attach(&channel_, origin_);
    setup_good_ = good;
  }

  Probe& probe() { return probe_; }
  const TopBench& bench() const { return bench_; }
  bool setup_good() const { return setup_good_; }
  int64_t symbol() const { return link_.n_samples / 4; }
  int sfd_timeout() const { return link_.sfd_timeout; }

  // chip 0 in lane 0 of the cycle
  Burst send(int64_t cycle, bool preamble_only) {
    Burst burst;
    burst.start = 4.0 * double(cycle - origin_);
    burst.arrival = burst.start + delay_;
    Trits chips = link_.frame.chips;
    if (preamble_only) chips.resize(link_.frame.preamble_chips);
    channel_.transmit(chips, burst.start, link_.frame.preamble_chips);
    return burst;
  }

  int64_t arrival_cycle(const Burst& burst) const { return origin_ + int64_t(std::floor(burst.arrival / 4.0)); }

  uint64_t arm(uint32_t window) {
    probe_.write(EU_REG_RX_WINDOW, window);
    probe_.write(EU_REG_CTRL, EU_CTRL_RX_START);
    return probe_.access();
  }

  // SFD_TIMEOUT is readable two cycles after frame T+1 leaves the timebase,
  // and DETECT two cycles after the detection in stream cycle t. Frame 1
  // starts 0 to N/4 cycles after t, depending on the origin address, which
  // bounds the cycle to one symbol. The channel narrows it further, because
  // the origin lies D0 samples after the path's code start, within a sample.
  void check_sfd_timeout(Findings& findings, int64_t detect, int64_t seen, const Burst& burst) const {
    const int64_t base = detect + sfd_timeout() * symbol() + 2;
    findings.expect(seen >= base && seen <= base + symbol(),
                    format_text("SFD_TIMEOUT seen %lld cycles after DETECT, expected %lld to %lld",
                                (long long)(seen - detect), (long long)(base - detect),
                                (long long)(base + symbol() - detect)));

    const int64_t lane0 = 4 * (detect - 2 - FRONT_LATENCY - origin_);
    int64_t low = NEVER;
    int64_t high = -NEVER;
    for (int64_t code_start = int64_t(std::floor(burst.arrival)) - 1;
         code_start <= int64_t(std::ceil(burst.arrival)) + 1; ++code_start) {
      const int64_t origin_sample = code_start + ORIGIN_OFFSET;
      const int64_t frame1 = origin_sample + (floor_div(lane0 - origin_sample, link_.n_samples) + 1) * link_.n_samples;
      const int64_t last = frame1 + int64_t(sfd_timeout()) * link_.n_samples;
      const int64_t cycle = origin_ + floor_div(last, 4) + RX_PORT_LATENCY + 2;
      low = std::min(low, cycle);
      high = std::max(high, cycle);
    }
    findings.note(format_text("SFD_TIMEOUT seen %lld cycles after DETECT, frame grid %lld to %lld",
                              (long long)(seen - detect), (long long)(low - detect), (long long)(high - detect)));
    findings.expect(seen >= low && seen <= high, "SFD_TIMEOUT off the path's frame grid");
  }

  // RX_TS against the burst's own arrival. Returns the cycle in which the
  // frame boundary left the timebase, from T(B) = RX_TS - f + 64 N + RX_ANT_DLY.
  // Lane and phase add less than 256 units, so the division gives the
  // counter of that cycle.
  int64_t check_timestamp(Findings& findings, const Burst& burst, const std::string& what) {
    const uint64_t low = probe_.read(EU_REG_RX_TS_LO);
    const uint64_t stamp = ((uint64_t(probe_.read(EU_REG_RX_TS_HI)) & 0xFF) << 32) | low;
    const uint64_t first_path = EU_FIELD_GET(probe_.read(EU_REG_PRE_FP), EU_PRE_FP_INDEX);
    const int64_t truth = std::llround(64.0 * (burst.arrival + 2.0 * double(link_.frame.rmarker_chip))) - antenna_;
    const int64_t error = signed40(stamp - uint64_t(truth));
    findings.expect(std::llabs(error) <= RX_TS_TOLERANCE,
                    format_text("%s: RX_TS error %lld units", what.c_str(), (long long)error));
    const uint64_t boundary = (stamp - first_path + 64 * uint64_t(link_.n_samples) + antenna_) & TS_MASK;
    return origin_ + int64_t(((boundary + 256 * RX_PORT_LATENCY) & TS_MASK) / 256);
  }

 private:
  const Link& link_;
  Random random_;
  double delay_;
  TopBench bench_;
  Channel channel_;
  Probe probe_;
  int64_t origin_ = 0;
  uint32_t antenna_ = 0;
  bool setup_good_ = true;
};

// verdict of a frame that ended without an STS job
void expect_end_verdict(Findings& findings, Probe& probe, uint32_t verdict, const std::string& what) {
  findings.expect_bits(probe.read(EU_REG_RELAY_VERDICT), verdict, what + ": RELAY_VERDICT");
  const uint32_t results[] = {EU_REG_RELAY_PRE_FP, EU_REG_RELAY_STS_FP, EU_REG_STS_FP, EU_REG_STS_FP_POWER,
                              EU_REG_STS_PEAK_POWER, EU_REG_STS_NOISE, EU_REG_STS_TS_LO, EU_REG_STS_TS_HI};
  uint32_t any = 0;
  for (uint32_t address : results) any |= probe.read(address);
  findings.expect_bits(any, 0, what + ": relay result words");
}

struct Timeline {
  uint64_t from = 0;     // first cycle of the traces
  uint64_t arm = 0;      // access cycle of RX_START
  int64_t detect = -1;   // first cycle with DETECT readable
  int64_t seen = -1;     // first cycle with irq high in the second phase
  uint32_t polled = 0;
};

// DETECT alone on irq, then the bits of a second phase
Timeline detect_then_wait(Receiver& rx, Findings& findings, uint32_t window, uint32_t enable, uint64_t limit,
                          int64_t poll = -1) {
  Probe& probe = rx.probe();
  Timeline timeline;
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_DETECT);
  timeline.from = probe.cycle();
  timeline.arm = rx.arm(window);
  timeline.detect = probe.wait_irq(uint64_t(ARM_LEAD + 40 * rx.symbol()));
  if (timeline.detect < 0) {
    findings.fail("no detection");
    return timeline;
  }
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_DETECT, "IRQ_STATUS at the detection");
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_DETECT);
  probe.write(EU_REG_IRQ_ENABLE, enable);
  const uint64_t phase = probe.cycle();
  if (poll >= 0) timeline.polled = probe.read_at(uint64_t(poll), EU_REG_IRQ_STATUS);
  const int64_t waited = probe.wait_irq(limit);
  timeline.seen = probe.first_high(Pin::Irq, phase);
  if (timeline.seen < 0) timeline.seen = waited;
  if (timeline.seen < 0) {
    const uint32_t status = probe.read(EU_REG_IRQ_STATUS);
    findings.fail(format_text("no irq for IRQ_ENABLE 0x%04x within %llu cycles, IRQ_STATUS 0x%04x, STATUS 0x%04x",
                              enable, (unsigned long long)limit, status, probe.read(EU_REG_STATUS)));
  }
  return timeline;
}

// end of a frame under way, against its boundary
int64_t receive_frame(Receiver& rx, Findings& findings, const Burst& burst, uint64_t from, int64_t rise,
                      const std::string& what) {
  Probe& probe = rx.probe();
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_RX_DONE);
  const int64_t done = probe.wait_irq(uint64_t(80 * rx.symbol() + ARM_LEAD));
  if (done < 0) {
    findings.fail(what + ": no RX_DONE");
    return -1;
  }
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE);
  if (probe.wait_irq(CIR_LIMIT) < 0) findings.fail(what + ": no CIR_DONE");
  probe.run(8);
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), FRAME_EVENTS, what + ": IRQ_STATUS");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, what + ": STATUS after the frame");
  const int64_t boundary = rx.check_timestamp(findings, burst, what);
  findings.expect(done == boundary + 4, format_text("%s: RX_DONE seen %lld cycles after the boundary, expected 4",
                                                    what.c_str(), (long long)(done - boundary)));
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), rise, done - 1, what);
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  return done;
}

// RX_START in the given cycle with the interrupts off, and the whole frame
int64_t arm_and_receive(Receiver& rx, Findings& findings, const Burst& burst, int64_t arm_cycle,
                        const std::string& what) {
  Probe& probe = rx.probe();
  probe.run_to_arm(arm_cycle);
  probe.write(EU_REG_IRQ_ENABLE, 0);
  const uint64_t from = probe.cycle();
  const uint64_t arm = rx.arm(0);
  return receive_frame(rx, findings, burst, from, int64_t(arm) + 2, what);
}

// The first burst has no SFD and its preamble ends long before frame T+1, so
// the timeout falls in silence. With the 16-value pattern, and with -0-0++++,
// no window of preamble values followed by noise reaches half the ideal score.
bool case_sfd_timeout_open(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  Receiver rx(link, seed);
  Probe& probe = rx.probe();
  const int64_t arm_cycle = int64_t(probe.cycle()) + 64;
  const Burst first = rx.send(arm_cycle + ARM_LEAD, true);
  const Burst second = rx.send(arm_cycle + ARM_LEAD + (rx.sfd_timeout() + 32) * rx.symbol(), false);
  probe.run_to_arm(arm_cycle);

  const Timeline timeline =
      detect_then_wait(rx, findings, 0, EU_IRQ_SFD_TIMEOUT, uint64_t((rx.sfd_timeout() + 4) * rx.symbol()));
  if (timeline.seen < 0) return finish(findings, probe, rx.bench());
  rx.check_sfd_timeout(findings, timeline.detect, timeline.seen, first);
  probe.run(8);
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_SFD_TIMEOUT | EU_IRQ_RELAY_DONE,
                       "IRQ_STATUS after the SFD timeout");
  expect_end_verdict(findings, probe, EU_VERDICT_SFD_MISSING, "SFD timeout");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, rx_status(EU_RX_SEARCH),
                       "STATUS after the SFD timeout");
  findings.expect(timeline.seen < rx.arrival_cycle(second), "SFD timeout after the second burst arrived");
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);

  // second burst, no new start
  receive_frame(rx, findings, second, timeline.from, int64_t(timeline.arm) + 2, "second burst");
  findings.expect(rx.setup_good(), "APB error during set-up");
  return finish(findings, probe, rx.bench());
}

// window closing between detection and timeout
bool case_sfd_timeout_closed(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  Receiver rx(link, seed);
  Probe& probe = rx.probe();
  const int64_t arm_cycle = int64_t(probe.cycle()) + 64;
  const Burst first = rx.send(arm_cycle + ARM_LEAD, true);
  const Burst second = rx.send(arm_cycle + ARM_LEAD + (rx.sfd_timeout() + 32) * rx.symbol(), false);
  probe.run_to_arm(arm_cycle);

  const uint32_t window = uint32_t(ARM_LEAD + 40 * rx.symbol());
  const Timeline timeline =
      detect_then_wait(rx, findings, window, EU_IRQ_SFD_TIMEOUT, uint64_t((rx.sfd_timeout() + 4) * rx.symbol()));
  if (timeline.seen < 0) return finish(findings, probe, rx.bench());
  const int64_t last_window_cycle = int64_t(timeline.arm) + 1 + window;
  findings.expect(timeline.detect - 2 <= last_window_cycle && timeline.seen - 2 > last_window_cycle,
                  "the window does not end between the detection and the SFD timeout");
  rx.check_sfd_timeout(findings, timeline.detect, timeline.seen, first);
  probe.run(200);
  expect_span(findings, probe, Pin::RxEn, timeline.from, probe.cycle(), int64_t(timeline.arm) + 2,
              timeline.seen - 1, "closed window");
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_SFD_TIMEOUT | EU_IRQ_RELAY_DONE,
                       "IRQ_STATUS after the SFD timeout");
  expect_end_verdict(findings, probe, EU_VERDICT_SFD_MISSING, "SFD timeout");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "STATUS after the SFD timeout");
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);

  arm_and_receive(rx, findings, second, rx.arrival_cycle(second) - ARM_LEAD, "second burst");
  findings.expect(rx.setup_good(), "APB error during set-up");
  return finish(findings, probe, rx.bench());
}

// A first run with no window finds the cycle f in which frame T+1 starts. A
// window that ends in f leaves the receiver idle with SFD_TIMEOUT alone. One
// that ends in f + 1 gives one cycle of search and then RX_TIMEOUT.
bool case_sfd_timeout_window_edge(const CodeBook& book, const LinkSetup& setup, uint64_t seed,
                                  const std::string& name) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  bool good = true;
  auto run = [&](uint32_t window, uint32_t enable, int64_t poll, Timeline& timeline, auto&& after) {
    Receiver rx(link, seed);
    const int64_t arm_cycle = int64_t(rx.probe().cycle()) + 64;
    const Burst first = rx.send(arm_cycle + ARM_LEAD, true);
    rx.probe().run_to_arm(arm_cycle);
    timeline = detect_then_wait(rx, findings, window, enable, uint64_t((rx.sfd_timeout() + 4) * rx.symbol()), poll);
    if (timeline.seen >= 0) after(rx, first);
    good &= rx.setup_good() && finish(findings, rx.probe(), rx.bench());
  };

  Timeline reference;
  run(0, EU_IRQ_SFD_TIMEOUT, -1, reference, [&](Receiver& rx, const Burst& first) {
    rx.check_sfd_timeout(findings, reference.detect, reference.seen, first);
  });
  if (reference.seen < 0) return false;
  const int64_t frame_cycle = reference.seen - 2;  // f
  const uint32_t window_at_f = uint32_t(frame_cycle - int64_t(reference.arm) - 1);
  auto same_run = [&](const Timeline& timeline, const char* what) {
    findings.expect(timeline.arm == reference.arm && timeline.detect == reference.detect,
                    format_text("%s: the run differs from the first before the window ends", what));
  };

  Timeline at_f;
  run(window_at_f, EU_IRQ_SFD_TIMEOUT, -1, at_f, [&](Receiver& rx, const Burst&) {
    Probe& probe = rx.probe();
    probe.run(400);
    expect_span(findings, probe, Pin::RxEn, at_f.from, probe.cycle(), int64_t(at_f.arm) + 2, frame_cycle + 1,
                "window ends in f");
    findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_SFD_TIMEOUT | EU_IRQ_RELAY_DONE,
                         "window ends in f: IRQ_STATUS");
    expect_end_verdict(findings, probe, EU_VERDICT_SFD_MISSING, "window ends in f");
    findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "window ends in f: STATUS");
  });
  same_run(at_f, "window ends in f");
  findings.expect(at_f.seen == reference.seen, "window ends in f: SFD_TIMEOUT moved");

  Timeline after_f;
  run(window_at_f + 1, EU_IRQ_RX_TIMEOUT, reference.seen, after_f, [&](Receiver& rx, const Burst&) {
    Probe& probe = rx.probe();
    probe.run(400);
    findings.expect_bits(after_f.polled, EU_IRQ_SFD_TIMEOUT, "window ends after f: IRQ_STATUS at the SFD timeout");
    findings.expect(after_f.seen == reference.seen + 1,
                    format_text("window ends after f: RX_TIMEOUT seen %lld cycles after SFD_TIMEOUT, expected 1",
                                (long long)(after_f.seen - reference.seen)));
    expect_span(findings, probe, Pin::RxEn, after_f.from, probe.cycle(), int64_t(after_f.arm) + 2, frame_cycle + 2,
                "window ends after f");
    findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_SFD_TIMEOUT | EU_IRQ_RX_TIMEOUT | EU_IRQ_RELAY_DONE,
                         "window ends after f: IRQ_STATUS");
    expect_end_verdict(findings, probe, EU_VERDICT_SFD_MISSING, "window ends after f");
    findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "window ends after f: STATUS");
  });
  same_run(after_f, "window ends after f");
  return good && findings.pass();
}

// The window ends on the detection. A first run with no window finds the
// stream cycle t of the detection, where DETECT is seen in t + 2. A window
// that ends in t still takes it and the frame is received. One that ends in
// t - 1 closes with RX_TIMEOUT, and the detection is not taken.
bool case_detect_window_edge(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  bool good = true;
  auto run = [&](uint32_t window, auto&& body) {
    Receiver rx(link, seed);
    Probe& probe = rx.probe();
    const int64_t arm_cycle = int64_t(probe.cycle()) + 64;
    const Burst burst = rx.send(arm_cycle + ARM_LEAD, false);
    probe.run_to_arm(arm_cycle);
    probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_DETECT | EU_IRQ_RX_TIMEOUT);
    const uint64_t from = probe.cycle();
    const uint64_t arm = rx.arm(window);
    const int64_t seen = probe.wait_irq(uint64_t(ARM_LEAD + 40 * rx.symbol()));
    if (seen < 0) findings.fail(format_text("RX_WINDOW %u: no DETECT or RX_TIMEOUT", window));
    else body(rx, burst, from, arm, seen);
    good &= rx.setup_good() && finish(findings, probe, rx.bench());
  };

  int64_t detect = -1;
  uint64_t reference_arm = 0;
  run(0, [&](Receiver& rx, const Burst&, uint64_t, uint64_t arm, int64_t seen) {
    reference_arm = arm;
    detect = seen;
    findings.expect_bits(rx.probe().read(EU_REG_IRQ_STATUS), EU_IRQ_DETECT, "no window: IRQ_STATUS");
  });
  if (detect < 0) return false;
  const uint32_t window_at_t = uint32_t(detect - 2 - int64_t(reference_arm) - 1);

  run(window_at_t, [&](Receiver& rx, const Burst& burst, uint64_t from, uint64_t arm, int64_t seen) {
    findings.expect(arm == reference_arm && seen == detect, "window ends in t: DETECT moved or missing");
    findings.expect_bits(rx.probe().read(EU_REG_IRQ_STATUS), EU_IRQ_DETECT, "window ends in t: IRQ_STATUS");
    receive_frame(rx, findings, burst, from, int64_t(arm) + 2, "window ends in t");
  });

  run(window_at_t - 1, [&](Receiver& rx, const Burst& burst, uint64_t from, uint64_t arm, int64_t seen) {
    Probe& probe = rx.probe();
    findings.expect(arm == reference_arm, "window ends in t - 1: the run differs from the first");
    findings.expect(seen == detect - 1,
                    format_text("window ends in t - 1: first event %lld cycles before the reference DETECT, expected 1",
                                (long long)(detect - seen)));
    findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_RX_TIMEOUT, "window ends in t - 1: IRQ_STATUS");
    probe.run_to(uint64_t(rx.arrival_cycle(burst) + 60 * rx.symbol()));
    findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_RX_TIMEOUT,
                         "window ends in t - 1: IRQ_STATUS after the frame");
    findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "window ends in t - 1: STATUS");
    expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, detect - 2, "window ends in t - 1");
  });
  return good && findings.pass();
}

// ABORT some symbols into the preamble
bool abort_preamble(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name,
                    int64_t abort_symbols) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  Receiver rx(link, seed);
  Probe& probe = rx.probe();
  const int64_t symbol = rx.symbol();
  const int64_t arm_cycle = int64_t(probe.cycle()) + 64;
  const Burst first = rx.send(arm_cycle + ARM_LEAD, false);
  const Burst second = rx.send(arm_cycle + ARM_LEAD + 80 * symbol, false);
  probe.run_to_arm(arm_cycle);

  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_DETECT);
  const uint64_t from = probe.cycle();
  const uint64_t arm = rx.arm(0);
  const int64_t detect = probe.wait_irq(uint64_t(ARM_LEAD + 40 * symbol));
  if (detect < 0) {
    findings.fail("no detection");
    return finish(findings, probe, rx.bench());
  }
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_DETECT);
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  const uint64_t enabled = probe.cycle();
  findings.expect_bits(probe.read_at(uint64_t(detect + 2 * symbol), EU_REG_STATUS) & STATUS_MASK,
                       rx_status(EU_RX_PREAMBLE, true), "STATUS in the preamble");
  probe.write_at(uint64_t(detect + abort_symbols * symbol), EU_REG_CTRL, EU_CTRL_ABORT);
  const uint64_t abort = probe.access();
  probe.run_to(uint64_t(rx.arrival_cycle(first) + 60 * symbol));
  expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, int64_t(abort) + 2, "aborted frame");
  // the drop ends the frame with a verdict, and RELAY_DONE is its only event
  const int64_t verdict_irq = probe.first_high(Pin::Irq, enabled);
  findings.expect(verdict_irq > int64_t(abort) && verdict_irq <= int64_t(abort) + 8,
                  format_text("aborted frame: irq high in cycle %lld, expected 1 to 8 cycles after the abort in %llu",
                              (long long)verdict_irq, (unsigned long long)abort));
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), EU_IRQ_RELAY_DONE, "IRQ_STATUS after the abort");
  expect_end_verdict(findings, probe, EU_VERDICT_SFD_MISSING, "aborted frame");
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "STATUS after the abort");
  findings.expect_bits(probe.read(EU_REG_RX_TS_LO) | probe.read(EU_REG_RX_TS_HI) | probe.read(EU_REG_PRE_FP), 0,
                       "RX_TS and PRE_FP after the abort");

  arm_and_receive(rx, findings, second, rx.arrival_cycle(second) - ARM_LEAD, "second burst");
  findings.expect(rx.setup_good(), "APB error during set-up");
  return finish(findings, probe, rx.bench());
}

bool case_abort_preamble(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  return abort_preamble(book, setup, seed, name, 4);
}

// A first run finds the SFD_DETECT and RX_DONE cycles. In the second the
// abort is seen in cycle f + 2, where the T(B) sum finishes, and wins. The
// preamble CIR is past its last decision and still finishes. In the third
// the abort comes one cycle later to an idle timer, and RX_DONE stands. RX_TS
// is not checked there, because the documents do not say whether ABORT
// reaches the timestamp unit after the boundary.
bool case_abort_sfd(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  bool good = true;
  auto run = [&](auto&& body) {
    Receiver rx(link, seed);
    const int64_t arm_cycle = int64_t(rx.probe().cycle()) + 64;
    const Burst burst = rx.send(arm_cycle + ARM_LEAD, false);
    rx.probe().run_to_arm(arm_cycle);
    rx.probe().write(EU_REG_IRQ_ENABLE, 0);
    const uint64_t from = rx.probe().cycle();
    const uint64_t arm = rx.arm(0);
    body(rx, burst, from, arm);
    good &= rx.setup_good() && finish(findings, rx.probe(), rx.bench());
  };

  int64_t sfd_seen = -1;
  int64_t done = -1;
  uint64_t reference_arm = 0;
  run([&](Receiver& rx, const Burst& burst, uint64_t from, uint64_t arm) {
    reference_arm = arm;
    rx.probe().write(EU_REG_IRQ_ENABLE, EU_IRQ_SFD_DETECT);
    sfd_seen = rx.probe().wait_irq(uint64_t(ARM_LEAD + 80 * rx.symbol()));
    if (sfd_seen >= 0) done = receive_frame(rx, findings, burst, from, int64_t(arm) + 2, "reference run");
  });
  if (sfd_seen < 0 || done < 0) return false;
  findings.note(format_text("SFD_DETECT seen %lld cycles before RX_DONE", (long long)(done - sfd_seen)));

  run([&](Receiver& rx, const Burst&, uint64_t from, uint64_t arm) {
    Probe& probe = rx.probe();
    findings.expect(arm == reference_arm, "abort at f + 2: the run differs from the first");

    // state around the hit in cycle h
    const int64_t hit = sfd_seen - 2;
    findings.expect_bits(probe.read_at(uint64_t(hit - 1), EU_REG_STATUS) & STATUS_MASK,
                         rx_status(EU_RX_PREAMBLE, true), "STATUS before the SFD hit");
    probe.write_at(uint64_t(done - 3), EU_REG_CTRL, EU_CTRL_ABORT);
    probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE);
    if (probe.wait_irq(CIR_LIMIT) < 0) findings.fail("abort at f + 2: no CIR_DONE");
    probe.run(64);
    findings.expect_bits(probe.read(EU_REG_IRQ_STATUS),
                         EU_IRQ_DETECT | EU_IRQ_SFD_DETECT | EU_IRQ_CIR_DONE | EU_IRQ_RELAY_DONE,
                         "abort at f + 2: IRQ_STATUS");
    expect_end_verdict(findings, probe, EU_VERDICT_NO_STS_FP, "abort at f + 2");
    findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, "abort at f + 2: STATUS");
    findings.expect_bits(probe.read(EU_REG_RX_TS_LO) | probe.read(EU_REG_RX_TS_HI), 0, "abort at f + 2: RX_TS");
    expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, done - 1, "abort at f + 2");
  });

  run([&](Receiver& rx, const Burst&, uint64_t from, uint64_t arm) {
    Probe& probe = rx.probe();
    findings.expect(arm == reference_arm, "abort at f + 3: the run differs from the first");
    probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_RX_DONE);
    const uint64_t enabled = probe.cycle();

    // The read after the hit goes here, because a transfer takes three
    // cycles and the one before the hit leaves no room for it in f + 2.
    const int64_t hit = sfd_seen - 2;
    if (done - 2 >= hit + 2 + kRegisterWaits + 1)
      findings.expect_bits(probe.read_at(uint64_t(hit + 1), EU_REG_STATUS) & STATUS_MASK,
                           rx_status(EU_RX_SFD, true), "STATUS after the SFD hit");
    probe.write_at(uint64_t(done - 2), EU_REG_CTRL, EU_CTRL_ABORT);
    probe.run(16);
    expect_span(findings, probe, Pin::Irq, enabled, probe.cycle(), done, NEVER, "abort at f + 3");
    expect_span(findings, probe, Pin::RxEn, from, probe.cycle(), int64_t(arm) + 2, done - 1, "abort at f + 3");
    probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE);
    if (probe.wait_irq(CIR_LIMIT) < 0) findings.fail("abort at f + 3: no CIR_DONE");
    probe.run(8);
    findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), FRAME_EVENTS, "abort at f + 3: IRQ_STATUS");
    const uint64_t stamp = probe.read(EU_REG_RX_TS_LO) | (uint64_t(probe.read(EU_REG_RX_TS_HI)) << 32);
    findings.note(format_text("abort at f + 3: RX_TS %s", stamp ? "written" : "not written"));
  });
  return good && findings.pass();
}

// RX_START in the preamble and with the CIR busy
bool case_rx_start_busy_frame(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  Receiver rx(link, seed);
  Probe& probe = rx.probe();
  const int64_t symbol = rx.symbol();
  const int64_t arm_cycle = int64_t(probe.cycle()) + 64;
  const Burst burst = rx.send(arm_cycle + ARM_LEAD, false);
  probe.run_to_arm(arm_cycle);

  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_DETECT);
  const uint64_t from = probe.cycle();
  const uint64_t arm = rx.arm(0);
  const int64_t detect = probe.wait_irq(uint64_t(ARM_LEAD + 40 * symbol));
  if (detect < 0) {
    findings.fail("no detection");
    return finish(findings, probe, rx.bench());
  }
  findings.expect_bits(probe.read_at(uint64_t(detect + 2 * symbol), EU_REG_STATUS) & STATUS_MASK,
                       rx_status(EU_RX_PREAMBLE, true), "STATUS in the preamble");
  expect_arm_error(findings, probe, "RX_START in the preamble");

  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_RX_DONE);
  const int64_t done = probe.wait_irq(uint64_t(80 * symbol));
  if (done < 0) {
    findings.fail("no RX_DONE");
    return finish(findings, probe, rx.bench());
  }
  findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, rx_status(EU_RX_IDLE, true),
                       "STATUS after RX_DONE");
  const uint64_t refused = probe.cycle();
  expect_arm_error(findings, probe, "RX_START with the CIR busy");
  probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE);
  if (probe.wait_irq(CIR_LIMIT) < 0) findings.fail("no CIR_DONE");
  expect_span(findings, probe, Pin::RxEn, refused, probe.cycle(), NEVER, NEVER, "refused start");
  expect_span(findings, probe, Pin::RxEn, from, refused, int64_t(arm) + 2, done - 1, "frame");
  probe.run(8);
  findings.expect_bits(probe.read(EU_REG_IRQ_STATUS), FRAME_EVENTS, "IRQ_STATUS after the frame");
  const int64_t boundary = rx.check_timestamp(findings, burst, "frame");
  findings.expect(done == boundary + 4, format_text("RX_DONE seen %lld cycles after the boundary, expected 4",
                                                    (long long)(done - boundary)));
  probe.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);

  expect_window_timeout(findings, probe, 300, Watch::Irq, "start after CIR_DONE");
  findings.expect(rx.setup_good(), "APB error during set-up");
  return finish(findings, probe, rx.bench());
}

// RE-ARM WITH A NEW CODE AFTER AN ABORT
// The receiver is armed with a short code and aborted, a (127, 2) frame is
// set up 40 cycles after the abort, and the new arm comes d cycles after the
// first. Its frame has the direct path 27 dB under a reflection 12 samples
// later. The floor of the 127 code keeps the direct path, while a floor
// formed partly from the aborted code's sweep drops it and puts RX_TS on the
// reflection, 768 units late.
constexpr double REARM_REFLECTION_DB = 27.0;
constexpr double REARM_REFLECTION_LAG = 12.0;  // samples
constexpr double REARM_NOISE_SIGMA = 0.55;     // 22 dB under the loopback noise, near 50 dB peak-to-noise

bool rearm_after_abort(const CodeBook& book, const LinkSetup& first, int64_t distance, uint64_t seed,
                       Findings& findings) {
  const std::string what = format_text("d %lld", (long long)distance);
  const int code_len = 127;
  const int delta_log2 = 1;
  const Trits code = book.code(code_len);
  const Trits sfd = book.sfd(LOOPBACK_SFD_SYMS);
  const Frame frame = build_frame(code, 1 << delta_log2, LOOPBACK_PRE_SYMS, sfd);
  const int n_samples = 2 * code_len << delta_log2;
  bool good = true;

  TopBench bench(seed + 1, false, 2000000);
  bench.reset(RESET_CYCLES);
  configure_frame(bench, first.code_len, first.delta_log2, book.code(first.code_len), sfd, good);
  configure_first_path(bench, 2 * first.code_len << first.delta_log2, good);
  good &= !bench.apb().write(EU_REG_SFD_TIMEOUT, uint32_t(first.sfd_timeout)).slverr;
  good &= !bench.apb().write(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE | EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT).slverr;
  const int64_t origin = counter_origin(bench, good);

  Random random(seed * 577 + uint64_t(distance));
  const double delay = random.uniform(20.0, 60.0);
  ChannelConfig config;
  config.paths = {{delay, std::polar(std::pow(10.0, -REARM_REFLECTION_DB / 20), random.uniform(0.0, 6.28))},
                  {delay + REARM_REFLECTION_LAG, std::polar(1.0, random.uniform(0.0, 6.28))}};
  config.amplitude = 6.0;
  config.noise_sigma = REARM_NOISE_SIGMA;
  Channel channel(config, seed * 31 + 7);
  bench.attach(&channel, origin);
  Probe probe(bench);

  // The first start pulse is cycle c0, the second c0 + d.
  const uint64_t first_access = bench.cycle() + 64;
  const int64_t second_pulse = int64_t(first_access) + 1 + distance;
  const double burst_start = 4.0 * double(second_pulse + ARM_LEAD - origin);
  channel.transmit(frame.chips, burst_start, frame.preamble_chips);

  probe.write_at(first_access, EU_REG_CTRL, EU_CTRL_RX_START);
  probe.write(EU_REG_CTRL, EU_CTRL_ABORT);
  probe.write_at(probe.access() + 40, EU_REG_FRAME_CFG,
                 EU_FIELD_SET(EU_FRAME_CFG_CODE_LEN, code_len) | EU_FIELD_SET(EU_FRAME_CFG_DELTA_LOG2, delta_log2) |
                     EU_FIELD_SET(EU_FRAME_CFG_SFD_LEN, sfd.size()));
  for (int word = 0; word < int(EU_CODE_WORDS); ++word) {
    uint32_t value = 0;
    for (int k = 0; k < 16; ++k)
      if (size_t(16 * word + k) < code.size()) value |= trit_bits(code[size_t(16 * word + k)]) << (2 * k);
    probe.write(uint16_t(EU_REG_CODE(word)), value);
  }
  probe.write(EU_REG_FP_PRE_TAIL, EU_FIELD_SET(EU_FP_PRE_TAIL_START, (n_samples - 48 + 24) % n_samples) |
                                      EU_FIELD_SET(EU_FP_PRE_TAIL_LOG2, 5));
  probe.write(EU_REG_SFD_TIMEOUT, EU_REG_SFD_TIMEOUT_RESET);
  if (int64_t(probe.cycle()) + 1 >= second_pulse - 1) {
    findings.fail(what + ": the writes after the abort do not fit before the second start");
    return false;
  }
  probe.write_at(uint64_t(second_pulse - 1), EU_REG_CTRL, EU_CTRL_RX_START);

  const int64_t symbol = n_samples / 4;
  if (probe.wait_irq(uint64_t(ARM_LEAD + 80 * symbol) + CIR_LIMIT) < 0) findings.fail(what + ": no CIR_DONE");
  probe.run(8);
  const uint32_t status = probe.read(EU_REG_IRQ_STATUS);
  findings.expect((status & (EU_IRQ_RX_DONE | EU_IRQ_CIR_DONE)) == (EU_IRQ_RX_DONE | EU_IRQ_CIR_DONE),
                  format_text("%s: IRQ_STATUS 0x%04x after the frame", what.c_str(), status));

  // RX_TS against the direct path
  const uint64_t low = probe.read(EU_REG_RX_TS_LO);
  const uint64_t stamp = ((uint64_t(probe.read(EU_REG_RX_TS_HI)) & 0xFF) << 32) | low;
  const uint32_t pre_fp = probe.read(EU_REG_PRE_FP);
  const uint32_t peak_power = probe.read(EU_REG_PRE_PEAK_POWER);
  const uint32_t noise = probe.read(EU_REG_PRE_NOISE);
  const int64_t truth = std::llround(64.0 * (burst_start + delay + 2.0 * double(frame.rmarker_chip)));
  const int64_t error = signed40(stamp - uint64_t(truth));
  findings.note(format_text("%s: RX_TS error %lld units, first path %.2f, peak %u, PRE_PEAK_POWER %u, PRE_NOISE %u",
                            what.c_str(), (long long)error, EU_FIELD_GET(pre_fp, EU_PRE_FP_INDEX) / 64.0,
                            EU_FIELD_GET(pre_fp, EU_PRE_FP_PEAK), peak_power, noise));
  findings.expect(std::llabs(error) <= RX_TS_TOLERANCE,
                  format_text("%s: RX_TS %lld units from the direct path", what.c_str(), (long long)error));
  findings.expect(good, what + ": APB error during set-up");
  return finish(findings, probe, bench);
}

bool case_rearm_after_abort(const CodeBook& book, const LinkSetup& first, const std::vector<int64_t>& distances,
                            uint64_t seed, const std::string& name) {
  Findings findings(name);
  bool good = true;
  for (int64_t distance : distances) good &= rearm_after_abort(book, first, distance, seed, findings);
  return good && findings.pass();
}

// FRAME_CFG AFTER A FRAME
// The frame registers are free once STATUS shows the frame and its CIR work
// ended. After a whole (15, 2) frame FRAME_CFG takes the spacing 8, either
// while the receiver idles or just before an RX_START that searches at it
// until its window closes. It goes back just before the RX_START that takes
// the next frame, which must arrive whole. The timebase keeps the frame's
// symbol grid after RX_DONE, and the first write is placed four cycles into
// a symbol of it, where a window still tracked under the new spacing would
// close out of turn.
uint32_t frame_cfg_word(int code_len, int delta_log2) {
  return EU_FIELD_SET(EU_FRAME_CFG_CODE_LEN, code_len) | EU_FIELD_SET(EU_FRAME_CFG_DELTA_LOG2, delta_log2) |
         EU_FIELD_SET(EU_FRAME_CFG_SFD_LEN, LOOPBACK_SFD_SYMS);
}

bool case_config_after_frame(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name,
                             bool before_start) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  Receiver rx(link, seed);
  Probe& probe = rx.probe();
  const int64_t symbol = rx.symbol();
  const int64_t arm_cycle = int64_t(probe.cycle()) + 64;
  const Burst first = rx.send(arm_cycle + ARM_LEAD, false);
  const int64_t done = arm_and_receive(rx, findings, first, arm_cycle, "first burst");
  if (done < 0) return finish(findings, probe, rx.bench());

  // spacing 8
  const uint32_t free_bits = EU_STATUS_RX_BUSY | EU_STATUS_CIR_BUSY | EU_STATUS_LOCKED;
  findings.expect_bits(probe.read(EU_REG_STATUS) & free_bits, 0, "STATUS before FRAME_CFG");
  const int64_t symbols_on = (int64_t(probe.cycle()) + 8 - done) / symbol + 1;
  probe.write_at(uint64_t(done + symbols_on * symbol + 4), EU_REG_FRAME_CFG, frame_cfg_word(link.code_len, 3));
  if (before_start)
    expect_window_timeout(findings, probe, 300, Watch::Irq, "search at spacing 8");
  else
    probe.run(uint64_t(40 * symbol));
  probe.write(EU_REG_IRQ_ENABLE, 0);

  // The spacing goes back with the first of the three arming writes.
  const int64_t second_arm = int64_t(probe.cycle()) + 64;
  const Burst second = rx.send(second_arm + ARM_LEAD, false);
  probe.run_to_arm(second_arm);
  probe.write(EU_REG_FRAME_CFG, frame_cfg_word(link.code_len, link.delta_log2));
  const uint64_t from = probe.cycle();
  const uint64_t arm = rx.arm(0);
  receive_frame(rx, findings, second, from, int64_t(arm) + 2, "second burst");
  findings.expect(rx.setup_good(), "APB error during set-up");
  return finish(findings, probe, rx.bench());
}

// A (31, 2) frame aborted in its preamble releases the lock within a few
// cycles. FRAME_CFG then takes (15, 2) as soon as STATUS shows the lock
// clear, and an RX_START follows at once, while windows of the aborted frame
// are still in acquisition. That search is aborted in turn and (31, 2) goes
// back. The abort steps through a symbol in eight frames, because the
// window grid against DETECT depends on the channel, and the next frame must
// then arrive whole.
bool case_config_after_abort(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  Receiver rx(link, seed);
  Probe& probe = rx.probe();
  const int64_t symbol = rx.symbol();
  const int64_t frame_cycles = int64_t(link.frame.chips.size() / 2);
  const uint32_t own_cfg = frame_cfg_word(link.code_len, link.delta_log2);
  int64_t air_free = 0;  // the last burst has left the air

  for (int64_t shift = 0; shift < symbol && rx.bench().healthy(); shift += 4) {
    const std::string what = format_text("abort %lld cycles into symbol 8", (long long)shift);
    probe.write(EU_REG_IRQ_ENABLE, EU_IRQ_DETECT);
    const int64_t arm_cycle = std::max(int64_t(probe.cycle()), air_free) + 64;
    const Burst burst = rx.send(arm_cycle + ARM_LEAD, false);
    air_free = rx.arrival_cycle(burst) + frame_cycles;
    probe.run_to_arm(arm_cycle);
    probe.write(EU_REG_FRAME_CFG, own_cfg);
    rx.arm(0);
    const int64_t detect = probe.wait_irq(uint64_t(ARM_LEAD + 40 * symbol));
    if (detect < 0) {
      findings.fail(what + ": no detection");
      break;
    }
    probe.write_at(uint64_t(detect + 8 * symbol + shift), EU_REG_CTRL, EU_CTRL_ABORT);
    int polls = 0;
    while ((probe.read(EU_REG_STATUS) & EU_STATUS_LOCKED) && ++polls < 16) {
    }
    probe.write(EU_REG_FRAME_CFG, frame_cfg_word(15, 1));

    // search at (15, 2) with no window, ended by an abort
    probe.write(EU_REG_CTRL, EU_CTRL_RX_START);
    probe.run(400);
    findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, rx_status(EU_RX_SEARCH), what + ": STATUS");
    probe.write(EU_REG_CTRL, EU_CTRL_ABORT);
    probe.run(32);
    findings.expect_bits(probe.read(EU_REG_STATUS) & STATUS_MASK, 0, what + ": STATUS after the search");
    probe.write(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  }
  probe.write(EU_REG_IRQ_ENABLE, 0);

  const int64_t second_arm = std::max(int64_t(probe.cycle()), air_free) + 64;
  const Burst second = rx.send(second_arm + ARM_LEAD, false);
  probe.run_to_arm(second_arm);
  probe.write(EU_REG_FRAME_CFG, own_cfg);
  const uint64_t from = probe.cycle();
  const uint64_t arm = rx.arm(0);
  receive_frame(rx, findings, second, from, int64_t(arm) + 2, "last burst");
  findings.expect(rx.setup_good(), "APB error during set-up");
  return finish(findings, probe, rx.bench());
}

// SFD WINDOW AFTER A NEW DETECTION
// Over preamble values the pattern -0-0++++ scores at most 2A, and so does
// every window from the preamble into the SFD, against a threshold of 3A.
// Its last three to seven values alone reach 3A to 4A, so a window counted on
// from an earlier detection finds the SFD early in the next preamble.
bool case_sfd_tail_after_frame(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  const Link link = make_link(book, setup, seed, findings);
  Receiver rx(link, seed);
  Probe& probe = rx.probe();
  const int64_t arm_cycle = int64_t(probe.cycle()) + 64;
  const Burst first = rx.send(arm_cycle + ARM_LEAD, false);
  if (arm_and_receive(rx, findings, first, arm_cycle, "first burst") < 0) return finish(findings, probe, rx.bench());

  const int64_t second_arm = int64_t(probe.cycle()) + 64;
  const Burst second = rx.send(second_arm + ARM_LEAD, false);
  arm_and_receive(rx, findings, second, second_arm, "second burst");
  findings.expect(rx.setup_good(), "APB error during set-up");
  return finish(findings, probe, rx.bench());
}

// The abort comes once the window has been full for several symbols.
bool case_sfd_tail_after_abort(const CodeBook& book, const LinkSetup& setup, uint64_t seed, const std::string& name) {
  return abort_preamble(book, setup, seed, name, 16);
}

// SHORT PREAMBLES
// One clean single-path frame per run, with every register at reset except
// the frame, SFD_TIMEOUT and the loop enable. The arrival is given in symbols
// from the RX_START write, negative for a frame already on air.

constexpr int64_t SHORT_TS_BOUND = 32;      // time units, half a sample
constexpr double SHORT_NOISE_SIGMA = 2.0;   // LSB per rail at the reference gain
constexpr int64_t SHORT_ARM_DELAY = 3000;   // cycles of noise ahead of the arm write
constexpr double SHORT_DETECT_LIMIT = 6.0;  // symbols after the first chip, latest detection to survive

struct ShortSetup {
  int code_len;
  int delta_log2;
  int pre_syms;
  int sfd_syms;
  bool loop;
  double ppm = 0.0;  // receiver clock above the transmitter's, carrier and sampling, sign alternating
};

struct ShortRun {
  bool received = false;  // every check passed
  uint32_t status = 0;    // IRQ_STATUS bits seen
  int detections = 0;
  double detect_lag = -1.0;  // symbols from the first chip to the detection, both in stream cycles
  bool stamped = false;      // RX_TS read after RX_DONE
  int64_t error = 0;         // RX_TS minus the true arrival, time units
  uint32_t pre_fp = 0;
  std::string note;
};

std::string short_name(const ShortSetup& setup) {
  std::string name = format_text("short_P%d_L%d_d%d", setup.pre_syms, setup.code_len, 1 << setup.delta_log2);
  if (setup.sfd_syms != DEFAULT_SFD_SYMS) name += format_text("_S%d", setup.sfd_syms);
  if (setup.ppm != 0.0) name += format_text("_ppm%.0f", setup.ppm);
  return name + (setup.loop ? "_loop" : "");
}

ShortRun run_short_frame(const CodeBook& book, const ShortSetup& setup, double lead, double ppm, uint64_t seed) {
  ShortRun run;
  auto fail = [&](const std::string& text) {
    if (run.note.empty()) run.note = text;
  };
  Random random(seed * 7919 + 17);
  const int delta = 1 << setup.delta_log2;
  const Trits code = book.code(setup.code_len);
  const Trits sfd = book.sfd(setup.sfd_syms);
  const Frame frame = build_frame(code, delta, setup.pre_syms, sfd);
  const int64_t symbol_cycles = int64_t(frame.symbol_chips) / 2;
  const int sfd_timeout = setup.pre_syms + setup.sfd_syms + 8;
  bool good = true;

  TopBench bench(seed + 1, false, 4000000);
  bench.reset(RESET_CYCLES);
  auto& apb = bench.apb();
  good &= !apb.write(EU_REG_FRAME_CFG, EU_FIELD_SET(EU_FRAME_CFG_CODE_LEN, setup.code_len) |
                                           EU_FIELD_SET(EU_FRAME_CFG_DELTA_LOG2, setup.delta_log2) |
                                           EU_FIELD_SET(EU_FRAME_CFG_SFD_LEN, setup.sfd_syms))
               .slverr;
  good &= !apb.write(EU_REG_PRE_LEN, uint32_t(setup.pre_syms)).slverr;
  write_table(bench, EU_REG_CODE_BASE, EU_CODE_WORDS, code, good);
  write_table(bench, EU_REG_SFD_PATTERN_BASE, EU_SFD_PATTERN_WORDS, sfd, good);
  good &= !apb.write(EU_REG_SFD_TIMEOUT, uint32_t(sfd_timeout)).slverr;
  if (setup.loop) good &= !apb.write(EU_REG_LOOP_CFG, EU_REG_LOOP_CFG_RESET | EU_LOOP_CFG_ENABLE).slverr;
  const uint32_t end_bits =
      EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS | EU_IRQ_ARM_ERROR;
  good &= !apb.write(EU_REG_IRQ_ENABLE, end_bits | EU_IRQ_DETECT | EU_IRQ_SFD_DETECT | EU_IRQ_RX_DONE |
                                            EU_IRQ_CIR_DONE)
               .slverr;
  const int64_t origin = counter_origin(bench, good);

  // channel
  ChannelConfig config;
  const double delay = random.uniform(20.0, 60.0);  // samples
  config.paths = {{delay, std::polar(1.0, random.uniform(0.0, 6.28))}};
  config.amplitude = random.uniform(14.0, 20.0);
  config.noise_sigma = SHORT_NOISE_SIGMA;
  config.cfo_ppm = ppm;
  config.sco_ppm = ppm;
  Channel channel(config, seed * 31 + 3);
  const int64_t arm_cycle = int64_t(bench.cycle()) + SHORT_ARM_DELAY;
  const double start = 4.0 * (double(arm_cycle - origin) + lead * double(symbol_cycles)) +
                       random.uniform(0.0, 4.0) - delay;  // samples, chip 0 at the transmitter
  channel.transmit(frame.chips, start, frame.preamble_chips);
  const double arrival = channel.arrival(start);
  bench.attach(&channel, origin);
  const int64_t arrival_cycle = origin + int64_t(std::floor(arrival / 4.0));

  // arm and follow the events
  bench.run(uint64_t(arm_cycle - int64_t(bench.cycle())));
  good &= !apb.write(EU_REG_CTRL, EU_CTRL_RX_START).slverr;
  const uint64_t limit =
      bench.cycle() + uint64_t((setup.pre_syms + setup.sfd_syms + sfd_timeout + 16) * symbol_cycles) + CIR_LIMIT;
  while (bench.cycle() < limit && bench.healthy()) {
    if (!run_until_irq(bench, limit - bench.cycle())) break;
    const int64_t irq_cycle = int64_t(bench.cycle());
    const uint32_t status = read_word(bench, EU_REG_IRQ_STATUS, good);
    if ((status & EU_IRQ_DETECT) && run.detections++ == 0)
      run.detect_lag = double(irq_cycle - 2 - FRONT_LATENCY - arrival_cycle) / double(symbol_cycles);
    run.status |= status;
    good &= !apb.write(EU_REG_IRQ_STATUS, status).slverr;
    if (status & (end_bits | EU_IRQ_CIR_DONE)) break;
  }
  bench.run(16);
  run.status |= read_word(bench, EU_REG_IRQ_STATUS, good);

  // verdict against the channel
  const uint32_t wanted = EU_IRQ_DETECT | EU_IRQ_SFD_DETECT | EU_IRQ_RX_DONE | EU_IRQ_CIR_DONE;
  if ((run.status & wanted) != wanted || (run.status & end_bits))
    fail(format_text("IRQ_STATUS bits 0x%04x, expected 0x%04x and no 0x%04x", run.status, wanted, end_bits));
  if (run.detections != 1) fail(format_text("%d detections", run.detections));
  if (run.status & EU_IRQ_RX_DONE) {
    const uint64_t stamp = read_time(bench, EU_REG_RX_TS_LO, EU_REG_RX_TS_HI, good);
    const int64_t truth = std::llround(64.0 * channel.arrival(start + 2.0 * double(frame.rmarker_chip)));
    run.error = signed40(stamp - uint64_t(truth));
    run.stamped = true;
    run.pre_fp = read_word(bench, EU_REG_PRE_FP, good);
    if (std::llabs(run.error) > SHORT_TS_BOUND)
      fail(format_text("RX_TS beyond %lld units of the path, powers fp %u peak %u noise %u", (long long)SHORT_TS_BOUND,
                       read_word(bench, EU_REG_PRE_FP_POWER, good), read_word(bench, EU_REG_PRE_PEAK_POWER, good),
                       read_word(bench, EU_REG_PRE_NOISE, good)));
  }
  if (!bench.healthy()) fail("hang, assertion or APB error");
  if (!good) fail("APB error");
  run.received = run.note.empty();
  return run;
}

std::string short_line(const ShortRun& run, double lead) {
  const double first_path = EU_FIELD_GET(run.pre_fp, EU_PRE_FP_INDEX) / 64.0;
  const std::string stamp = run.stamped ? format_text("RX_TS error %lld units, first path %.2f peak %u",
                                                      (long long)run.error, first_path,
                                                      EU_FIELD_GET(run.pre_fp, EU_PRE_FP_PEAK))
                                        : std::string("no RX_TS");
  return format_text("arrival %+.2f symbols from RX_START, detection %.2f symbols after the first chip, "
                     "IRQ_STATUS 0x%04x, %s%s%s",
                     lead, run.detect_lag, run.status, stamp.c_str(), run.received ? "" : ", ", run.note.c_str());
}

// A few noise seeds, each with a frame on air up to 2.75 symbols before the
// arm, which puts the detection within SHORT_DETECT_LIMIT symbols of the first
// chip, and one starting two to four symbols after it.
bool case_short_preamble(const CodeBook& book, const ShortSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  Random random(seed * 104729 + uint64_t(setup.code_len) * 64 + uint64_t(setup.pre_syms));
  for (int trial = 0; trial < 3; ++trial)
    for (const bool before : {true, false}) {
      const double lead = before ? -random.uniform(0.2, 2.75) : random.uniform(2.0, 4.0);
      const double ppm = setup.ppm == 0.0 || (trial + before) % 2 == 0 ? setup.ppm : -setup.ppm;
      const ShortRun run = run_short_frame(book, setup, lead, ppm, seed * 1000 + uint64_t(2 * trial + before));
      const std::string text = format_text("trial %d at %+.0f ppm: %s", trial, ppm, short_line(run, lead).c_str());
      if (run.received) findings.note(text);
      else findings.fail(text);
    }
  return findings.pass();
}

// Scan of the arrival against RX_START for a 16-symbol preamble. The later
// the frame is found, the fewer preamble windows are left for the coarse
// offset and the channel estimate ahead of the SFD. A frame detected within
// SHORT_DETECT_LIMIT symbols of its first chip must be received.
bool case_short_detect_scan(const CodeBook& book, const ShortSetup& setup, uint64_t seed, const std::string& name) {
  Findings findings(name);
  double last_received = -1.0;
  double first_lost = 1e9;
  std::string off_path;
  for (int step = 0; step <= 48; ++step) {
    const double lead = -10.0 + 0.25 * step;
    const ShortRun run = run_short_frame(book, setup, lead, setup.ppm, seed * 1000 + uint64_t(step));
    findings.note(short_line(run, lead));
    if (run.detect_lag < 0.0) {
      if (lead >= -1.0) findings.fail(format_text("frame at %+.2f symbols never detected", lead));
      continue;
    }
    if (run.stamped) last_received = std::max(last_received, run.detect_lag);
    else first_lost = std::min(first_lost, run.detect_lag);
    if (run.stamped && !run.received) off_path += format_text(" %.2f", run.detect_lag);
    if (!run.received && run.detect_lag <= SHORT_DETECT_LIMIT)
      findings.fail(format_text("frame detected %.2f symbols after its first chip not received on its path",
                                run.detect_lag));
  }
  const std::string received = last_received < 0.0 ? "none" : format_text("%.2f", last_received);
  const std::string lost = first_lost > 1e8 ? "none" : format_text("%.2f", first_lost);
  findings.note(format_text("latest detection with RX_DONE %s symbols after the first chip, earliest without %s, "
                            "RX_TS off the path at detections%s",
                            received.c_str(), lost.c_str(), off_path.empty() ? " none" : off_path.c_str()));
  return findings.pass();
}

// Frames of the scan at (31, 4) whose preamble first path fell 16 to 25
// samples ahead of the path, kept by their own seeds
struct ShortFrameSeed {
  ShortSetup setup;
  double lead;
  uint64_t seed;
};

bool case_short_frames(const CodeBook& book, const std::vector<ShortFrameSeed>& frames, const std::string& name) {
  Findings findings(name);
  for (const ShortFrameSeed& entry : frames) {
    const ShortRun run = run_short_frame(book, entry.setup, entry.lead, entry.setup.ppm, entry.seed);
    const std::string text = format_text("%s frame seed %llu: %s", short_name(entry.setup).c_str(),
                                         (unsigned long long)entry.seed, short_line(run, entry.lead).c_str());
    if (run.received) findings.note(text);
    else findings.fail(text);
  }
  return findings.pass();
}

// PREAMBLES WITHOUT AN SFD AND DETECTIONS ON NOISE
// One frame per bench, its first chip a set number of cycles after the
// RX_START pulse. Every register stays at reset except the frame, both
// tables, SFD_TIMEOUT, FP_PRE_TAIL, the interrupt enables and, at the target
// setting, LOOP_CFG and LOOP_RECIP. Every event is read as it comes.

constexpr uint32_t AIR_ERRORS = EU_IRQ_RX_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS | EU_IRQ_ARM_ERROR;
constexpr uint32_t AIR_EVENTS = AIR_ERRORS | EU_IRQ_SFD_TIMEOUT | FRAME_EVENTS;
constexpr int64_t AIR_ARM_DELAY = 8;     // cycles from the set-up to the arm write
constexpr int64_t AIR_CHANNEL_LEAD = 4;  // cycles of ADC samples ahead of the RX_START pulse
constexpr int64_t AIR_WATCH_SYMS = 4;    // symbols watched after an SFD timeout
constexpr int64_t AIR_TS_BOUND = SHORT_TS_BOUND;

// Binary m-sequence of x^degree + x^tap + 1 from an all-ones state, +1 for an
// LFSR output of 1
Trits m_sequence(int degree, int tap) {
  std::vector<int> bits(size_t(degree), 1);
  const size_t length = (size_t(1) << degree) - 1;
  while (bits.size() < length) {
    const size_t n = bits.size() - size_t(degree);
    bits.push_back(bits[n] ^ bits[n + size_t(tap)]);
  }
  Trits code;
  for (int bit : bits) code.push_back(int8_t(bit ? 1 : -1));
  return code;
}

struct AirSetup {
  Trits code;
  std::vector<uint32_t> code_words;  // written in place of the code's own encoding when given
  int delta_log2 = 1;
  int pre_syms = 64;  // PRE_LEN and the preamble sent
  Trits sfd;          // SFD_LEN and the pattern
  bool send_sfd = true;
  int sfd_timeout = 0;
  double noise_sigma = 2.0;   // per rail, LSB at code 32
  bool gain_follows = false;  // front-end gain follows agc_code at 1 dB a step
  bool target = false;        // LOOP_CFG ENABLE and DRIFT_TRACK with LOOP_RECIP
  uint32_t fp_pre_cfg = 0;    // FP_PRE_CFG, left at reset when zero
};

struct AirDraw {
  uint64_t seed = 0;
  Trits code;        // in place of the setup's code when given
  int64_t lead = 0;  // cycles from the RX_START pulse to the first chip on the direct path
  int64_t arm_delay = AIR_ARM_DELAY;
  double fraction = -1.0;  // samples from the lead's cycle to the first chip, drawn when negative
  double amplitude = 0.0;
  std::vector<ChannelPath> paths;  // delays from the direct path, which comes first
};

struct AirEvent {
  int64_t cycle = 0;  // irq high
  uint32_t bits = 0;
  uint32_t verdict = 0;     // RELAY_VERDICT with RELAY_DONE
  uint32_t acq_status = 0;  // with DETECT
  uint32_t agc_code = 0;
};

struct AirRun {
  std::vector<AirEvent> events;
  uint32_t seen = 0;
  int64_t arrival_cycle = 0;
  int64_t symbol_cycles = 0;
  int64_t truth = 0;  // RX_TS of the direct path, with the SFD right after the preamble when none is sent
  bool stamped = false;
  int64_t error = 0;  // RX_TS minus truth, time units
  uint32_t status = 0;
  uint32_t pre_fp = 0;
  uint32_t relay_words = 0;  // OR of the relay result words after the last verdict
  std::string problem;       // bench or APB trouble
};

AirRun run_air_frame(const AirSetup& setup, const AirDraw& draw, bool stop_at_timeout) {
  AirRun run;
  const Trits& code = draw.code.empty() ? setup.code : draw.code;
  const int delta = 1 << setup.delta_log2;
  const Frame frame = build_frame(code, delta, setup.pre_syms, setup.sfd);
  run.symbol_cycles = int64_t(frame.symbol_chips) / 2;
  const int n_samples = 2 * int(frame.symbol_chips);
  bool good = true;

  // REGISTERS
  TopBench bench(draw.seed + 1, false, 4000000);
  bench.reset(RESET_CYCLES);
  auto& apb = bench.apb();
  good &= !apb.write(EU_REG_FRAME_CFG, EU_FIELD_SET(EU_FRAME_CFG_CODE_LEN, code.size()) |
                                           EU_FIELD_SET(EU_FRAME_CFG_DELTA_LOG2, setup.delta_log2) |
                                           EU_FIELD_SET(EU_FRAME_CFG_SFD_LEN, setup.sfd.size()))
               .slverr;
  good &= !apb.write(EU_REG_PRE_LEN, uint32_t(setup.pre_syms)).slverr;
  if (setup.code_words.empty()) write_table(bench, EU_REG_CODE_BASE, EU_CODE_WORDS, code, good);
  else
    for (size_t word = 0; word < setup.code_words.size(); ++word)
      good &= !apb.write(uint16_t(EU_REG_CODE(word)), setup.code_words[word]).slverr;
  write_table(bench, EU_REG_SFD_PATTERN_BASE, EU_SFD_PATTERN_WORDS, setup.sfd, good);
  good &= !apb.write(EU_REG_SFD_TIMEOUT, uint32_t(setup.sfd_timeout)).slverr;

  // tail half a symbol after the reference path at N - D0
  const int tail_log2 = n_samples >= 124 ? 5 : 4;
  const int tail_start = (n_samples - int(ORIGIN_OFFSET) + n_samples / 2 - (1 << tail_log2) / 2) % n_samples;
  good &= !apb.write(EU_REG_FP_PRE_TAIL, EU_FIELD_SET(EU_FP_PRE_TAIL_START, tail_start) |
                                             EU_FIELD_SET(EU_FP_PRE_TAIL_LOG2, tail_log2))
               .slverr;
  if (setup.target) {
    good &= !apb.write(EU_REG_LOOP_RECIP, target_loop_recip(8.0e9)).slverr;
    good &= !apb.write(EU_REG_LOOP_CFG, target_loop_cfg(false)).slverr;
  }
  if (setup.fp_pre_cfg) good &= !apb.write(EU_REG_FP_PRE_CFG, setup.fp_pre_cfg).slverr;
  good &= !apb.write(EU_REG_IRQ_ENABLE, AIR_EVENTS).slverr;
  const int64_t origin = counter_origin(bench, good);

  // CHANNEL
  Random random(draw.seed * 7919 + 29);
  const double delay = random.uniform(20.0, 60.0);  // samples, direct path
  ChannelConfig config;
  config.paths.clear();
  for (const ChannelPath& path : draw.paths) config.paths.push_back({delay + path.delay, path.gain});
  config.amplitude = draw.amplitude;
  config.noise_sigma = setup.noise_sigma;
  config.gain_db_per_step = setup.gain_follows ? 1.0 : 0.0;
  Channel channel(config, draw.seed * 31 + 3);
  const int64_t arm_cycle = int64_t(bench.cycle()) + draw.arm_delay;
  const int64_t pulse = arm_cycle + 2;  // the cycle after the write's first access cycle
  const double drawn_fraction = random.uniform(0.0, 4.0);
  const double fraction = draw.fraction < 0.0 ? drawn_fraction : draw.fraction;
  const double start = 4.0 * double(pulse + draw.lead - origin) + fraction - delay;
  const size_t sent = setup.send_sfd ? frame.chips.size() : frame.preamble_chips;
  channel.transmit(Trits(frame.chips.begin(), frame.chips.begin() + long(sent)), start, frame.preamble_chips);
  run.arrival_cycle = origin + int64_t(std::floor(channel.arrival(start) / 4.0));
  run.truth = std::llround(64.0 * channel.arrival(start + 2.0 * double(frame.rmarker_chip)));

  // EVENTS
  // The ADC starts delivering AIR_CHANNEL_LEAD cycles ahead of the RX_START pulse.
  bench.run(uint64_t(pulse - AIR_CHANNEL_LEAD - int64_t(bench.cycle())));
  bench.attach(&channel, origin);
  bench.run(uint64_t(arm_cycle - int64_t(bench.cycle())));
  good &= !apb.write(EU_REG_CTRL, EU_CTRL_RX_START).slverr;
  const int64_t frame_cycles = int64_t(sent / 2);
  uint64_t limit = uint64_t(run.arrival_cycle + frame_cycles + (setup.sfd_timeout + 4) * run.symbol_cycles);
  while (bench.cycle() < limit && bench.healthy()) {
    if (!run_until_irq(bench, limit - bench.cycle())) break;
    AirEvent event;
    event.cycle = int64_t(bench.cycle());
    event.bits = read_word(bench, EU_REG_IRQ_STATUS, good);
    if (event.bits & EU_IRQ_RELAY_DONE) event.verdict = read_word(bench, EU_REG_RELAY_VERDICT, good);
    if (event.bits & EU_IRQ_DETECT) {
      event.acq_status = read_word(bench, EU_REG_ACQ_STATUS, good);
      event.agc_code = read_word(bench, EU_REG_FRONT_STATUS, good);
    }
    good &= !apb.write(EU_REG_IRQ_STATUS, event.bits).slverr;
    run.events.push_back(event);
    run.seen |= event.bits;
    if (event.bits & EU_IRQ_RX_DONE) limit = std::max(limit, bench.cycle() + CIR_LIMIT);
    if ((event.bits & EU_IRQ_SFD_TIMEOUT) && stop_at_timeout)
      limit = std::min(limit, bench.cycle() + uint64_t(AIR_WATCH_SYMS * run.symbol_cycles));
    if ((event.bits & EU_IRQ_CIR_DONE) && (run.seen & EU_IRQ_RX_DONE))
      limit = std::min(limit, bench.cycle() + 64);
  }

  // RESULTS
  run.status = read_word(bench, EU_REG_STATUS, good);
  const uint32_t relay_results[] = {EU_REG_RELAY_PRE_FP,   EU_REG_RELAY_STS_FP, EU_REG_STS_FP,
                                    EU_REG_STS_FP_POWER,   EU_REG_STS_PEAK_POWER, EU_REG_STS_NOISE,
                                    EU_REG_STS_TS_LO,      EU_REG_STS_TS_HI};
  for (uint32_t address : relay_results) run.relay_words |= read_word(bench, uint16_t(address), good);
  if (run.seen & EU_IRQ_RX_DONE) {
    run.stamped = true;
    run.error = signed40(read_time(bench, EU_REG_RX_TS_LO, EU_REG_RX_TS_HI, good) - uint64_t(run.truth));
    run.pre_fp = read_word(bench, EU_REG_PRE_FP, good);
  }
  good &= !apb.write(EU_REG_CTRL, EU_CTRL_ABORT).slverr;
  bench.run(16);
  if (!bench.healthy()) run.problem = "hang, assertion or APB error";
  else if (!good) run.problem = "APB error";
  return run;
}

// symbols from the first chip to an event, both in stream cycles
double event_lag(const AirRun& run, const AirEvent& event) {
  return double(event.cycle - 2 - FRONT_LATENCY - run.arrival_cycle) / double(run.symbol_cycles);
}

std::string air_events_text(const AirRun& run) {
  static const std::vector<std::pair<uint32_t, const char*>> names = {
      {EU_IRQ_DETECT, "DETECT"},         {EU_IRQ_SFD_DETECT, "SFD_DETECT"}, {EU_IRQ_RX_DONE, "RX_DONE"},
      {EU_IRQ_CIR_DONE, "CIR_DONE"},     {EU_IRQ_SFD_TIMEOUT, "SFD_TIMEOUT"}, {EU_IRQ_RELAY_DONE, "RELAY_DONE"},
      {EU_IRQ_RX_TIMEOUT, "RX_TIMEOUT"}, {EU_IRQ_SAMPLE_GAP, "SAMPLE_GAP"}, {EU_IRQ_PLL_LOSS, "PLL_LOSS"},
      {EU_IRQ_ARM_ERROR, "ARM_ERROR"}};
  std::string text;
  for (const AirEvent& event : run.events) {
    std::string bits;
    for (const auto& [bit, name] : names)
      if (event.bits & bit) bits += (bits.empty() ? "" : "+") + std::string(name);
    if (event.bits & EU_IRQ_DETECT)
      bits += format_text(" (ACQ_STATUS %d, AGC code %u)", int32_t(event.acq_status), event.agc_code);
    if (event.bits & EU_IRQ_RELAY_DONE) bits += format_text(" (verdict 0x%04x)", event.verdict);
    text += format_text("%s%s at %+.2f symbols", text.empty() ? "" : ", ", bits.c_str(), event_lag(run, event));
  }
  return text.empty() ? "no events" : text;
}

std::string air_stamp_text(const AirRun& run) {
  if (!run.stamped) return "no RX_TS";
  const double symbol_units = 128.0 * double(2 * run.symbol_cycles);
  return format_text("RX_TS error %lld units (%.2f symbols), first path %.2f, STATUS 0x%08x", (long long)run.error,
                     double(run.error) / symbol_units, EU_FIELD_GET(run.pre_fp, EU_PRE_FP_INDEX) / 64.0, run.status);
}

// A preamble with no SFD must end with the SFD timeout of its detection and
// the SFD_MISSING verdict, and nothing may report an SFD.
std::string check_no_sfd(const AirSetup& setup, const AirRun& run) {
  if (!run.problem.empty()) return run.problem;
  if (run.seen & (EU_IRQ_SFD_DETECT | EU_IRQ_RX_DONE | EU_IRQ_CIR_DONE | AIR_ERRORS))
    return format_text("IRQ_STATUS bits 0x%04x, expected no SFD_DETECT, RX_DONE, CIR_DONE or error", run.seen);
  if (run.events.empty() || !(run.events[0].bits & EU_IRQ_DETECT)) return "no detection first";
  const AirEvent& detect = run.events[0];
  const double lag = event_lag(run, detect);
  if (lag < 0.0 || lag > double(setup.pre_syms))
    return format_text("detection %.2f symbols after the first chip, outside the preamble", lag);
  const AirEvent* timeout = nullptr;
  int verdicts = 0;
  for (const AirEvent& event : run.events) {
    if (&event != &detect && (event.bits & EU_IRQ_DETECT) && !timeout && !(event.bits & EU_IRQ_SFD_TIMEOUT))
      return "a second detection before the timeout";
    if ((event.bits & EU_IRQ_SFD_TIMEOUT) && !timeout) timeout = &event;
    if (event.bits & EU_IRQ_RELAY_DONE) {
      ++verdicts;
      if (event.verdict != EU_VERDICT_SFD_MISSING)
        return format_text("RELAY_VERDICT 0x%04x, expected SFD_MISSING", event.verdict);
    }
  }
  if (!timeout) return "no SFD_TIMEOUT";
  const int64_t base = detect.cycle + setup.sfd_timeout * run.symbol_cycles + 2;
  if (timeout->cycle < base - 2 || timeout->cycle > base + run.symbol_cycles + 2)
    return format_text("SFD_TIMEOUT %lld cycles after DETECT, expected %lld to %lld",
                       (long long)(timeout->cycle - detect.cycle), (long long)(base - detect.cycle),
                       (long long)(base + run.symbol_cycles - detect.cycle));
  if (verdicts != 1) return format_text("%d verdicts, expected one", verdicts);
  if (run.relay_words) return "relay result words not zero after SFD_MISSING";
  return "";
}

struct NoSfdSetup {
  AirSetup air;
  bool ternary = false;  // a random code of air.code.size() elements per draw
};

// one preamble without an SFD, with its own setup
struct NoSfdRun {
  AirSetup setup;
  AirDraw draw;
  std::string label;
};

// A draw of a seed and index: first chip, amplitude, carrier phase and, for a
// ternary setup, the code
NoSfdRun no_sfd_draw(const NoSfdSetup& setup, uint64_t seed, int n) {
  Random random(seed * 104723 + uint64_t(n) * 31 + setup.air.code.size());
  NoSfdRun item;
  item.setup = setup.air;
  item.label = format_text("seed %llu draw %d", (unsigned long long)seed, n);
  AirDraw& draw = item.draw;
  draw.seed = seed * 1000 + uint64_t(n);
  draw.lead = random.range(50, 600);
  draw.amplitude = random.uniform(14.0, 20.0);
  draw.paths = {{0.0, std::polar(1.0, random.uniform(0.0, 2.0 * M_PI))}};
  if (setup.ternary)
    for (size_t element = 0; element < setup.air.code.size(); ++element)
      draw.code.push_back(int8_t(random.chance(0.125) ? 0 : random.chance(0.5) ? 1 : -1));
  return item;
}

// No window of an all-positive preamble followed by silence scores half of M,
// and the differential pattern agrees with an all-positive history in fewer
// than six places.
bool pattern_unmatched(const Trits& pattern) {
  int nonzero = 0;
  int agree = 0;
  int previous = 1;
  for (int8_t value : pattern) {
    nonzero += value != 0;
    agree += value * previous > 0;
    previous = value;
  }
  int sum = 0;
  for (int8_t value : pattern) {
    sum += value;
    if (2 * sum >= nonzero) return false;
  }
  return agree < 6;
}

// A random 26-element code with at least 16 nonzero elements and a sum of
// magnitude 10 or more, PRE_LEN 32 to 80, and +++---+-, ----+++- or a random
// unmatched 8-value pattern
NoSfdRun no_sfd_mixed_draw(uint64_t seed, int n) {
  Random random(seed * 104729 + uint64_t(n) * 37 + 11);
  NoSfdRun item;
  AirSetup& setup = item.setup;
  setup.delta_log2 = 1;
  setup.send_sfd = false;
  int sum = 0;
  do {
    setup.code.clear();
    for (int element = 0; element < 26; ++element)
      setup.code.push_back(int8_t(random.chance(0.125) ? 0 : random.chance(0.5) ? 1 : -1));
    sum = 0;
    for (int8_t element : setup.code) sum += element;
  } while (std::count(setup.code.begin(), setup.code.end(), 0) > 10 || std::abs(sum) < 10);
  setup.pre_syms = int(random.range(32, 80));
  const int64_t kind = random.range(0, 2);
  if (kind == 0) setup.sfd = parse_trits("+++---+-");
  else if (kind == 1) setup.sfd = parse_trits("----+++-");
  else
    do {
      setup.sfd.clear();
      for (int value = 0; value < 8; ++value) setup.sfd.push_back(int8_t(random.chance(0.5) ? 1 : -1));
    } while (!pattern_unmatched(setup.sfd));
  setup.sfd_timeout = setup.pre_syms + 16;
  item.label = format_text("seed %llu draw %d, code %s (sum %d), PRE_LEN %d, pattern %s", (unsigned long long)seed,
                           n, format_trits(setup.code).c_str(), sum, setup.pre_syms, format_trits(setup.sfd).c_str());
  AirDraw& draw = item.draw;
  draw.seed = seed * 1000 + uint64_t(n);
  draw.lead = random.range(50, 600);
  draw.amplitude = random.uniform(14.0, 20.0);
  draw.paths = {{0.0, std::polar(1.0, random.uniform(0.0, 2.0 * M_PI))}};
  return item;
}

// The 41-symbol preamble of a (26, 2) code of sum 14 with FP_PRE_CFG
// 0x00202440: the first chip 529 cycles and 1.02 samples after RX_START at
// 18.3 LSB, the carrier phase drawn
NoSfdRun sum14_draw(uint64_t seed) {
  NoSfdRun item;
  AirSetup& setup = item.setup;
  setup.code = parse_trits("++++++++-00--+0+++++++-+0+");
  setup.delta_log2 = 1;
  setup.pre_syms = 41;
  setup.sfd = parse_trits("+++---+-");
  setup.send_sfd = false;
  setup.sfd_timeout = 41 + 8 + 8;
  setup.fp_pre_cfg = 0x00202440;
  Random random(seed * 6173 + 13);
  const double phase = random.uniform(0.0, 2.0 * M_PI);
  item.label = format_text("seed %llu, phase %.2f rad", (unsigned long long)seed, phase);
  AirDraw& draw = item.draw;
  draw.seed = seed;
  draw.lead = 529;
  draw.fraction = 1.02;
  draw.amplitude = 18.3;
  draw.paths = {{0.0, std::polar(1.0, phase)}};
  return item;
}

bool judge_no_sfd(Findings& findings, const NoSfdRun& item) {
  const AirRun run = run_air_frame(item.setup, item.draw, true);
  const std::string problem = check_no_sfd(item.setup, run);
  const AirDraw& draw = item.draw;
  const std::string code = draw.code.empty() ? "" : " code " + format_trits(draw.code) + ",";
  const std::string text =
      format_text("%s,%s first chip %lld cycles after RX_START, amplitude %.1f: %s, SFD_OFFSET 0x%02x, %s",
                  item.label.c_str(), code.c_str(), (long long)draw.lead, draw.amplitude, air_events_text(run).c_str(),
                  (run.status >> EU_STATUS_SFD_OFFSET_SHIFT) & 0x3F, air_stamp_text(run).c_str());
  if (problem.empty()) findings.note(text);
  else findings.fail(text + ": " + problem);
  return problem.empty();
}

bool case_no_sfd(const std::vector<NoSfdRun>& items, const std::string& name) {
  Findings findings(name);
  int failed = 0;
  for (const NoSfdRun& item : items) failed += !judge_no_sfd(findings, item);
  findings.note(
      format_text("%d of %zu preambles without an SFD not ended by the SFD timeout", failed, items.size()));
  return findings.pass();
}

// After a detection on noise the frame that follows must be received with
// RX_TS on its path or end without a timestamp. Every detection that does
// not end with RX_DONE must end with the SFD_MISSING verdict.
std::string check_after_noise(const AirRun& run, int& noise_detections) {
  if (!run.problem.empty()) return run.problem;
  if (run.seen & AIR_ERRORS) return format_text("error bits in IRQ_STATUS 0x%04x", run.seen);
  bool on_noise = false;
  bool open = false;  // a detection without its verdict
  bool sfd = false;   // SFD_DETECT since the last detection
  auto verdict = [&](uint32_t word) -> std::string {
    if (!open) return "a verdict without a detection";
    open = false;
    if (!sfd && word != EU_VERDICT_SFD_MISSING)
      return format_text("RELAY_VERDICT 0x%04x without an SFD, expected SFD_MISSING", word);
    if (sfd && (word & EU_VERDICT_SFD_MISSING)) return "SFD_MISSING after an SFD";
    return "";
  };
  for (const AirEvent& event : run.events) {
    bool judged = false;
    if (event.bits & EU_IRQ_DETECT) {
      // a verdict read with a new detection belongs to the one before
      if (open && !(event.bits & EU_IRQ_RELAY_DONE)) return "a detection before the verdict of the last one";
      if (open) {
        const std::string problem = verdict(event.verdict);
        if (!problem.empty()) return problem;
        judged = true;
      }
      on_noise = event_lag(run, event) < 0.0;
      noise_detections += on_noise;
      open = true;
      sfd = false;
    }
    if (event.bits & EU_IRQ_SFD_DETECT) sfd = true;
    if ((event.bits & EU_IRQ_RX_DONE) && on_noise) return "RX_DONE after a detection on noise";
    if ((event.bits & EU_IRQ_RELAY_DONE) && !judged) {
      const std::string problem = verdict(event.verdict);
      if (!problem.empty()) return problem;
    }
  }
  const bool busy = EU_FIELD_GET(run.status, EU_STATUS_RX_STATE) == EU_RX_PREAMBLE;
  if (open && !busy) return "a detection that ended without a verdict";
  if (run.stamped && std::llabs(run.error) > AIR_TS_BOUND)
    return format_text("RX_DONE with RX_TS %lld units off the path", (long long)run.error);
  return "";
}

bool case_noise_detect(const AirSetup& setup, const std::vector<AirDraw>& draws, const std::string& name) {
  Findings findings(name);
  int noise_runs = 0;
  int failed = 0;
  int received = 0;
  for (const AirDraw& draw : draws) {
    const AirRun run = run_air_frame(setup, draw, false);
    int noise_detections = 0;
    const std::string problem = check_after_noise(run, noise_detections);
    noise_runs += noise_detections > 0;
    received += run.stamped && problem.empty();
    std::string paths;
    for (const ChannelPath& path : draw.paths)
      paths += format_text(" %.2f:%.1f dB", path.delay, 20.0 * std::log10(std::abs(path.gain)));
    const std::string text =
        format_text("seed %llu, arm %lld cycles after the set-up, first chip %lld cycles after RX_START, amplitude "
                    "%.2f, paths%s: %s, %s",
                    (unsigned long long)draw.seed, (long long)draw.arm_delay, (long long)draw.lead, draw.amplitude,
                    paths.c_str(), air_events_text(run).c_str(), air_stamp_text(run).c_str());
    if (problem.empty()) findings.note(text);
    else {
      ++failed;
      findings.fail(text + ": " + problem);
    }
  }
  findings.note(format_text("%zu frames, %d with a detection on noise, %d received on the path, %d failed",
                            draws.size(), noise_runs, received, failed));
  return findings.pass();
}

// Frame of the ternary (26, 2) setup: a clean single path of 17 LSB, the
// first chip 408 cycles after RX_START
AirDraw ternary_noise_draw(uint64_t seed, int64_t arm_delay) {
  Random random(seed * 6151 + 7);
  AirDraw draw;
  draw.seed = seed;
  draw.arm_delay = arm_delay;
  draw.lead = 408;
  draw.amplitude = 17.0;
  draw.paths = {{0.0, std::polar(1.0, random.uniform(0.0, 2.0 * M_PI))}};
  return draw;
}

// Target-setting (63, 2) frame through the gain that follows agc_code: the
// direct path at 2.5 to 7 LSB at code 32 and two reflections, each 2 to 12
// samples after the path before it at -1 to -15 dB, the first chip 2,048
// cycles after RX_START
AirDraw agc_rise_draw(uint64_t seed) {
  Random random(seed * 6163 + 11);
  AirDraw draw;
  draw.seed = seed;
  draw.lead = kTarget1LeadCycles;
  draw.amplitude = random.uniform(2.5, 7.0);
  draw.paths = {{0.0, std::polar(1.0, random.uniform(0.0, 2.0 * M_PI))}};
  double delay = 0.0;
  for (int echo = 0; echo < 2; ++echo) {
    delay += random.uniform(2.0, 12.0);
    const double level = std::pow(10.0, -random.uniform(1.0, 15.0) / 20.0);
    draw.paths.push_back({delay, std::polar(level, random.uniform(0.0, 2.0 * M_PI))});
  }
  return draw;
}

constexpr int NO_SFD_DRAWS = 8;
constexpr int NO_SFD_SCAN_DRAWS = 400;
const std::vector<uint64_t> SUM14_SEEDS = {1, 2, 3, 4, 5, 6, 7, 8};

// Draws of no_sfd_ternary_L26 and no_sfd_mixed_L26 by seed and index, grouped
// by the false SFD they have shown. RX_TS is counted from the RMARKER that an
// SFD right after the preamble would give.
using NoSfdPicks = std::vector<std::pair<uint64_t, int>>;
struct NoSfdForm {
  const char* name;
  NoSfdPicks ternary;
  NoSfdPicks mixed;
};
const std::vector<NoSfdForm> NO_SFD_FORMS = {
    // rake hits, RX_TS 2 to 4 symbols early
    {"no_sfd_rake_end_L26",
     {{105, 6}, {129, 6}, {135, 3}, {146, 7}, {173, 4}, {203, 2}, {216, 6}, {225, 3}, {248, 4}, {250, 0}, {276, 4},
      {310, 2}, {321, 7}, {325, 6}, {332, 0}},
     {{3, 72}, {6, 33}, {6, 78}, {7, 199}, {8, 274}}},
    // offset hits with RX_DONE 3 symbols after the preamble's end
    {"no_sfd_offset_end_L26",
     {{18, 3}, {96, 7}, {168, 3}, {171, 4}, {172, 5}, {181, 0}, {242, 7}, {312, 4}, {313, 3}, {321, 2}, {341, 0},
      {362, 7}, {395, 1}, {396, 5}},
     {}},
    // offset hits with RX_DONE 4 to 5 symbols after the end
    {"no_sfd_offset_mid_L26", {}, {{1, 312}, {2, 129}, {4, 49}, {4, 245}, {5, 21}, {5, 114}, {7, 4}, {8, 92}}},
    // offset hits with RX_DONE 8 to 9 symbols after the end
    {"no_sfd_offset_late_L26",
     {},
     {{1, 175}, {1, 351}, {2, 133}, {3, 3}, {4, 139}, {5, 348}, {6, 2}, {7, 152}, {8, 321}, {8, 395}}},
};

// The ADC starts with the receiver, AIR_CHANNEL_LEAD cycles ahead of RX_START.
// The ternary draws that were detected on noise had RX_START a few hundred
// cycles after the set-up, so each draw carries its own arm delay.
const std::vector<std::pair<uint64_t, int64_t>> TERNARY_NOISE_DRAWS = {
    {71867, 471}, {74310, 514}, {73577, 381}, {1, AIR_ARM_DELAY}, {2, AIR_ARM_DELAY}};
const std::vector<uint64_t> AGC_RISE_SEEDS = {1325, 1971, 3475, 3839, 4021, 419, 1, 2};

struct Case {
  const char* name;
  std::function<bool(uint64_t)> run;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  bool sweep = false;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
    else if (!std::strcmp(argv[n], "--sweep")) sweep = true;
    else if (argv[n][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[n]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);

  const CodeBook book(EU_CASES_DIR);
  std::deque<std::string> names;
  std::vector<Case> cases = {
      {"reset_values", case_reset_values},
      {"pready_in_reset", case_pready_in_reset},
      {"first_cycle_access", case_first_cycle_access},
      {"reset_mid_traffic", case_reset_mid_traffic},
      {"random_initial_state", case_random_initial_state},
      {"apb_errors", case_apb_errors},
      {"apb_strobes", case_apb_strobes},
      {"setup_in_reset", case_setup_in_reset},
  };

  // Known-delay loopback at a spread of (L, delta) pairs, or at every legal
  // pair with --sweep.
  std::vector<std::pair<int, int>> pairs = {{15, 1}, {31, 1}, {63, 2}, {127, 2}, {128, 2},
                                            {32, 4}, {64, 3}, {16, 5}, {15, 5}, {100, 1}};
  if (sweep) {
    pairs.clear();
    for (int length = 15; length <= 128; ++length)
      for (int delta_log2 = 1; delta_log2 <= 5; ++delta_log2)
        if (legal_pair(length, delta_log2)) pairs.emplace_back(length, delta_log2);
  }
  struct Loopback {
    std::string name;
    int code_len;
    int delta_log2;
    bool defaults;
    bool high_pnr;
    bool reset_mid_frame;
  };
  std::vector<Loopback> loopbacks;
  for (const auto& pair : pairs)
    loopbacks.push_back({format_text("loopback_L%d_d%d", pair.first, 1 << pair.second), pair.first, pair.second,
                         false, false, false});
  loopbacks.push_back({"loopback_defaults_L31_d2", 31, 1, true, false, false});
  loopbacks.push_back({"loopback_defaults_L127_d4", 127, 2, true, false, false});
  loopbacks.push_back({"loopback_high_pnr_L127_d4", 127, 2, false, true, false});
  loopbacks.push_back({"loopback_reset_mid_frame_L31_d2", 31, 1, false, false, true});
  loopbacks.push_back({"loopback_reset_mid_frame_L127_d4", 127, 2, false, false, true});
  for (const Loopback& loopback : loopbacks) {
    cases.push_back({loopback.name.c_str(), [&book, &loopback](uint64_t case_seed) {
                       const LoopbackResult result =
                           run_loopback(book, loopback.code_len, loopback.delta_log2, case_seed, loopback.defaults,
                                        loopback.high_pnr, loopback.reset_mid_frame);
                       std::fprintf(stderr,
                                    "%s: RX_TS error %lld units (%.0f at the peak tap), first path %.2f peak %u "
                                    "found %u, powers fp %u peak %u noise %u, detections at %s cycles after "
                                    "arrival, SFD %lld cycles after RMARKER, double model %.1f units%s%s\n",
                                    loopback.name.c_str(), (long long)result.error, result.peak_error,
                                    (result.pre_fp & 0xFFFF) / 64.0, (result.pre_fp >> 16) & 0x3FF,
                                    result.pre_fp >> 31, result.fp_power, result.peak_power, result.noise,
                                    offsets_text(result.detect_offsets).c_str(), (long long)result.sfd_offset,
                                    result.double_error, result.pass ? "" : ", ", result.note.c_str());
                       return result.pass;
                     }});
  }

  // RECEIVE ERROR PATHS
  const uint32_t windows[] = {1, 50, 300, 1000, LARGE_WINDOW};
  for (uint32_t window : windows)
    cases.push_back({names.emplace_back(format_text("rx_window_%u", window)).c_str(),
                     [window](uint64_t case_seed) { return case_rx_window(case_seed, window); }});
  cases.push_back({"rx_window_zero", case_rx_window_zero});
  cases.push_back({"rx_window_high_bits", case_rx_window_high_bits});
  cases.push_back({"abort_search", case_abort_search});
  cases.push_back({"rx_start_while_searching", case_rx_start_while_searching});
  cases.push_back({"rx_start_while_tx_busy", case_rx_start_while_tx_busy});

  // T at its reset value and written. A frame's SFD ends 48 symbols after
  // its first chip, so T stays above that.
  using LinkCase = bool (*)(const CodeBook&, const LinkSetup&, uint64_t, const std::string&);
  const int reset_timeout = int(EU_REG_SFD_TIMEOUT_RESET);
  const std::vector<LinkSetup> timeout_setups = {{31, 1, reset_timeout}, {127, 2, 60}, {15, 1, 72}};
  const std::vector<LinkSetup> frame_setups = {{31, 1, reset_timeout}, {127, 2, reset_timeout}};
  const std::vector<std::tuple<const char*, LinkCase, const std::vector<LinkSetup>*>> error_paths = {
      {"sfd_timeout_open", case_sfd_timeout_open, &timeout_setups},
      {"sfd_timeout_closed", case_sfd_timeout_closed, &timeout_setups},
      {"sfd_timeout_window_edge", case_sfd_timeout_window_edge, &timeout_setups},
      {"detect_window_edge", case_detect_window_edge, &frame_setups},
      {"abort_preamble", case_abort_preamble, &frame_setups},
      {"abort_sfd", case_abort_sfd, &frame_setups},
      {"rx_start_busy_frame", case_rx_start_busy_frame, &frame_setups},
  };
  for (const auto& [prefix, run, setups] : error_paths)
    for (const LinkSetup& setup : *setups) {
      std::string text = format_text("%s_L%d_d%d", prefix, setup.code_len, 1 << setup.delta_log2);
      if (setup.sfd_timeout != reset_timeout) text += format_text("_T%d", setup.sfd_timeout);
      const std::string& name = names.emplace_back(text);
      cases.push_back({name.c_str(), [&book, &name, run = run, setup](uint64_t case_seed) {
                         return run(book, setup, case_seed, name);
                       }});
    }

  // RE-ARM WITH A NEW CODE AFTER AN ABORT
  struct Rearm {
    const char* name;
    LinkSetup first;
    std::vector<int64_t> distances;  // cycles between the two start pulses
  };
  static const std::vector<Rearm> rearms = {
      {"rearm_after_abort_L31_d2", {31, 1, reset_timeout}, {110, 125, 205, 305, 405, 605}},
      {"rearm_after_abort_L63_d2", {63, 1, reset_timeout}, {125, 309, 405}},
  };
  for (const Rearm& rearm : rearms)
    cases.push_back({rearm.name, [&book, &rearm](uint64_t case_seed) {
                       return case_rearm_after_abort(book, rearm.first, rearm.distances, case_seed, rearm.name);
                     }});
  // FRAME_CFG after a frame, idle and just before RX_START, and after an abort
  const LinkSetup config_setup{15, 1, reset_timeout};
  cases.push_back({"config_after_abort_L31_d2", [&book, reset_timeout](uint64_t case_seed) {
                     return case_config_after_abort(book, LinkSetup{31, 1, reset_timeout}, case_seed,
                                                    "config_after_abort_L31_d2");
                   }});
  for (const bool before_start : {false, true}) {
    const std::string& name =
        names.emplace_back(before_start ? "config_before_start_L15_d2" : "config_after_frame_L15_d2");
    cases.push_back({name.c_str(), [&book, &name, config_setup, before_start](uint64_t case_seed) {
                       return case_config_after_frame(book, config_setup, case_seed, name, before_start);
                     }});
  }

  // SFD window after a new detection, the timeout case on the open window
  const LinkSetup tail_setup{31, 1, reset_timeout, parse_trits("-0-0++++")};
  const std::vector<std::pair<const char*, LinkCase>> tail_cases = {
      {"sfd_tail_after_frame_L31_d2", case_sfd_tail_after_frame},
      {"sfd_tail_after_timeout_L31_d2", case_sfd_timeout_open},
      {"sfd_tail_after_abort_L31_d2", case_sfd_tail_after_abort},
  };
  for (const auto& [tail_name, run] : tail_cases)
    cases.push_back({tail_name, [&book, tail_setup, tail_name = tail_name, run = run](uint64_t case_seed) {
                       return run(book, tail_setup, case_seed, tail_name);
                     }});

  // SHORT PREAMBLES
  static const std::vector<ShortSetup> short_setups = {
      {31, 2, 16, 8, false}, {31, 2, 16, 8, true},  {31, 3, 16, 8, false}, {31, 3, 16, 8, true},
      {15, 1, 16, 8, false}, {127, 1, 16, 8, false}, {31, 2, 17, 8, false}, {31, 2, 20, 23, false},
      {31, 2, 24, 8, false}, {15, 1, 24, 8, false}, {31, 1, 16, 8, false}, {31, 2, 16, 8, false, 40.0},
      {31, 2, 16, 8, true, 40.0},
  };
  for (const ShortSetup& setup : short_setups) {
    const std::string& name = names.emplace_back(short_name(setup));
    cases.push_back({name.c_str(), [&book, &name, &setup](uint64_t case_seed) {
                       return case_short_preamble(book, setup, case_seed, name);
                     }});
  }
  static const std::vector<ShortFrameSeed> early_frames = {
      {{31, 2, 16, 8, false}, 1.25, 2045},  {{31, 2, 16, 8, false}, 1.50, 7046},
      {{31, 2, 16, 8, false}, 0.75, 9043},  {{31, 2, 16, 8, false}, -0.75, 12037},
      {{31, 2, 16, 8, false}, 1.00, 12044}, {{31, 2, 24, 8, false}, -1.75, 4033},
      {{31, 2, 24, 8, false}, 1.25, 6045},
  };
  cases.push_back({"short_first_path_early_L31_d4", [&book](uint64_t) {
                     return case_short_frames(book, early_frames, "short_first_path_early_L31_d4");
                   }});
  static const std::vector<ShortSetup> scan_setups = {
      {31, 2, 16, 8, false}, {31, 3, 16, 8, false}, {127, 1, 16, 8, false}, {31, 2, 20, 23, false},
      {31, 2, 24, 8, false}};
  if (sweep)
    for (const ShortSetup& setup : scan_setups) {
      const std::string& name = names.emplace_back("short_detect_scan" + short_name(setup).substr(5));
      cases.push_back({name.c_str(), [&book, &name, &setup](uint64_t case_seed) {
                         return case_short_detect_scan(book, setup, case_seed, name);
                       }});
    }

  // PREAMBLES WITHOUT AN SFD
  // m-sequences of x^5 + x^2 + 1, x^6 + x + 1 and x^7 + x + 1, and a random
  // ternary code per draw
  auto no_sfd_setup = [](const Trits& code, int delta_log2, int pre_syms) {
    NoSfdSetup setup;
    setup.air.code = code;
    setup.air.delta_log2 = delta_log2;
    setup.air.pre_syms = pre_syms;
    setup.air.sfd = parse_trits("+++---+-");
    setup.air.send_sfd = false;
    setup.air.sfd_timeout = pre_syms + int(setup.air.sfd.size()) + 8;
    return setup;
  };
  static const std::vector<std::pair<std::string, NoSfdSetup>> no_sfd_setups = {
      {"no_sfd_L31_d2", no_sfd_setup(m_sequence(5, 2), 1, 64)},
      {"no_sfd_L63_d2", no_sfd_setup(m_sequence(6, 1), 1, 64)},
      {"no_sfd_L31_d4", no_sfd_setup(m_sequence(5, 2), 2, 64)},
      {"no_sfd_L127_d2", no_sfd_setup(m_sequence(7, 1), 1, 64)},
      {"no_sfd_ternary_L26", [&] {
         NoSfdSetup setup = no_sfd_setup(Trits(26, 1), 1, 79);
         setup.ternary = true;
         return setup;
       }()},
  };
  for (const auto& [name, setup] : no_sfd_setups)
    cases.push_back({name.c_str(), [&name = name, &setup = setup](uint64_t case_seed) {
                       std::vector<NoSfdRun> items;
                       for (int n = 0; n < NO_SFD_DRAWS; ++n) items.push_back(no_sfd_draw(setup, case_seed, n));
                       return case_no_sfd(items, name);
                     }});

  // Preambles of codes with a large sum: the sum-14 code of 41 symbols, the
  // draws that the present design ends with SFD_DETECT by form, and random
  // codes, lengths and patterns with --sweep
  cases.push_back({"no_sfd_sum14_P41_L26", [](uint64_t) {
                     std::vector<NoSfdRun> items;
                     for (uint64_t draw_seed : SUM14_SEEDS) items.push_back(sum14_draw(draw_seed));
                     return case_no_sfd(items, "no_sfd_sum14_P41_L26");
                   }});
  const NoSfdSetup& ternary_no_sfd = no_sfd_setups.back().second;
  for (const NoSfdForm& form : NO_SFD_FORMS)
    cases.push_back({form.name, [&form, &ternary_no_sfd](uint64_t) {
                       std::vector<NoSfdRun> items;
                       for (const auto& [draw_seed, n] : form.ternary)
                         items.push_back(no_sfd_draw(ternary_no_sfd, draw_seed, n));
                       for (const auto& [draw_seed, n] : form.mixed) items.push_back(no_sfd_mixed_draw(draw_seed, n));
                       return case_no_sfd(items, form.name);
                     }});
  if (sweep)
    cases.push_back({"no_sfd_mixed_L26", [](uint64_t case_seed) {
                       std::vector<NoSfdRun> items;
                       for (int n = 0; n < NO_SFD_SCAN_DRAWS; ++n) items.push_back(no_sfd_mixed_draw(case_seed, n));
                       return case_no_sfd(items, "no_sfd_mixed_L26");
                     }});

  // DETECTIONS ON NOISE
  // The ternary (26, 2) frame at a fixed gain with the loop off, and the
  // (63, 2) frame at the target setting while the AGC raises its code. The
  // seeds are frames that the design has detected on noise.
  static AirSetup ternary_setup;
  ternary_setup.code = parse_trits("+-+---++0---0++---++++----");
  ternary_setup.code_words = {0xd4fe5fdd, 0x000ff55f};  // element 8 in the encoding 10, which reads as 0
  ternary_setup.delta_log2 = 1;
  ternary_setup.pre_syms = 32;
  ternary_setup.sfd = parse_trits("-+--+-0-");
  ternary_setup.sfd_timeout = 32 + 8 + 8;
  static AirSetup agc_setup;
  agc_setup.code = m_sequence(6, 1);
  agc_setup.delta_log2 = 1;
  agc_setup.pre_syms = 64;
  agc_setup.sfd = parse_trits("--+-++--");
  agc_setup.sfd_timeout = 64 + 8 + 16;
  agc_setup.noise_sigma = 1.25;
  agc_setup.gain_follows = true;
  agc_setup.target = true;
  static std::vector<AirDraw> ternary_draws;
  for (const auto& [draw_seed, arm_delay] : TERNARY_NOISE_DRAWS)
    ternary_draws.push_back(ternary_noise_draw(draw_seed, arm_delay));
  static std::vector<AirDraw> agc_draws;
  for (uint64_t draw_seed : AGC_RISE_SEEDS) agc_draws.push_back(agc_rise_draw(draw_seed));
  cases.push_back({"noise_detect_ternary_L26", [](uint64_t) {
                     return case_noise_detect(ternary_setup, ternary_draws, "noise_detect_ternary_L26");
                   }});
  cases.push_back({"noise_detect_agc_rise_L63",
                   [](uint64_t) { return case_noise_detect(agc_setup, agc_draws, "noise_detect_agc_rise_L63"); }});

  int failures = 0;
  int ran = 0;
  for (const auto& entry : cases) {
    if (!only.empty() && only != entry.name) continue;
    ++ran;
    bool good = false;
    try {
      good = entry.run(seed);
      std::fflush(stderr);
    } catch (const std::exception& error) {
      std::fprintf(stderr, "%s: %s\n", entry.name, error.what());
    }
    std::printf("%s top.%s seed=%llu\n", good ? "PASS" : "FAIL", entry.name,
                static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    failures += !good;
  }
  if (ran == 0) {
    std::printf("FAIL top: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}

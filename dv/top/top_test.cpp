#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "eu_double_model.h"
#include "eu_frame.h"
#include "eu_regs.h"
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
  return good && bench.healthy();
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
  return good && bench.healthy();
}

bool case_first_cycle_access(uint64_t seed) {
  TopBench bench(seed, false, WATCHDOG_CYCLES);
  bench.reset(RESET_CYCLES);

  // The read's setup phase is the first cycle with rst_n high.
  bool good = bench.apb().expect_read(EU_REG_ID, EU_BLOCK_ID, 0xFFFFFFFF, "first cycle");

  bench.reset(RESET_CYCLES);
  good &= bench.apb().expect_write(EU_REG_IRQ_ENABLE, IRQ_ENABLE_MASK, false, "first cycle");
  good &= bench.apb().expect_read(EU_REG_IRQ_ENABLE, IRQ_ENABLE_MASK, 0xFFFFFFFF, "first cycle");
  return good && bench.healthy();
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
  return good && bench.healthy();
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
    good &= bench.healthy();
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
// cycle. A TIMER_LO read gives the counter of its access cycle.
int64_t counter_origin(TopBench& bench, bool& good) {
  const uint32_t counter = read_word(bench, EU_REG_TIMER_LO, good);
  const int64_t access_cycle = int64_t(bench.cycle()) - 1;
  return access_cycle - int64_t(counter / 256);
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

  // The tail starts 24 taps after the reference path at N - D0, clear of the
  // back-search window, and the threshold is the largest multiple. The
  // sidelobe guard and bound keep their reset values.
  auto configure_rx = [&]() {
    configure_frame(rx, code_len, delta_log2, code, sfd, good);
    good &= !rx.apb().write(EU_REG_RX_ANT_DLY, rx_ant).slverr;
    const int tail_log2 = n_samples >= 124 ? 5 : 4;
    good &= !rx.apb()
                 .write(EU_REG_FP_PRE_TAIL, EU_FIELD_SET(EU_FP_PRE_TAIL_START, (n_samples - 48 + 24) % n_samples) |
                                                EU_FIELD_SET(EU_FP_PRE_TAIL_LOG2, tail_log2))
                 .slverr;
    good &= !rx.apb()
                 .write(EU_REG_FP_PRE_CFG, (EU_REG_FP_PRE_CFG_RESET & ~EU_FP_PRE_CFG_THRESH_MULT_MASK) |
                                               EU_FIELD_SET(EU_FP_PRE_CFG_THRESH_MULT, 0xFF))
                 .slverr;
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
  if (!(rx_status & EU_IRQ_CIR_DONE) || (rx_status & ~uint32_t(EU_IRQ_CIR_DONE | EU_IRQ_RX_DONE |
                                                             EU_IRQ_DETECT | EU_IRQ_SFD_DETECT)))
    fail(format_text("IRQ_STATUS 0x%03x after the frame", rx_status));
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
                               EU_REG_LOOP_BASE, EU_REG_STS_BASE, EU_REG_RELAY_BASE, EU_REG_ROUND_BASE,
                               EU_REG_KEY_BASE, EU_REG_FIFO_BASE, EU_STS_TAP_WINDOW_BASE, 0xBFFC};
  for (uint16_t address : erroring) {
    const ApbResult read = apb.read(address);
    if (!read.slverr || read.data != 0) {
      std::fprintf(stderr, "read 0x%04x: PSLVERR %d data 0x%08x\n", address, int(read.slverr), read.data);
      good = false;
    }
    good &= apb.expect_write(address, 0xFFFFFFFF, true, "erroring address");
  }
  good &= apb.expect_write(EU_REG_KEY_BASE, 0x1, true, "key range, secure", 0xF, 0);
  good &= apb.expect_write(EU_REG_KEY_BASE, 0x1, true, "key range, non-secure", 0xF, 2);

  // an errored write changes nothing
  good &= apb.expect_write(EU_REG_FRAME_CFG + 1, 0x0000047F, true, "FRAME_CFG unaligned");
  good &= apb.expect_read(EU_REG_FRAME_CFG, EU_REG_FRAME_CFG_RESET, 0xFFFFFFFF, "FRAME_CFG after errors");
  good &= apb.expect_read(EU_REG_ID, EU_BLOCK_ID, 0xFFFFFFFF, "ID after write");

  // CTRL reads as zero without an error
  good &= apb.expect_read(EU_REG_CTRL, 0, 0xFFFFFFFF, "CTRL");
  return good && bench.healthy();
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
  return good && bench.healthy();
}

// The setup phase falls in the last reset cycle and the access phase in the
// first cycle after it.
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
  bench.eval();
  if (!top.pready || top.pslverr || top.prdata != EU_BLOCK_ID) {
    std::fprintf(stderr, "access after setup in reset: pready %d pslverr %d prdata 0x%08x\n", top.pready,
                 top.pslverr, top.prdata);
    good = false;
  }
  bench.tick();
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
  return good && bench.healthy();
}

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

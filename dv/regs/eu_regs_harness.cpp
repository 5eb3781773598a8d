#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Veu_regs_tb.h"
#include "verilated.h"

#include "eu_regs.h"

namespace {

// DOCUMENTED REGISTER MAP
enum class Access { RO, RW, WO, W1C, TIMER };

struct RegSpec {
  const char* name;
  uint32_t addr;
  Access access;
  uint32_t reset;
  uint32_t writable;
};

const std::vector<RegSpec> kRegs = {
    {"ID", 0x0000, Access::RO, 0x45550100, 0},
    {"CTRL", 0x0004, Access::WO, 0, 0x0000001F},
    {"STATUS", 0x0008, Access::RO, 0, 0},
    {"IRQ_STATUS", 0x000C, Access::W1C, 0, 0x00007FFF},
    {"IRQ_ENABLE", 0x0010, Access::RW, 0, 0x00007FFF},
    {"STICKY", 0x0014, Access::W1C, 0, 0x0000001F},
    {"FRAME_CFG", 0x0100, Access::RW, 0x0008021F, 0x007F07FF},
    {"PRE_LEN", 0x0104, Access::RW, 0x00000040, 0x00001FFF},
    {"RX_WINDOW", 0x0108, Access::RW, 0, 0xFFFFFFFF},
    {"SFD_TIMEOUT", 0x010C, Access::RW, 0x00000060, 0x00001FFF},
    {"FRONT_CFG", 0x0110, Access::RW, 0x20100618, 0x3FFF0F1F},
    {"DRIFT", 0x0114, Access::RW, 0, 0x00FFFFFF},
    {"NCO_FREQ", 0x0118, Access::RW, 0, 0x00FFFFFF},
    {"ACQ_CFG0", 0x0120, Access::RW, 0x08032C03, 0x0F0FFF07},
    {"ACQ_CFG1", 0x0124, Access::RW, 0x00100402, 0x003F1F1F},
    {"PCIR_CFG", 0x0128, Access::RW, 0x00000008, 0x000000FF},
    {"SFD_CFG", 0x012C, Access::RW, 0x00018080, 0x0001FFFF},
    {"FP_PRE_CFG", 0x0130, Access::RW, 0x002024FF, 0x03FFFFFF},
    {"FP_PRE_TAIL", 0x0134, Access::RW, 0x00050040, 0x000F03FF},
    {"TX_TIME_LO", 0x0140, Access::RW, 0, 0xFFFFFFFF},
    {"TX_TIME_HI", 0x0144, Access::RW, 0, 0x000000FF},
    {"TX_ANT_DLY", 0x0148, Access::RW, 0, 0x0000FFFF},
    {"RX_ANT_DLY", 0x014C, Access::RW, 0, 0x0000FFFF},
    {"TX_LEAD", 0x0150, Access::RW, 0x00000040, 0x0000FFFF},
    {"TIMER_LO", 0x0154, Access::TIMER, 0, 0xFFFFFFFF},
    {"TIMER_HI", 0x0158, Access::TIMER, 0, 0x000000FF},
    {"RX_TS_LO", 0x0180, Access::RO, 0, 0},
    {"RX_TS_HI", 0x0184, Access::RO, 0, 0},
    {"TX_TS_LO", 0x0188, Access::RO, 0, 0},
    {"TX_TS_HI", 0x018C, Access::RO, 0, 0},
    {"PRE_FP", 0x0190, Access::RO, 0, 0},
    {"PRE_FP_POWER", 0x0194, Access::RO, 0, 0},
    {"PRE_PEAK_POWER", 0x0198, Access::RO, 0, 0},
    {"PRE_NOISE", 0x019C, Access::RO, 0, 0},
    {"ACQ_STATUS", 0x01A0, Access::RO, 0, 0},
    {"FRONT_STATUS", 0x01A4, Access::RO, 0, 0},
    {"ACQ_EARLY", 0x01A8, Access::RO, 0, 0},
    {"CODE0", 0x0200, Access::RW, 0, 0xFFFFFFFF},
    {"CODE1", 0x0204, Access::RW, 0, 0xFFFFFFFF},
    {"CODE2", 0x0208, Access::RW, 0, 0xFFFFFFFF},
    {"CODE3", 0x020C, Access::RW, 0, 0xFFFFFFFF},
    {"CODE4", 0x0210, Access::RW, 0, 0xFFFFFFFF},
    {"CODE5", 0x0214, Access::RW, 0, 0xFFFFFFFF},
    {"CODE6", 0x0218, Access::RW, 0, 0xFFFFFFFF},
    {"CODE7", 0x021C, Access::RW, 0, 0xFFFFFFFF},
    {"SFD_PATTERN0", 0x0220, Access::RW, 0, 0xFFFFFFFF},
    {"SFD_PATTERN1", 0x0224, Access::RW, 0, 0xFFFFFFFF},
    {"SFD_PATTERN2", 0x0228, Access::RW, 0, 0xFFFFFFFF},
    {"SFD_PATTERN3", 0x022C, Access::RW, 0, 0xFFFFFFFF},
};

bool lockable(uint32_t addr) {
  return (addr >= 0x0100 && addr <= 0x0150) || (addr >= 0x0200 && addr <= 0x022C);
}

const RegSpec* find_reg(uint32_t addr) {
  for (const RegSpec& r : kRegs) {
    if (r.addr == addr) return &r;
  }
  return nullptr;
}

// Unit ranges in the order of the testbench's range ports
struct UnitRange {
  const char* name;
  uint32_t first;
  uint32_t last;
};
const UnitRange kUnitRanges[] = {
    {"loop", 0x0300, 0x033F}, {"STS", 0x0340, 0x037F},   {"relay", 0x0380, 0x03FF},
    {"key", 0x0500, 0x05FF},  {"round", 0x0400, 0x04FF}, {"FIFO", 0x0600, 0x06FF},
};
constexpr uint32_t kAllRanges = 0x3F;

// Reserved ranges as documented: first and last byte address
const std::vector<std::pair<uint32_t, uint32_t>> kReserved = {
    {0x0300, 0x033F}, {0x0340, 0x037F}, {0x0380, 0x03FF}, {0x0400, 0x04FF},
    {0x0500, 0x05FF}, {0x0600, 0x06FF}, {0xA000, 0xBFFF},
};

// Unit status bit positions of the packed event structs
constexpr int kEvtPllLoss = 0;
constexpr int kEvtSampleGap = 1;
constexpr int kEvtSfdTimeout = 2;
constexpr int kEvtRxTimeout = 3;
constexpr int kEvtRxDone = 4;
constexpr int kEvtSfdDetect = 5;
constexpr int kEvtDetect = 6;
constexpr int kTxEvtLate = 0;
constexpr int kTxEvtDone = 1;

bool pair_legal_ref(unsigned code_len, unsigned delta_log2) {
  return code_len >= 15 && code_len <= 128 && delta_log2 >= 1 && delta_log2 <= 5 &&
         (code_len << delta_log2) <= 512;
}

// SIMULATION
const uint64_t kWatchdogCycles = 5000000;
constexpr int kRegisterWaits = 1;  // wait states of a register or unit-range transfer

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Veu_regs_tb> top;
uint64_t cycle_count = 0;
std::mt19937 rng(1);
int case_errors = 0;

void fail(const char* format, ...) {
  ++case_errors;
  if (case_errors > 8) return;
  va_list args;
  va_start(args, format);
  std::printf("  error @%llu: ", static_cast<unsigned long long>(cycle_count));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

#define EXPECT_EQ(seen, expected, what)                                                \
  do {                                                                                 \
    const uint64_t seen_value = static_cast<uint64_t>(seen);                           \
    const uint64_t expected_value = static_cast<uint64_t>(expected);                   \
    if (seen_value != expected_value)                                                  \
      fail("%s: seen 0x%llx expected 0x%llx", std::string(what).c_str(),              \
           static_cast<unsigned long long>(seen_value),                                \
           static_cast<unsigned long long>(expected_value));                           \
  } while (0)

#define EXPECT(cond, what)                                        \
  do {                                                            \
    if (!(cond)) fail("%s", std::string(what).c_str());           \
  } while (0)

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%04x", value);
  return text;
}

// Tap RAM responder
struct TapModel {
  int latency = 2;
  bool refuse = false;
  bool refuse_without_ack = false;
  bool busy = false;
  int wait = 0;
  uint32_t addr = 0;
  bool acked = false;
  int requests = 0;
  uint64_t request_cycle = 0;  // cycle in which the last request was first seen
  uint64_t answer_cycle = 0;   // cycle that carried its answer
  int32_t ram_i[1024];
  int32_t ram_q[1024];

  void reset() {
    busy = false;
    acked = false;
    top->tap_ack = 0;
    top->tap_err = 0;
  }

  // Runs after each rising edge and drives the answer for the next cycle.
  void after_edge() {
    if (acked) {
      acked = false;
      top->tap_ack = 0;
      top->tap_err = 0;
      top->tap_data_i = 0;
      top->tap_data_q = 0;
      if (top->tap_req) fail("tap req still high after ack");
      return;
    }
    if (!top->tap_req) {
      if (busy) fail("tap req dropped before ack");
      busy = false;
      return;
    }
    if (!busy) {
      busy = true;
      wait = latency;
      addr = top->tap_addr;
      request_cycle = cycle_count;
      ++requests;
    } else if (top->tap_addr != addr) {
      fail("tap addr changed while req held");
    }
    if (wait > 0) {
      --wait;
      return;
    }
    busy = false;
    acked = true;
    answer_cycle = cycle_count;
    top->tap_ack = !(refuse && refuse_without_ack);
    top->tap_err = refuse;
    top->tap_data_i = static_cast<uint32_t>(ram_i[addr]) & 0x0FFFFFFF;
    top->tap_data_q = static_cast<uint32_t>(ram_q[addr]) & 0x0FFFFFFF;
  }
};

TapModel tap;

// Command pulse monitor
struct Pulse {
  uint64_t cycle;
  uint32_t sym_samples;
  unsigned code_len;
  unsigned delta_log2;
  uint64_t timer_value;
};

struct Monitor {
  std::vector<Pulse> rx_start, tx_start, abort, zeroize, timer_load;
  bool last[5] = {};

  void clear() {
    rx_start.clear();
    tx_start.clear();
    abort.clear();
    zeroize.clear();
    timer_load.clear();
  }

  void sample() {
    const bool now[5] = {top->rx_start != 0, top->tx_start != 0, top->abort_pulse != 0,
                         top->zeroize != 0, top->timer_load != 0};
    std::vector<Pulse>* lists[5] = {&rx_start, &tx_start, &abort, &zeroize, &timer_load};
    for (int k = 0; k < 5; ++k) {
      if (now[k] && last[k]) fail("command pulse %d longer than one cycle", k);
      if (now[k]) {
        lists[k]->push_back(Pulse{cycle_count, top->sym_samples, top->code_len,
                                  top->delta_log2, top->timer_value});
      }
      last[k] = now[k];
    }
  }
};

Monitor monitor;

void settle() { top->eval(); }

// pready only in an access phase, pslverr only with pready, prdata zero
// without it
void check_response() {
  if (top->pready && !(top->rst_n && top->psel && top->penable)) fail("pready outside an access phase");
  if (top->pslverr && !top->pready) fail("pslverr without pready");
  if (top->prdata && !top->pready) fail("prdata 0x%08x without pready", top->prdata);
}

void step() {
  settle();
  check_response();
  if (top->rst_n) monitor.sample();
  top->clk = 1;
  top->eval();
  top->clk = 0;
  top->eval();
  ++cycle_count;
  if (!top->rst_n) {
    tap.reset();
  } else {
    tap.after_edge();
  }
  if (cycle_count > kWatchdogCycles) {
    std::printf("FAIL watchdog: simulation ran past %llu cycles\n",
                static_cast<unsigned long long>(kWatchdogCycles));
    std::exit(1);
  }
}

void idle_cycles(int n) {
  for (int k = 0; k < n; ++k) step();
}

void quiet_inputs() {
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->paddr = 0;
  top->pwdata = 0;
  top->pstrb = 0;
  top->pprot = 0;
  top->rx_state = 0;
  top->rx_evt = 0;
  top->tx_evt = 0;
  top->coarse_freq = 0;
  top->early_chips = 0;
  top->agc_code = 0;
  top->cir_busy = 0;
  top->cir_done = 0;
  top->acc_sat = 0;
  top->tap_sat = 0;
  top->tx_busy = 0;
  top->pll_locked = 0;
  top->pre_fp_valid = 0;
  top->pre_fp_found = 0;
  top->pre_fp_first_path = 0;
  top->pre_fp_peak_idx = 0;
  top->pre_fp_peak_power = 0;
  top->pre_fp_fp_power = 0;
  top->pre_fp_noise = 0;
  top->counter = 0;
  top->rx_ts_valid = 0;
  top->rx_ts = 0;
  top->tx_ts_valid = 0;
  top->tx_ts = 0;
  top->tap_ack = 0;
  top->tap_err = 0;
  top->tap_data_i = 0;
  top->tap_data_q = 0;
  top->range_err = kAllRanges;
  top->range_rdata = 0;
}

void reset_block(int cycles = 4) {
  quiet_inputs();
  top->rst_n = 0;
  for (int k = 0; k < cycles; ++k) {
    settle();
    if (top->pready) fail("pready high in reset");
    step();
  }
  top->rst_n = 1;
  monitor.clear();
}

// APB4 master
struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  int waits = 0;
  uint64_t setup_cycle = 0;
  uint64_t done_cycle = 0;  // cycle with pready high
};

// Called at the start of every cycle of a transfer with its index (0 for the
// setup cycle, 1 for the first access cycle and so on), and with -1 in the
// cycle after it.
using Hook = std::function<void(int)>;

ApbResult apb(bool write, uint32_t addr, uint32_t wdata, uint8_t strb, const Hook& hook) {
  ApbResult result;
  top->psel = 1;
  top->penable = 0;
  top->pwrite = write;
  top->paddr = addr;
  top->pwdata = write ? wdata : 0;
  top->pstrb = write ? strb : 0;
  top->pprot = static_cast<uint8_t>(rng() & 7);
  result.setup_cycle = cycle_count;
  if (hook) hook(0);
  settle();
  if (top->pready) fail("pready in the setup cycle of %s", hex(addr).c_str());
  step();
  top->penable = 1;
  for (int index = 1;; ++index) {
    if (hook) hook(index);
    settle();
    if (top->pready) {
      result.data = top->prdata;
      result.error = top->pslverr;
      result.done_cycle = cycle_count;
      step();
      break;
    }
    ++result.waits;
    step();
    if (result.waits > 2000) {
      fail("transfer to %s never completed", hex(addr).c_str());
      break;
    }
  }
  if (result.waits < kRegisterWaits) fail("%s completed after %d wait states", hex(addr).c_str(), result.waits);
  if (hook) hook(-1);
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->pstrb = 0;
  return result;
}

// Drives an input in exactly one cycle of a transfer, given by its index.
Hook in_cycle(int index, const std::function<void(bool)>& drive) {
  return [index, drive](int now) { drive(now == index); };
}

ApbResult apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, const Hook& hook = nullptr) {
  return apb(true, addr, data, strb, hook);
}

ApbResult apb_read(uint32_t addr, const Hook& hook = nullptr) {
  return apb(false, addr, 0, 0, hook);
}

void write_ok(uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
  ApbResult r = apb_write(addr, data, strb);
  if (r.error) fail("write to %s got PSLVERR", hex(addr).c_str());
  if (r.waits > kRegisterWaits) fail("write to %s took %d wait states", hex(addr).c_str(), r.waits);
}

uint32_t read_ok(uint32_t addr) {
  ApbResult r = apb_read(addr);
  if (r.error) fail("read of %s got PSLVERR", hex(addr).c_str());
  if (r.waits > kRegisterWaits) fail("read of %s took %d wait states", hex(addr).c_str(), r.waits);
  return r.data;
}

void expect_error(bool write, uint32_t addr, uint32_t data = 0xFFFFFFFF) {
  ApbResult r = apb(write, addr, data, 0xF, nullptr);
  if (!r.error) fail("%s of %s did not get PSLVERR", write ? "write" : "read", hex(addr).c_str());
  if (r.data != 0) fail("errored access to %s returned data", hex(addr).c_str());
}

// Pulse one event input for exactly one cycle.
void pulse_input(const std::function<void(bool)>& drive) {
  drive(true);
  step();
  drive(false);
}

void clear_all_status() {
  write_ok(EU_REG_IRQ_STATUS, 0xFFFFFFFF);
  write_ok(EU_REG_STICKY, 0xFFFFFFFF);
}

// Every documented register reads its reset value.
void check_all_reset_values(const char* when) {
  for (const RegSpec& r : kRegs) {
    const uint32_t seen = read_ok(r.addr);
    EXPECT_EQ(seen, r.reset, std::string(when) + " reset value of " + r.name);
  }
}

// CASES
void case_header() {
  struct Constant {
    const char* name;
    uint32_t header;
    uint32_t documented;
  };
  const Constant constants[] = {
      {"EU_BLOCK_ID", EU_BLOCK_ID, 0x45550100},
      {"EU_REG_ID", EU_REG_ID, 0x0000},
      {"EU_REG_CTRL", EU_REG_CTRL, 0x0004},
      {"EU_REG_STATUS", EU_REG_STATUS, 0x0008},
      {"EU_REG_IRQ_STATUS", EU_REG_IRQ_STATUS, 0x000C},
      {"EU_REG_IRQ_ENABLE", EU_REG_IRQ_ENABLE, 0x0010},
      {"EU_REG_STICKY", EU_REG_STICKY, 0x0014},
      {"EU_REG_FRAME_CFG", EU_REG_FRAME_CFG, 0x0100},
      {"EU_REG_PRE_LEN", EU_REG_PRE_LEN, 0x0104},
      {"EU_REG_RX_WINDOW", EU_REG_RX_WINDOW, 0x0108},
      {"EU_REG_SFD_TIMEOUT", EU_REG_SFD_TIMEOUT, 0x010C},
      {"EU_REG_FRONT_CFG", EU_REG_FRONT_CFG, 0x0110},
      {"EU_REG_DRIFT", EU_REG_DRIFT, 0x0114},
      {"EU_REG_NCO_FREQ", EU_REG_NCO_FREQ, 0x0118},
      {"EU_REG_ACQ_CFG0", EU_REG_ACQ_CFG0, 0x0120},
      {"EU_REG_ACQ_CFG1", EU_REG_ACQ_CFG1, 0x0124},
      {"EU_REG_PCIR_CFG", EU_REG_PCIR_CFG, 0x0128},
      {"EU_REG_SFD_CFG", EU_REG_SFD_CFG, 0x012C},
      {"EU_REG_FP_PRE_CFG", EU_REG_FP_PRE_CFG, 0x0130},
      {"EU_REG_FP_PRE_TAIL", EU_REG_FP_PRE_TAIL, 0x0134},
      {"EU_REG_TX_TIME_LO", EU_REG_TX_TIME_LO, 0x0140},
      {"EU_REG_TX_TIME_HI", EU_REG_TX_TIME_HI, 0x0144},
      {"EU_REG_TX_ANT_DLY", EU_REG_TX_ANT_DLY, 0x0148},
      {"EU_REG_RX_ANT_DLY", EU_REG_RX_ANT_DLY, 0x014C},
      {"EU_REG_TX_LEAD", EU_REG_TX_LEAD, 0x0150},
      {"EU_REG_TIMER_LO", EU_REG_TIMER_LO, 0x0154},
      {"EU_REG_TIMER_HI", EU_REG_TIMER_HI, 0x0158},
      {"EU_REG_RX_TS_LO", EU_REG_RX_TS_LO, 0x0180},
      {"EU_REG_RX_TS_HI", EU_REG_RX_TS_HI, 0x0184},
      {"EU_REG_TX_TS_LO", EU_REG_TX_TS_LO, 0x0188},
      {"EU_REG_TX_TS_HI", EU_REG_TX_TS_HI, 0x018C},
      {"EU_REG_PRE_FP", EU_REG_PRE_FP, 0x0190},
      {"EU_REG_PRE_FP_POWER", EU_REG_PRE_FP_POWER, 0x0194},
      {"EU_REG_PRE_PEAK_POWER", EU_REG_PRE_PEAK_POWER, 0x0198},
      {"EU_REG_PRE_NOISE", EU_REG_PRE_NOISE, 0x019C},
      {"EU_REG_ACQ_STATUS", EU_REG_ACQ_STATUS, 0x01A0},
      {"EU_REG_FRONT_STATUS", EU_REG_FRONT_STATUS, 0x01A4},
      {"EU_REG_ACQ_EARLY", EU_REG_ACQ_EARLY, 0x01A8},
      {"EU_REG_CODE_BASE", EU_REG_CODE_BASE, 0x0200},
      {"EU_REG_SFD_PATTERN_BASE", EU_REG_SFD_PATTERN_BASE, 0x0220},
      {"EU_REG_CODE(7)", EU_REG_CODE(7), 0x021C},
      {"EU_REG_SFD_PATTERN(3)", EU_REG_SFD_PATTERN(3), 0x022C},
      {"EU_CODE_WORDS", EU_CODE_WORDS, 8},
      {"EU_SFD_PATTERN_WORDS", EU_SFD_PATTERN_WORDS, 4},
      {"EU_TRIT_SHIFT(17)", EU_TRIT_SHIFT(17), 2},
      {"EU_TAP_WINDOW_BASE", EU_TAP_WINDOW_BASE, 0x8000},
      {"EU_TAP_WINDOW_END", EU_TAP_WINDOW_END, 0x9FFF},
      {"EU_TAP_Q(5)", EU_TAP_Q(5), 0x802C},
      {"EU_REG_LOOP_BASE", EU_REG_LOOP_BASE, 0x0300},
      {"EU_REG_STS_BASE", EU_REG_STS_BASE, 0x0340},
      {"EU_REG_RELAY_BASE", EU_REG_RELAY_BASE, 0x0380},
      {"EU_REG_ROUND_BASE", EU_REG_ROUND_BASE, 0x0400},
      {"EU_REG_KEY_BASE", EU_REG_KEY_BASE, 0x0500},
      {"EU_REG_FIFO_BASE", EU_REG_FIFO_BASE, 0x0600},
      {"EU_STS_TAP_WINDOW_BASE", EU_STS_TAP_WINDOW_BASE, 0xA000},
      {"EU_REG_IRQ_STATUS_RESET", EU_REG_IRQ_STATUS_RESET, 0},
      {"EU_REG_IRQ_ENABLE_RESET", EU_REG_IRQ_ENABLE_RESET, 0},
      {"EU_REG_STICKY_RESET", EU_REG_STICKY_RESET, 0},
      {"EU_REG_FRAME_CFG_RESET", EU_REG_FRAME_CFG_RESET, 0x0008021F},
      {"EU_REG_PRE_LEN_RESET", EU_REG_PRE_LEN_RESET, 0x00000040},
      {"EU_REG_RX_WINDOW_RESET", EU_REG_RX_WINDOW_RESET, 0},
      {"EU_REG_SFD_TIMEOUT_RESET", EU_REG_SFD_TIMEOUT_RESET, 0x00000060},
      {"EU_REG_FRONT_CFG_RESET", EU_REG_FRONT_CFG_RESET, 0x20100618},
      {"EU_REG_DRIFT_RESET", EU_REG_DRIFT_RESET, 0},
      {"EU_REG_NCO_FREQ_RESET", EU_REG_NCO_FREQ_RESET, 0},
      {"EU_REG_ACQ_CFG0_RESET", EU_REG_ACQ_CFG0_RESET, 0x08032C03},
      {"EU_REG_ACQ_CFG1_RESET", EU_REG_ACQ_CFG1_RESET, 0x00100402},
      {"EU_REG_PCIR_CFG_RESET", EU_REG_PCIR_CFG_RESET, 0x00000008},
      {"EU_REG_SFD_CFG_RESET", EU_REG_SFD_CFG_RESET, 0x00018080},
      {"EU_REG_FP_PRE_CFG_RESET", EU_REG_FP_PRE_CFG_RESET, 0x002024FF},
      {"EU_REG_FP_PRE_TAIL_RESET", EU_REG_FP_PRE_TAIL_RESET, 0x00050040},
      {"EU_REG_TX_TIME_LO_RESET", EU_REG_TX_TIME_LO_RESET, 0},
      {"EU_REG_TX_TIME_HI_RESET", EU_REG_TX_TIME_HI_RESET, 0},
      {"EU_REG_TX_ANT_DLY_RESET", EU_REG_TX_ANT_DLY_RESET, 0},
      {"EU_REG_RX_ANT_DLY_RESET", EU_REG_RX_ANT_DLY_RESET, 0},
      {"EU_REG_TX_LEAD_RESET", EU_REG_TX_LEAD_RESET, 0x00000040},
      {"EU_REG_TIMER_HI_RESET", EU_REG_TIMER_HI_RESET, 0},
      {"EU_REG_RESULT_RESET", EU_REG_RESULT_RESET, 0},
      {"EU_REG_TABLE_RESET", EU_REG_TABLE_RESET, 0},
      {"EU_CTRL_RX_START", EU_CTRL_RX_START, 1u << 0},
      {"EU_CTRL_TX_START", EU_CTRL_TX_START, 1u << 1},
      {"EU_CTRL_ABORT", EU_CTRL_ABORT, 1u << 2},
      {"EU_CTRL_ZEROIZE", EU_CTRL_ZEROIZE, 1u << 3},
      {"EU_CTRL_TIMER_LOAD", EU_CTRL_TIMER_LOAD, 1u << 4},
      {"EU_STATUS_RX_BUSY", EU_STATUS_RX_BUSY, 1u << 0},
      {"EU_STATUS_TX_BUSY", EU_STATUS_TX_BUSY, 1u << 1},
      {"EU_STATUS_CIR_BUSY", EU_STATUS_CIR_BUSY, 1u << 2},
      {"EU_STATUS_PLL_LOCKED", EU_STATUS_PLL_LOCKED, 1u << 3},
      {"EU_STATUS_LOCKED", EU_STATUS_LOCKED, 1u << 4},
      {"EU_STATUS_RX_STATE_SHIFT", EU_STATUS_RX_STATE_SHIFT, 8},
      {"EU_STATUS_RX_STATE_MASK", EU_STATUS_RX_STATE_MASK, 0x700},
      {"EU_RX_CIR", EU_RX_CIR, 5},
      {"EU_IRQ_RX_DONE", EU_IRQ_RX_DONE, 1u << 0},
      {"EU_IRQ_RX_TIMEOUT", EU_IRQ_RX_TIMEOUT, 1u << 1},
      {"EU_IRQ_SFD_TIMEOUT", EU_IRQ_SFD_TIMEOUT, 1u << 2},
      {"EU_IRQ_SAMPLE_GAP", EU_IRQ_SAMPLE_GAP, 1u << 3},
      {"EU_IRQ_PLL_LOSS", EU_IRQ_PLL_LOSS, 1u << 4},
      {"EU_IRQ_TX_DONE", EU_IRQ_TX_DONE, 1u << 5},
      {"EU_IRQ_TX_LATE", EU_IRQ_TX_LATE, 1u << 6},
      {"EU_IRQ_ARM_ERROR", EU_IRQ_ARM_ERROR, 1u << 7},
      {"EU_IRQ_CIR_DONE", EU_IRQ_CIR_DONE, 1u << 8},
      {"EU_IRQ_SATURATION", EU_IRQ_SATURATION, 1u << 9},
      {"EU_IRQ_DETECT", EU_IRQ_DETECT, 1u << 10},
      {"EU_IRQ_SFD_DETECT", EU_IRQ_SFD_DETECT, 1u << 11},
      {"EU_STICKY_ACC_SAT", EU_STICKY_ACC_SAT, 1u << 0},
      {"EU_STICKY_TAP_SAT", EU_STICKY_TAP_SAT, 1u << 1},
      {"EU_FRAME_CFG_CODE_LEN_SHIFT", EU_FRAME_CFG_CODE_LEN_SHIFT, 0},
      {"EU_FRAME_CFG_DELTA_LOG2_SHIFT", EU_FRAME_CFG_DELTA_LOG2_SHIFT, 8},
      {"EU_FRAME_CFG_SFD_LEN_SHIFT", EU_FRAME_CFG_SFD_LEN_SHIFT, 16},
      {"EU_FRONT_CFG_AGC_ENABLE_SHIFT", EU_FRONT_CFG_AGC_ENABLE_SHIFT, 4},
      {"EU_FRONT_CFG_AGC_INIT_SHIFT", EU_FRONT_CFG_AGC_INIT_SHIFT, 24},
      {"EU_ACQ_CFG0_THRESH_MULT_SHIFT", EU_ACQ_CFG0_THRESH_MULT_SHIFT, 8},
      {"EU_ACQ_CFG1_FP_GUARD_SHIFT", EU_ACQ_CFG1_FP_GUARD_SHIFT, 16},
      {"EU_FP_PRE_CFG_BOUND_SHIFT", EU_FP_PRE_CFG_BOUND_SHIFT, 16},
      {"EU_FP_PRE_TAIL_LOG2_SHIFT", EU_FP_PRE_TAIL_LOG2_SHIFT, 16},
      {"EU_PRE_FP_PEAK_SHIFT", EU_PRE_FP_PEAK_SHIFT, 16},
      {"EU_PRE_FP_FOUND_SHIFT", EU_PRE_FP_FOUND_SHIFT, 31},
      {"EU_POWER_REG_SHIFT", EU_POWER_REG_SHIFT, 25},
      {"EU_TRIT_NEG", EU_TRIT_NEG, 3},
      {"EU_RECORD_WORDS", EU_RECORD_WORDS, 8},
  };
  for (const Constant& c : constants) EXPECT_EQ(c.header, c.documented, c.name);

  // The register table of the header and the documented masks agree
  struct Mask {
    const char* name;
    uint32_t header;
    uint32_t reg;
  };
  const Mask masks[] = {
      {"FRAME_CFG", EU_FRAME_CFG_CODE_LEN_MASK | EU_FRAME_CFG_DELTA_LOG2_MASK |
                        EU_FRAME_CFG_SFD_LEN_MASK, EU_REG_FRAME_CFG},
      {"PRE_LEN", EU_PRE_LEN_PRE_SYMS_MASK, EU_REG_PRE_LEN},
      {"SFD_TIMEOUT", EU_SFD_TIMEOUT_SYMS_MASK, EU_REG_SFD_TIMEOUT},
      {"FRONT_CFG", EU_FRONT_CFG_DC_SHIFT_MASK | EU_FRONT_CFG_AGC_ENABLE_MASK |
                        EU_FRONT_CFG_AGC_WINDOW_LOG2_MASK | EU_FRONT_CFG_AGC_TARGET_MASK |
                        EU_FRONT_CFG_AGC_INIT_MASK, EU_REG_FRONT_CFG},
      {"DRIFT", EU_DRIFT_MASK, EU_REG_DRIFT},
      {"NCO_FREQ", EU_NCO_FREQ_MASK, EU_REG_NCO_FREQ},
      {"ACQ_CFG0", EU_ACQ_CFG0_CHIP_SHIFT_MASK | EU_ACQ_CFG0_THRESH_MULT_MASK |
                       EU_ACQ_CFG0_CONFIRM_SYMS_MASK | EU_ACQ_CFG0_CFO_PAIRS_MASK, EU_REG_ACQ_CFG0},
      {"ACQ_CFG1", EU_ACQ_CFG1_RAKE_BEFORE_MASK | EU_ACQ_CFG1_RAKE_AFTER_MASK |
                       EU_ACQ_CFG1_FP_GUARD_MASK, EU_REG_ACQ_CFG1},
      {"PCIR_CFG", EU_PCIR_CFG_SETTLE_SYMS_MASK, EU_REG_PCIR_CFG},
      {"SFD_CFG", EU_SFD_CFG_DETECT_FRAC_MASK | EU_SFD_CFG_OFFSET_FRAC_MASK | EU_SFD_CFG_OFFSET_EN_MASK,
       EU_REG_SFD_CFG},
      {"FP_PRE_CFG", EU_FP_PRE_CFG_THRESH_MULT_MASK | EU_FP_PRE_CFG_SIDELOBE_SHIFT_MASK |
                         EU_FP_PRE_CFG_FLOOR_MARGIN_MASK | EU_FP_PRE_CFG_BOUND_MASK, EU_REG_FP_PRE_CFG},
      {"FP_PRE_TAIL", EU_FP_PRE_TAIL_START_MASK | EU_FP_PRE_TAIL_LOG2_MASK, EU_REG_FP_PRE_TAIL},
      {"TX_TIME_HI", EU_TS_HI_MASK, EU_REG_TX_TIME_HI},
      {"TX_ANT_DLY", EU_DELAY_MASK, EU_REG_TX_ANT_DLY},
      {"RX_ANT_DLY", EU_DELAY_MASK, EU_REG_RX_ANT_DLY},
      {"TX_LEAD", EU_DELAY_MASK, EU_REG_TX_LEAD},
      {"IRQ_ENABLE", EU_IRQ_ALL, EU_REG_IRQ_ENABLE},
      {"STICKY", EU_STICKY_ALL, EU_REG_STICKY},
  };
  for (const Mask& m : masks) {
    const RegSpec* r = find_reg(m.reg);
    if (!r) {
      fail("%s: header address not in the documented map", m.name);
      continue;
    }
    EXPECT_EQ(m.header, r->writable, std::string("writable bits of ") + m.name);
  }
  EXPECT_EQ(EU_FIELD_GET(0x0008021Fu, EU_FRAME_CFG_CODE_LEN), 31, "EU_FIELD_GET code_len");
  EXPECT_EQ(EU_FIELD_SET(EU_FRAME_CFG_DELTA_LOG2, 3), 0x300, "EU_FIELD_SET delta_log2");
}

void case_reset_values() {
  settle();
  EXPECT_EQ(top->sym_samples, 31u << 3, "N of the reset pair");
  check_all_reset_values("after reset");
}

void case_access_types() {
  for (const RegSpec& r : kRegs) {
    switch (r.access) {
      case Access::RO: {
        expect_error(true, r.addr);
        EXPECT_EQ(read_ok(r.addr), r.reset, std::string("RO unchanged ") + r.name);
        break;
      }
      case Access::WO: {
        EXPECT_EQ(read_ok(r.addr), 0, std::string("WO reads zero ") + r.name);
        write_ok(r.addr, 0);
        break;
      }
      case Access::RW: {
        write_ok(r.addr, 0xFFFFFFFF);
        EXPECT_EQ(read_ok(r.addr), r.writable, std::string("RW ones ") + r.name);
        write_ok(r.addr, 0);
        EXPECT_EQ(read_ok(r.addr), 0, std::string("RW zeros ") + r.name);
        write_ok(r.addr, r.reset);
        EXPECT_EQ(read_ok(r.addr), r.reset, std::string("RW restore ") + r.name);
        break;
      }
      case Access::W1C: {
        write_ok(r.addr, 0xFFFFFFFF);
        EXPECT_EQ(read_ok(r.addr), 0, std::string("W1C stays clear ") + r.name);
        break;
      }
      case Access::TIMER: {
        write_ok(r.addr, 0xFFFFFFFF);
        break;
      }
    }
  }
  monitor.clear();
}

void case_field_mapping() {
  struct Field {
    const char* name;
    uint32_t addr;
    unsigned shift;
    unsigned width;
    std::function<uint64_t()> port;
  };
  const std::vector<Field> fields = {
      {"code_len", EU_REG_FRAME_CFG, 0, 8, [] { return top->code_len; }},
      {"delta_log2", EU_REG_FRAME_CFG, 8, 3, [] { return top->delta_log2; }},
      {"sfd_len", EU_REG_FRAME_CFG, 16, 7, [] { return top->sfd_len; }},
      {"pre_syms", EU_REG_PRE_LEN, 0, 13, [] { return top->pre_syms; }},
      {"rx_window", EU_REG_RX_WINDOW, 0, 32, [] { return top->rx_window; }},
      {"sfd_timeout", EU_REG_SFD_TIMEOUT, 0, 13, [] { return top->sfd_timeout; }},
      {"dc_shift", EU_REG_FRONT_CFG, 0, 4, [] { return top->dc_shift; }},
      {"agc_enable", EU_REG_FRONT_CFG, 4, 1, [] { return top->agc_enable; }},
      {"agc_window_log2", EU_REG_FRONT_CFG, 8, 4, [] { return top->agc_window_log2; }},
      {"agc_target", EU_REG_FRONT_CFG, 16, 8, [] { return top->agc_target; }},
      {"agc_init", EU_REG_FRONT_CFG, 24, 6, [] { return top->agc_init; }},
      {"drift", EU_REG_DRIFT, 0, 24, [] { return top->drift; }},
      {"nco_freq", EU_REG_NCO_FREQ, 0, 24, [] { return top->nco_freq; }},
      {"chip_shift", EU_REG_ACQ_CFG0, 0, 3, [] { return top->chip_shift; }},
      {"acq_thresh_mult", EU_REG_ACQ_CFG0, 8, 8, [] { return top->acq_thresh_mult; }},
      {"confirm_syms", EU_REG_ACQ_CFG0, 16, 4, [] { return top->confirm_syms; }},
      {"cfo_pairs", EU_REG_ACQ_CFG0, 24, 4, [] { return top->cfo_pairs; }},
      {"rake_before", EU_REG_ACQ_CFG1, 0, 5, [] { return top->rake_before; }},
      {"rake_after", EU_REG_ACQ_CFG1, 8, 5, [] { return top->rake_after; }},
      {"fp_guard", EU_REG_ACQ_CFG1, 16, 6, [] { return top->fp_guard; }},
      {"settle_syms", EU_REG_PCIR_CFG, 0, 8, [] { return top->settle_syms; }},
      {"detect_frac", EU_REG_SFD_CFG, 0, 8, [] { return top->detect_frac; }},
      {"fp_thresh_mult", EU_REG_FP_PRE_CFG, 0, 8, [] { return top->fp_thresh_mult; }},
      {"fp_sidelobe_shift", EU_REG_FP_PRE_CFG, 8, 4, [] { return top->fp_sidelobe_shift; }},
      {"fp_bound", EU_REG_FP_PRE_CFG, 16, 10, [] { return top->fp_bound; }},
      {"fp_tail_start", EU_REG_FP_PRE_TAIL, 0, 10, [] { return top->fp_tail_start; }},
      {"fp_tail_log2", EU_REG_FP_PRE_TAIL, 16, 4, [] { return top->fp_tail_log2; }},
      {"tx_time_lo", EU_REG_TX_TIME_LO, 0, 32, [] { return top->tx_time & 0xFFFFFFFFull; }},
      {"tx_time_hi", EU_REG_TX_TIME_HI, 0, 8, [] { return top->tx_time >> 32; }},
      {"tx_ant_dly", EU_REG_TX_ANT_DLY, 0, 16, [] { return top->tx_ant_dly; }},
      {"rx_ant_dly", EU_REG_RX_ANT_DLY, 0, 16, [] { return top->rx_ant_dly; }},
      {"tx_lead", EU_REG_TX_LEAD, 0, 16, [] { return top->tx_lead; }},
  };
  for (const Field& f : fields) {
    for (int trial = 0; trial < 4; ++trial) {
      const uint64_t ones = (f.width == 32) ? 0xFFFFFFFFull : ((1ull << f.width) - 1);
      uint64_t value = rng() & ones;
      if (trial == 0) value = ones;
      if (trial == 1) value = 0;
      const uint32_t before = read_ok(f.addr);
      const uint32_t mask = static_cast<uint32_t>(ones << f.shift);
      write_ok(f.addr, (before & ~mask) | static_cast<uint32_t>(value << f.shift));
      settle();
      EXPECT_EQ(f.port(), value, std::string("field ") + f.name);
    }
  }

  // Tables: element j at word j/16, bits 2(j%16)+1:2(j%16)
  uint32_t code_words[8];
  uint32_t sfd_words[4];
  for (uint32_t& w : code_words) w = rng();
  for (uint32_t& w : sfd_words) w = rng();
  for (unsigned k = 0; k < 8; ++k) write_ok(0x0200 + 4 * k, code_words[k]);
  for (unsigned k = 0; k < 4; ++k) write_ok(0x0220 + 4 * k, sfd_words[k]);
  settle();
  for (unsigned j = 0; j < 128; ++j) {
    const unsigned element = (top->code[(2 * j) / 32] >> ((2 * j) % 32)) & 3;
    EXPECT_EQ(element, (code_words[j / 16] >> (2 * (j % 16))) & 3, "code element " + std::to_string(j));
  }
  for (unsigned j = 0; j < 64; ++j) {
    const unsigned element = (top->sfd_pattern[(2 * j) / 32] >> ((2 * j) % 32)) & 3;
    EXPECT_EQ(element, (sfd_words[j / 16] >> (2 * (j % 16))) & 3, "sfd element " + std::to_string(j));
  }
  // The unused encoding is stored as written
  write_ok(0x0200, 0xAAAAAAAA);
  EXPECT_EQ(read_ok(0x0200), 0xAAAAAAAA, "2'b10 elements kept");
  reset_block();
}

void case_pslverr() {
  const uint32_t unmapped[] = {0x0018, 0x001C, 0x00FC, 0x011C, 0x0138, 0x013C, 0x015C,
                               0x017C, 0x01AC, 0x01FC, 0x0230, 0x02FC, 0x0700, 0x1000,
                               0x7FFC, 0xC000, 0xFFFC};
  for (uint32_t a : unmapped) {
    expect_error(false, a);
    expect_error(true, a);
  }
  for (const auto& range : kReserved) {
    const uint32_t probes[] = {range.first, range.first + 4, (range.first + range.second) / 2 & ~3u,
                               range.second & ~3u};
    for (uint32_t a : probes) {
      expect_error(false, a);
      expect_error(true, a);
    }
  }
  for (uint32_t offset = 1; offset < 4; ++offset) {
    expect_error(false, EU_REG_ID + offset);
    expect_error(false, EU_REG_FRAME_CFG + offset);
    expect_error(true, EU_REG_FRAME_CFG + offset);
    expect_error(true, EU_REG_CTRL + offset, EU_CTRL_ABORT);
    expect_error(false, EU_TAP_WINDOW_BASE + offset);
  }
  expect_error(true, EU_TAP_I(0));
  expect_error(true, EU_TAP_Q(1023));
  expect_error(true, EU_TAP_I(200));
  EXPECT_EQ(tap.requests, 0, "errored accesses made no tap request");
  EXPECT_EQ(monitor.abort.size(), 0, "unaligned CTRL write had no effect");
  check_all_reset_values("after errors");
}

void case_lock() {
  struct Source {
    const char* name;
    std::function<void(bool)> drive;
  };
  std::vector<Source> sources;
  for (unsigned state = 1; state <= 5; ++state) {
    sources.push_back({"rx_state", [state](bool on) { top->rx_state = on ? state : 0; }});
  }
  sources.push_back({"tx_busy", [](bool on) { top->tx_busy = on; }});
  sources.push_back({"cir_busy", [](bool on) { top->cir_busy = on; }});

  for (const Source& s : sources) {
    s.drive(true);
    const uint32_t status = read_ok(EU_REG_STATUS);
    EXPECT(status & EU_STATUS_LOCKED, std::string("LOCKED with ") + s.name);
    for (const RegSpec& r : kRegs) {
      if (!lockable(r.addr)) continue;
      const uint32_t before = read_ok(r.addr);
      ApbResult w = apb_write(r.addr, ~before);
      EXPECT(w.error, std::string("locked write error ") + r.name + " by " + s.name);
      EXPECT_EQ(read_ok(r.addr), before, std::string("locked write no effect ") + r.name);
    }
    write_ok(EU_REG_IRQ_ENABLE, 0x5);
    write_ok(EU_REG_TIMER_LO, 0x12345600);
    write_ok(EU_REG_IRQ_ENABLE, 0);
    s.drive(false);
  }
  EXPECT(!(read_ok(EU_REG_STATUS) & EU_STATUS_LOCKED), "unlocked");
  write_ok(EU_REG_PRE_LEN, 100);
  EXPECT_EQ(read_ok(EU_REG_PRE_LEN), 100, "write after unlock");
  write_ok(EU_REG_PRE_LEN, 64);

  // The lock of the setup cycle decides, whatever it does in the access phase.
  const auto busy = [](bool on) { top->cir_busy = on; };
  ApbResult w = apb_write(EU_REG_PRE_LEN, 77, 0xF, in_cycle(0, busy));
  EXPECT(w.error, "lock in the setup cycle alone");
  EXPECT_EQ(read_ok(EU_REG_PRE_LEN), 64, "lock in the setup cycle alone, no effect");
  w = apb_write(EU_REG_PRE_LEN, 78, 0xF, [](int index) { top->cir_busy = index >= 1; });
  top->cir_busy = 0;
  EXPECT(!w.error, "lock raised in the first access cycle");
  EXPECT_EQ(read_ok(EU_REG_PRE_LEN), 78, "lock raised in the first access cycle, write done");
  top->cir_busy = 1;
  idle_cycles(2);
  w = apb_write(EU_REG_PRE_LEN, 79, 0xF, [](int index) { top->cir_busy = index == 0; });
  EXPECT(w.error, "lock falling after the setup cycle");
  EXPECT_EQ(read_ok(EU_REG_PRE_LEN), 78, "lock falling after the setup cycle, no effect");
  write_ok(EU_REG_PRE_LEN, 64);
}

void case_status() {
  for (unsigned state = 0; state <= 5; ++state) {
    for (unsigned bits = 0; bits < 8; ++bits) {
      top->rx_state = state;
      top->tx_busy = bits & 1;
      top->cir_busy = (bits >> 1) & 1;
      top->pll_locked = (bits >> 2) & 1;
      const bool locked = state != 0 || (bits & 3);
      const uint32_t expected = (state != 0 ? EU_STATUS_RX_BUSY : 0) |
                                ((bits & 1) ? EU_STATUS_TX_BUSY : 0) |
                                ((bits & 2) ? EU_STATUS_CIR_BUSY : 0) |
                                ((bits & 4) ? EU_STATUS_PLL_LOCKED : 0) |
                                (locked ? EU_STATUS_LOCKED : 0) | (state << 8);
      EXPECT_EQ(read_ok(EU_REG_STATUS), expected, "STATUS");
    }
  }
  top->rx_state = 0;
  top->tx_busy = 0;
  top->cir_busy = 0;
  top->pll_locked = 0;
}

uint32_t irq_status() { return read_ok(EU_REG_IRQ_STATUS); }

void case_w1c() {
  struct Event {
    const char* name;
    std::function<void(bool)> drive;
    uint32_t irq_bit;
    uint32_t sticky_bit;
  };
  const std::vector<Event> events = {
      {"rx_done", [](bool on) { top->rx_evt = on << kEvtRxDone; }, EU_IRQ_RX_DONE, 0},
      {"rx_timeout", [](bool on) { top->rx_evt = on << kEvtRxTimeout; }, EU_IRQ_RX_TIMEOUT, 0},
      {"sfd_timeout", [](bool on) { top->rx_evt = on << kEvtSfdTimeout; }, EU_IRQ_SFD_TIMEOUT, 0},
      {"sample_gap", [](bool on) { top->rx_evt = on << kEvtSampleGap; }, EU_IRQ_SAMPLE_GAP, 0},
      {"pll_loss", [](bool on) { top->rx_evt = on << kEvtPllLoss; }, EU_IRQ_PLL_LOSS, 0},
      {"detect", [](bool on) { top->rx_evt = on << kEvtDetect; }, EU_IRQ_DETECT, 0},
      {"sfd_detect", [](bool on) { top->rx_evt = on << kEvtSfdDetect; }, EU_IRQ_SFD_DETECT, 0},
      {"tx_done", [](bool on) { top->tx_evt = on << kTxEvtDone; }, EU_IRQ_TX_DONE, 0},
      {"tx_late", [](bool on) { top->tx_evt = on << kTxEvtLate; }, EU_IRQ_TX_LATE, 0},
      {"cir_done", [](bool on) { top->cir_done = on; }, EU_IRQ_CIR_DONE, 0},
      {"acc_sat", [](bool on) { top->acc_sat = on; }, EU_IRQ_SATURATION, EU_STICKY_ACC_SAT},
      {"tap_sat", [](bool on) { top->tap_sat = on; }, EU_IRQ_SATURATION, EU_STICKY_TAP_SAT},
  };
  for (const Event& e : events) {
    clear_all_status();
    pulse_input(e.drive);
    EXPECT_EQ(irq_status(), e.irq_bit, std::string("IRQ_STATUS after ") + e.name);
    EXPECT_EQ(read_ok(EU_REG_STICKY), e.sticky_bit, std::string("STICKY after ") + e.name);
    idle_cycles(3);
    EXPECT_EQ(irq_status(), e.irq_bit, std::string("IRQ_STATUS holds ") + e.name);

    // Writing zero or an unrelated bit leaves it set
    write_ok(EU_REG_IRQ_STATUS, 0);
    write_ok(EU_REG_IRQ_STATUS, ~e.irq_bit);
    EXPECT_EQ(irq_status(), e.irq_bit, std::string("W1C of other bits ") + e.name);

    // The clear lands at the edge that ends the first access cycle. An event
    // in that cycle wins, and one in the setup cycle is cleared.
    for (int index = 0; index <= 2; ++index) {
      const std::string when = " with the event in transfer cycle " + std::to_string(index);
      ApbResult w = apb_write(EU_REG_IRQ_STATUS, e.irq_bit, 0xF, in_cycle(index, e.drive));
      EXPECT(!w.error, "W1C write");
      EXPECT_EQ(irq_status(), index == 0 ? 0 : e.irq_bit, std::string("clear of ") + e.name + when);
      if (e.sticky_bit) {
        apb_write(EU_REG_STICKY, e.sticky_bit, 0xF, in_cycle(index, e.drive));
        EXPECT_EQ(read_ok(EU_REG_STICKY), index == 0 ? 0 : e.sticky_bit, std::string("sticky clear ") + e.name + when);
        write_ok(EU_REG_STICKY, e.sticky_bit);
        EXPECT_EQ(read_ok(EU_REG_STICKY), 0, std::string("sticky cleared ") + e.name);
      }
      pulse_input(e.drive);
    }
    write_ok(EU_REG_IRQ_STATUS, e.irq_bit);
    EXPECT_EQ(irq_status(), 0, std::string("cleared ") + e.name);
  }

  // Byte lanes: a clear with lane 1 unstrobed leaves bits 11:8
  top->rx_evt = (1 << kEvtDetect) | (1 << kEvtRxDone);
  top->cir_done = 1;
  step();
  quiet_inputs();
  const uint32_t both = EU_IRQ_DETECT | EU_IRQ_RX_DONE | EU_IRQ_CIR_DONE;
  EXPECT_EQ(irq_status(), both, "three events");
  write_ok(EU_REG_IRQ_STATUS, 0xFFFFFFFF, 0x1);
  EXPECT_EQ(irq_status(), EU_IRQ_DETECT | EU_IRQ_CIR_DONE, "lane 0 cleared only");
  write_ok(EU_REG_IRQ_STATUS, 0xFFFFFFFF, 0x2);
  EXPECT_EQ(irq_status(), 0, "lane 1 cleared");
}

void case_pstrb() {
  write_ok(EU_REG_RX_WINDOW, 0x11223344);
  write_ok(EU_REG_RX_WINDOW, 0xAABBCCDD, 0x1);
  EXPECT_EQ(read_ok(EU_REG_RX_WINDOW), 0x112233DD, "lane 0");
  write_ok(EU_REG_RX_WINDOW, 0xAABBCCDD, 0x4);
  EXPECT_EQ(read_ok(EU_REG_RX_WINDOW), 0x11BB33DD, "lane 2");
  write_ok(EU_REG_RX_WINDOW, 0xAABBCCDD, 0xA);
  EXPECT_EQ(read_ok(EU_REG_RX_WINDOW), 0xAABBCCDD, "lanes 1 and 3");
  write_ok(EU_REG_RX_WINDOW, 0, 0x0);
  EXPECT_EQ(read_ok(EU_REG_RX_WINDOW), 0xAABBCCDD, "no lanes");
  write_ok(EU_REG_RX_WINDOW, 0);

  write_ok(EU_REG_FRAME_CFG, 0x00000040, 0x1);
  EXPECT_EQ(read_ok(EU_REG_FRAME_CFG), 0x00080240, "code_len lane only");
  write_ok(EU_REG_FRAME_CFG, 0x0008021F);

  write_ok(EU_REG_IRQ_ENABLE, 0xFFFFFFFF, 0x2);
  EXPECT_EQ(read_ok(EU_REG_IRQ_ENABLE), EU_IRQ_ALL & 0xFF00u, "IRQ_ENABLE lane 1");
  write_ok(EU_REG_IRQ_ENABLE, 0);

  // Commands sit in lane 0
  monitor.clear();
  write_ok(EU_REG_CTRL, EU_CTRL_RX_START | EU_CTRL_ABORT | EU_CTRL_ZEROIZE, 0xE);
  idle_cycles(2);
  EXPECT(monitor.rx_start.empty() && monitor.abort.empty() && monitor.zeroize.empty(),
         "unstrobed CTRL lane gives no command");
  EXPECT_EQ(irq_status(), 0, "unstrobed CTRL lane gives no arm error");
}

void case_commands() {
  monitor.clear();
  clear_all_status();

  // RX_START with the reset pair (31, 2)
  write_ok(EU_REG_CTRL, EU_CTRL_RX_START);
  idle_cycles(2);
  EXPECT_EQ(monitor.rx_start.size(), 1, "rx_start pulses once");
  if (!monitor.rx_start.empty()) EXPECT_EQ(monitor.rx_start[0].sym_samples, 248, "N at rx_start");
  EXPECT_EQ(irq_status(), 0, "no arm error");

  write_ok(EU_REG_CTRL, EU_CTRL_TX_START);
  idle_cycles(2);
  EXPECT_EQ(monitor.tx_start.size(), 1, "tx_start pulses once");

  // RX refused while anything is busy
  const std::vector<std::function<void(bool)>> busy = {
      [](bool on) { top->rx_state = on ? 1 : 0; },
      [](bool on) { top->rx_state = on ? 5 : 0; },
      [](bool on) { top->tx_busy = on; },
      [](bool on) { top->cir_busy = on; },
  };
  for (const auto& drive : busy) {
    monitor.clear();
    drive(true);
    write_ok(EU_REG_CTRL, EU_CTRL_RX_START);
    idle_cycles(2);
    EXPECT(monitor.rx_start.empty(), "rx_start refused while busy");
    EXPECT_EQ(irq_status(), EU_IRQ_ARM_ERROR, "arm error for busy RX");
    write_ok(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);
    drive(false);
  }

  // TX arms while RX runs, not while TX is busy
  monitor.clear();
  top->rx_state = 2;
  top->cir_busy = 1;
  write_ok(EU_REG_CTRL, EU_CTRL_TX_START);
  idle_cycles(1);
  EXPECT_EQ(monitor.tx_start.size(), 1, "tx_start during RX");
  EXPECT_EQ(irq_status(), 0, "no arm error for TX during RX");
  top->rx_state = 0;
  top->cir_busy = 0;
  top->tx_busy = 1;
  write_ok(EU_REG_CTRL, EU_CTRL_TX_START);
  idle_cycles(1);
  EXPECT_EQ(monitor.tx_start.size(), 1, "tx_start refused while TX busy");
  EXPECT_EQ(irq_status(), EU_IRQ_ARM_ERROR, "arm error for busy TX");
  write_ok(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);

  // ABORT and ZEROIZE always pulse, ZEROIZE also aborts
  monitor.clear();
  top->rx_state = 3;
  write_ok(EU_REG_CTRL, EU_CTRL_ABORT);
  write_ok(EU_REG_CTRL, EU_CTRL_ZEROIZE);
  idle_cycles(1);
  EXPECT_EQ(monitor.abort.size(), 2, "abort pulses");
  EXPECT_EQ(monitor.zeroize.size(), 1, "zeroize pulses");
  if (monitor.zeroize.size() == 1 && monitor.abort.size() == 2)
    EXPECT_EQ(monitor.zeroize[0].cycle, monitor.abort[1].cycle, "zeroize and abort together");
  top->rx_state = 0;
  top->tx_busy = 0;

  // ABORT wins over a start in the same write
  monitor.clear();
  write_ok(EU_REG_CTRL, EU_CTRL_RX_START | EU_CTRL_TX_START | EU_CTRL_ABORT);
  idle_cycles(1);
  EXPECT(monitor.rx_start.empty() && monitor.tx_start.empty(), "abort wins over starts");
  EXPECT_EQ(monitor.abort.size(), 1, "abort with starts");
  EXPECT_EQ(irq_status(), 0, "dropped start is no arm error");

  // TIMER_LOAD
  monitor.clear();
  write_ok(EU_REG_TIMER_LO, 0xDEADBEEF);
  write_ok(EU_REG_TIMER_HI, 0x1A5);
  write_ok(EU_REG_CTRL, EU_CTRL_TIMER_LOAD);
  idle_cycles(1);
  EXPECT_EQ(monitor.timer_load.size(), 1, "timer_load pulses");
  if (!monitor.timer_load.empty())
    EXPECT_EQ(monitor.timer_load[0].timer_value, 0xA5DEADBE00ull, "timer_value");
  top->tx_busy = 1;
  write_ok(EU_REG_CTRL, EU_CTRL_TIMER_LOAD);
  idle_cycles(1);
  EXPECT_EQ(monitor.timer_load.size(), 1, "timer_load refused while busy");
  EXPECT_EQ(irq_status(), EU_IRQ_ARM_ERROR, "arm error for busy timer load");
  top->tx_busy = 0;
  write_ok(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);

  // The busy state of the setup cycle decides, and the pulse comes in the
  // completing cycle.
  monitor.clear();
  ApbResult w = apb_write(EU_REG_CTRL, EU_CTRL_RX_START, 0xF, [](int index) { top->cir_busy = index >= 1; });
  top->cir_busy = 0;
  idle_cycles(1);
  EXPECT_EQ(monitor.rx_start.size(), 1, "busy raised in the first access cycle, start accepted");
  if (monitor.rx_start.size() == 1) EXPECT_EQ(monitor.rx_start[0].cycle, w.done_cycle, "pulse in the completing cycle");
  EXPECT_EQ(irq_status(), 0, "busy raised in the first access cycle, no arm error");
  monitor.clear();
  apb_write(EU_REG_CTRL, EU_CTRL_RX_START, 0xF, in_cycle(0, [](bool on) { top->cir_busy = on; }));
  idle_cycles(1);
  EXPECT(monitor.rx_start.empty(), "busy in the setup cycle refuses");
  EXPECT_EQ(irq_status(), EU_IRQ_ARM_ERROR, "busy in the setup cycle, arm error");
  write_ok(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);
  monitor.clear();
  w = apb_write(EU_REG_CTRL, EU_CTRL_ABORT);
  EXPECT_EQ(monitor.abort.size(), 1, "abort pulses once");
  if (monitor.abort.size() == 1) EXPECT_EQ(monitor.abort[0].cycle, w.done_cycle, "abort in the completing cycle");
  monitor.clear();
}

void case_pairs() {
  clear_all_status();
  int legal = 0;
  for (unsigned code_len = 0; code_len < 256; ++code_len) {
    for (unsigned delta_log2 = 0; delta_log2 < 8; ++delta_log2) {
      monitor.clear();
      write_ok(EU_REG_FRAME_CFG, (8u << 16) | (delta_log2 << 8) | code_len);
      write_ok(EU_REG_CTRL, EU_CTRL_RX_START | EU_CTRL_TX_START);
      idle_cycles(1);
      const bool ok = pair_legal_ref(code_len, delta_log2);
      legal += ok;
      const std::string pair = "(" + std::to_string(code_len) + ", " + std::to_string(delta_log2) + ")";
      EXPECT_EQ(monitor.rx_start.size(), ok ? 1 : 0, "rx_start for " + pair);
      EXPECT_EQ(monitor.tx_start.size(), ok ? 1 : 0, "tx_start for " + pair);
      if (ok && monitor.rx_start.size() == 1) {
        EXPECT_EQ(monitor.rx_start[0].sym_samples, code_len << (delta_log2 + 1), "N for " + pair);
        EXPECT_EQ(monitor.tx_start[0].sym_samples, code_len << (delta_log2 + 1), "N at TX for " + pair);
      }
      const uint32_t status = irq_status();
      EXPECT_EQ(status, ok ? 0 : EU_IRQ_ARM_ERROR, "arm error for " + pair);
      if (status) write_ok(EU_REG_IRQ_STATUS, status);
    }
  }
  EXPECT(legal > 0, "some legal pairs");

  // Two legal-looking byte writes that pass through an illegal pair
  monitor.clear();
  write_ok(EU_REG_FRAME_CFG, (3u << 8) | 64);
  write_ok(EU_REG_FRAME_CFG, 128, 0x1);
  EXPECT_EQ(read_ok(EU_REG_FRAME_CFG) & 0x7FF, (3u << 8) | 128, "pair (128, 3) reached");
  write_ok(EU_REG_CTRL, EU_CTRL_RX_START);
  idle_cycles(1);
  EXPECT(monitor.rx_start.empty(), "(128, 3) refused");
  EXPECT_EQ(irq_status(), EU_IRQ_ARM_ERROR, "(128, 3) arm error");
  write_ok(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);
  write_ok(EU_REG_FRAME_CFG, 2u << 8, 0x2);
  write_ok(EU_REG_CTRL, EU_CTRL_RX_START);
  idle_cycles(1);
  EXPECT_EQ(monitor.rx_start.size(), 1, "(128, 2) starts");
  if (monitor.rx_start.size() == 1) EXPECT_EQ(monitor.rx_start[0].sym_samples, 1024, "N = 1024");

  // The other order: delta first, then L
  monitor.clear();
  write_ok(EU_REG_FRAME_CFG, 3u << 8, 0x2);
  write_ok(EU_REG_CTRL, EU_CTRL_TX_START);
  idle_cycles(1);
  EXPECT(monitor.tx_start.empty(), "TX at (128, 3) refused");
  EXPECT_EQ(irq_status(), EU_IRQ_ARM_ERROR, "TX at (128, 3) arm error");
  write_ok(EU_REG_IRQ_STATUS, EU_IRQ_ARM_ERROR);
  write_ok(EU_REG_FRAME_CFG, 64, 0x1);
  write_ok(EU_REG_CTRL, EU_CTRL_TX_START);
  idle_cycles(1);
  EXPECT_EQ(monitor.tx_start.size(), 1, "(64, 3) starts");
  if (monitor.tx_start.size() == 1) EXPECT_EQ(monitor.tx_start[0].sym_samples, 1024, "N = 1024 at TX");
  write_ok(EU_REG_FRAME_CFG, 0x0008021F);
  monitor.clear();
}

void case_irq_level() {
  clear_all_status();
  write_ok(EU_REG_IRQ_ENABLE, 0);
  pulse_input([](bool on) { top->cir_done = on; });
  pulse_input([](bool on) { top->tx_evt = on << kTxEvtLate; });
  settle();
  EXPECT(!top->irq, "irq low while disabled");
  write_ok(EU_REG_IRQ_ENABLE, EU_IRQ_RX_DONE);
  settle();
  EXPECT(!top->irq, "irq low for another enabled bit");
  write_ok(EU_REG_IRQ_ENABLE, EU_IRQ_CIR_DONE);
  settle();
  EXPECT(top->irq, "irq high for an enabled bit");
  write_ok(EU_REG_IRQ_STATUS, EU_IRQ_CIR_DONE);
  settle();
  EXPECT(!top->irq, "irq drops after the clear");
  write_ok(EU_REG_IRQ_ENABLE, EU_IRQ_ALL);
  settle();
  EXPECT(top->irq, "irq high for tx_late");
  idle_cycles(5);
  settle();
  EXPECT(top->irq, "irq is a level");
  write_ok(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  settle();
  EXPECT(!top->irq, "irq low with nothing pending");

  // Arm error raises irq
  write_ok(EU_REG_FRAME_CFG, 0, 0x1);
  write_ok(EU_REG_CTRL, EU_CTRL_RX_START);
  settle();
  EXPECT(top->irq, "irq for arm error");
  write_ok(EU_REG_FRAME_CFG, 0x0008021F);
  write_ok(EU_REG_IRQ_STATUS, EU_IRQ_ALL);
  write_ok(EU_REG_IRQ_ENABLE, 0);
  settle();
  EXPECT(!top->irq, "irq low at the end");
  monitor.clear();
}

void case_timer() {
  top->counter = 0x123456789Aull & ~0xFFull;
  EXPECT_EQ(read_ok(EU_REG_TIMER_LO), 0x34567800, "TIMER_LO reads the counter");
  top->counter = 0xAB00000000ull;
  EXPECT_EQ(read_ok(EU_REG_TIMER_HI), 0x12, "TIMER_HI returns the snapshot");
  EXPECT_EQ(read_ok(EU_REG_TIMER_HI), 0x12, "snapshot holds");
  write_ok(EU_REG_TIMER_HI, 0x77);
  EXPECT_EQ(read_ok(EU_REG_TIMER_HI), 0x12, "staging write leaves the snapshot");
  EXPECT_EQ(read_ok(EU_REG_TIMER_LO), 0, "TIMER_LO reads the new counter");
  EXPECT_EQ(read_ok(EU_REG_TIMER_HI), 0xAB, "new snapshot");

  // Value and snapshot from the first access cycle of the TIMER_LO read
  static const uint64_t counters[] = {0x0100000000ull, 0x05FFFFFF00ull, 0x0600000000ull, 0x0700000100ull};
  ApbResult r = apb_read(EU_REG_TIMER_LO, [](int index) { top->counter = counters[index < 0 || index > 2 ? 3 : index]; });
  EXPECT_EQ(r.data, 0xFFFFFF00, "TIMER_LO from the first access cycle");
  EXPECT_EQ(read_ok(EU_REG_TIMER_HI), 0x05, "snapshot from the same cycle");
  top->counter = 0;
}

void case_results() {
  const uint64_t rx_ts = 0xA987654321ull;
  const uint64_t tx_ts = 0x1122334455ull;
  top->rx_ts = rx_ts;
  top->tx_ts = tx_ts;
  idle_cycles(1);
  EXPECT_EQ(read_ok(EU_REG_RX_TS_LO), 0, "RX_TS waits for valid");
  pulse_input([](bool on) { top->rx_ts_valid = on; });
  pulse_input([](bool on) { top->tx_ts_valid = on; });
  top->rx_ts = 0;
  top->tx_ts = 0;
  EXPECT_EQ(read_ok(EU_REG_RX_TS_LO), 0x87654321, "RX_TS_LO");
  EXPECT_EQ(read_ok(EU_REG_RX_TS_HI), 0xA9, "RX_TS_HI");
  EXPECT_EQ(read_ok(EU_REG_TX_TS_LO), 0x22334455, "TX_TS_LO");
  EXPECT_EQ(read_ok(EU_REG_TX_TS_HI), 0x11, "TX_TS_HI");

  const uint64_t fp_power = 0x1ABCDEF01234567ull;
  const uint64_t peak_power = 0x0FEDCBA98765432ull;
  const uint64_t noise = 0x0000000123456789ull;
  top->pre_fp_found = 1;
  top->pre_fp_first_path = 0xBEEF;
  top->pre_fp_peak_idx = 0x2A5;
  top->pre_fp_fp_power = fp_power;
  top->pre_fp_peak_power = peak_power;
  top->pre_fp_noise = noise;
  pulse_input([](bool on) { top->pre_fp_valid = on; });
  top->pre_fp_fp_power = 0;
  top->pre_fp_first_path = 0;
  EXPECT_EQ(read_ok(EU_REG_PRE_FP), 0x82A5BEEF, "PRE_FP");
  EXPECT_EQ(read_ok(EU_REG_PRE_FP_POWER), fp_power >> 25, "PRE_FP_POWER");
  EXPECT_EQ(read_ok(EU_REG_PRE_PEAK_POWER), peak_power >> 25, "PRE_PEAK_POWER");
  EXPECT_EQ(read_ok(EU_REG_PRE_NOISE), noise >> 25, "PRE_NOISE");

  top->coarse_freq = 0x800123;
  top->early_chips = 0x1F3;
  top->agc_code = 0x2D;
  EXPECT_EQ(read_ok(EU_REG_ACQ_STATUS), 0xFF800123, "ACQ_STATUS sign-extended");
  top->coarse_freq = 0x7FFFFF;
  EXPECT_EQ(read_ok(EU_REG_ACQ_STATUS), 0x007FFFFF, "ACQ_STATUS positive");
  EXPECT_EQ(read_ok(EU_REG_ACQ_EARLY), 0x1F3, "ACQ_EARLY");
  EXPECT_EQ(read_ok(EU_REG_FRONT_STATUS), 0x2D, "FRONT_STATUS");
  quiet_inputs();
  reset_block();
}

// The request rises in the second access cycle, and pready follows the
// answer by one cycle.
void check_tap_timing(const ApbResult& r, const std::string& what) {
  EXPECT_EQ(tap.request_cycle, r.setup_cycle + 2, what + ": tap request in the second access cycle");
  EXPECT_EQ(r.done_cycle, tap.answer_cycle + 1, what + ": pready in the cycle after the tap answer");
}

int32_t sign28(uint32_t value) {
  value &= 0x0FFFFFFF;
  return (value & 0x08000000) ? static_cast<int32_t>(value | 0xF0000000) : static_cast<int32_t>(value);
}

void case_tap_reads() {
  for (int t = 0; t < 1024; ++t) {
    tap.ram_i[t] = sign28(rng());
    tap.ram_q[t] = sign28(rng());
  }
  tap.ram_i[3] = -(1 << 27);
  tap.ram_q[3] = (1 << 27) - 1;
  tap.refuse = false;
  const int latencies[] = {0, 1, 3, 9};
  const unsigned taps[] = {0, 1, 3, 247, 248, 511, 1023};
  for (int latency : latencies) {
    tap.latency = latency;
    for (unsigned t : taps) {
      const int before = tap.requests;
      ApbResult ri = apb_read(EU_TAP_I(t));
      check_tap_timing(ri, "tap I " + std::to_string(t));
      ApbResult rq = apb_read(EU_TAP_Q(t));
      check_tap_timing(rq, "tap Q " + std::to_string(t));
      EXPECT(!ri.error && !rq.error, "tap read error");
      EXPECT_EQ(ri.data, static_cast<uint32_t>(tap.ram_i[t]), "tap I " + std::to_string(t));
      EXPECT_EQ(rq.data, static_cast<uint32_t>(tap.ram_q[t]), "tap Q " + std::to_string(t));
      EXPECT(ri.waits > latency && rq.waits > latency, "tap read waits for ack");
      EXPECT_EQ(tap.requests - before, 2, "one request per word");
      EXPECT_EQ(tap.addr, t, "tap address");
    }
  }

  // The correlator owns the RAM
  tap.refuse = true;
  for (bool without_ack : {false, true}) {
    tap.refuse_without_ack = without_ack;
    tap.latency = 2;
    ApbResult r = apb_read(EU_TAP_I(10));
    check_tap_timing(r, "refused tap read");
    EXPECT(r.error, "tap_rd.err gives PSLVERR");
    EXPECT_EQ(r.data, 0, "refused tap read returns zero");
  }
  tap.refuse = false;
  tap.refuse_without_ack = false;
  ApbResult r = apb_read(EU_TAP_Q(10));
  EXPECT(!r.error, "tap read after a refusal");
  EXPECT_EQ(r.data, static_cast<uint32_t>(tap.ram_q[10]), "tap read after a refusal data");

  // Register access right after a tap read keeps its single wait state
  ApbResult id = apb_read(EU_REG_ID);
  EXPECT(id.waits == kRegisterWaits && id.data == EU_BLOCK_ID, "register read after a tap read");
}

void case_reset_first_access() {
  // Setup phase in the last reset cycle, access from the first cycle after.
  // The block takes that cycle as its setup cycle, so pready comes in the
  // third access cycle.
  quiet_inputs();
  top->rst_n = 0;
  idle_cycles(3);
  top->psel = 1;
  top->penable = 0;
  top->pwrite = 1;
  top->paddr = EU_REG_IRQ_ENABLE;
  top->pwdata = 0x3C;
  top->pstrb = 0xF;
  settle();
  EXPECT(!top->pready, "pready low in reset");
  step();
  top->rst_n = 1;
  top->penable = 1;
  for (int access = 1; access <= kRegisterWaits + 2; ++access) {
    settle();
    const bool last = access == kRegisterWaits + 2;
    const bool ready = top->pready;
    EXPECT(ready == last, "pready in access cycle " + std::to_string(access) + " after reset");
    if (ready) EXPECT(!top->pslverr, "write from the last reset cycle accepted");
    step();
    if (ready) break;
  }
  top->psel = 0;
  top->penable = 0;
  EXPECT_EQ(read_ok(EU_REG_IRQ_ENABLE), 0x3C, "write in the first cycle after reset");

  // A start in the first transfer after reset sees the reset N
  reset_block();
  write_ok(EU_REG_CTRL, EU_CTRL_RX_START);
  idle_cycles(1);
  EXPECT_EQ(monitor.rx_start.size(), 1, "start right after reset");
  if (monitor.rx_start.size() == 1) EXPECT_EQ(monitor.rx_start[0].sym_samples, 248, "N right after reset");

  // Setup in the first cycle after reset
  reset_block();
  ApbResult r = apb_read(EU_REG_FRAME_CFG);
  EXPECT(!r.error && r.waits == kRegisterWaits && r.data == 0x0008021F, "read starting in the first cycle");

  // Tap read starting in the first cycle after reset
  reset_block();
  tap.latency = 1;
  r = apb_read(EU_TAP_I(7));
  EXPECT(!r.error && r.data == static_cast<uint32_t>(tap.ram_i[7]), "tap read after reset");
}

void case_reset_mid_transfer() {
  // Write abandoned in its access cycle
  reset_block();
  write_ok(EU_REG_IRQ_ENABLE, 0x1);
  top->psel = 1;
  top->pwrite = 1;
  top->paddr = EU_REG_RX_WINDOW;
  top->pwdata = 0x5555AAAA;
  top->pstrb = 0xF;
  step();
  top->penable = 1;
  top->rst_n = 0;
  settle();
  EXPECT(!top->pready, "pready low when reset meets the access");
  step();
  quiet_inputs();
  top->rst_n = 0;
  idle_cycles(2);
  top->rst_n = 1;
  EXPECT_EQ(read_ok(EU_REG_RX_WINDOW), 0, "abandoned write had no effect");
  EXPECT_EQ(read_ok(EU_REG_IRQ_ENABLE), 0, "reset value after reset");

  // Command write abandoned
  monitor.clear();
  top->psel = 1;
  top->pwrite = 1;
  top->paddr = EU_REG_CTRL;
  top->pwdata = EU_CTRL_RX_START | EU_CTRL_ABORT;
  top->pstrb = 0xF;
  step();
  top->penable = 1;
  top->rst_n = 0;
  step();
  quiet_inputs();
  top->rst_n = 0;
  idle_cycles(2);
  top->rst_n = 1;
  idle_cycles(2);
  EXPECT(monitor.rx_start.empty() && monitor.abort.empty(), "abandoned command had no effect");

  // Reset in the second access cycle, after the write took effect
  write_ok(EU_REG_IRQ_ENABLE, 0x1);
  top->psel = 1;
  top->pwrite = 1;
  top->paddr = EU_REG_RX_WINDOW;
  top->pwdata = 0x0BADCAFE;
  top->pstrb = 0xF;
  step();
  top->penable = 1;
  settle();
  EXPECT(!top->pready, "pready low in the first access cycle");
  step();
  top->rst_n = 0;
  settle();
  EXPECT(!top->pready, "pready low when reset meets the second access cycle");
  EXPECT_EQ(top->rx_window, 0x0BADCAFE, "write taken at the end of the first access cycle");
  step();
  quiet_inputs();
  top->rst_n = 0;
  idle_cycles(2);
  top->rst_n = 1;
  EXPECT_EQ(read_ok(EU_REG_RX_WINDOW), 0, "reset clears the write");
  EXPECT_EQ(read_ok(EU_REG_IRQ_ENABLE), 0, "reset value of IRQ_ENABLE");

  monitor.clear();
  top->psel = 1;
  top->pwrite = 1;
  top->paddr = EU_REG_CTRL;
  top->pwdata = EU_CTRL_RX_START | EU_CTRL_ABORT;
  top->pstrb = 0xF;
  step();
  top->penable = 1;
  step();
  top->rst_n = 0;
  step();
  quiet_inputs();
  top->rst_n = 0;
  idle_cycles(2);
  top->rst_n = 1;
  idle_cycles(2);
  EXPECT(monitor.rx_start.empty() && monitor.abort.empty(), "command met by reset in its completing cycle");

  // Tap read abandoned while the request is held
  tap.latency = 50;
  top->psel = 1;
  top->pwrite = 0;
  top->paddr = EU_TAP_Q(33);
  step();
  top->penable = 1;
  idle_cycles(5);
  EXPECT(top->tap_req, "tap request held");
  settle();
  EXPECT(!top->pready, "tap read waiting");
  top->rst_n = 0;
  step();
  EXPECT(!top->tap_req, "reset drops the tap request");
  quiet_inputs();
  top->rst_n = 0;
  idle_cycles(2);
  top->rst_n = 1;
  tap.latency = 2;
  ApbResult r = apb_read(EU_TAP_I(34));
  EXPECT(!r.error && r.data == static_cast<uint32_t>(tap.ram_i[34]), "clean tap read after reset");
  EXPECT_EQ(tap.addr, 34, "clean tap read address");

  // Held access through reset never completes
  top->psel = 1;
  top->penable = 0;
  top->paddr = EU_TAP_I(1);
  step();
  top->penable = 1;
  top->rst_n = 0;
  for (int k = 0; k < 4; ++k) {
    settle();
    EXPECT(!top->pready, "no completion in reset");
    step();
  }
  quiet_inputs();
  step();
  top->rst_n = 1;
  check_all_reset_values("after mid-transfer reset");
}

// A write and a read to each unit range. The unit sees the access in the
// first access cycle alone, with the lock of the setup cycle, and its answer
// comes back in the second access cycle.
void case_unit_ranges() {
  struct Seen {
    int cycles = 0;
    int index = -1;
    bool write = false;
    uint32_t offset = 0;
    uint32_t wdata = 0;
    uint32_t strb = 0;
    bool secure = false;
    bool locked = false;
    uint8_t prot = 0;
  };
  for (int range = 0; range < 6; ++range) {
    const UnitRange& unit = kUnitRanges[range];
    const uint32_t size = unit.last - unit.first + 1;
    for (int trial = 0; trial < 6; ++trial) {
      const bool write = trial & 1;
      const bool error = trial >= 4;
      const bool lock = trial == 2 || trial == 3;
      const uint32_t addr = unit.first + 4 * (rng() % (size / 4));
      const uint32_t data = rng();
      const uint32_t answer = range == 3 ? 0 : rng() | 1;  // the key unit returns no data
      const uint8_t strb = static_cast<uint8_t>(write ? 1 + rng() % 15 : 0);
      Seen seen;
      top->range_err = error ? kAllRanges : kAllRanges & ~(1u << range);
      top->range_rdata = answer;
      const ApbResult r = apb(write, addr, data, strb, [&](int index) {
        top->cir_busy = lock && index == 0;
        if (index < 0) return;
        if (index == 0 && range == 3) top->pprot &= 5;  // key range, secure only
        settle();
        if (top->range_sel & ~(1u << range)) fail("%s access selects range bits 0x%02x", hex(addr).c_str(), top->range_sel);
        if (!(top->range_sel >> range & 1)) return;
        if (seen.cycles++ == 0) seen.index = index;
        seen.write = top->range_write;
        seen.offset = top->range_offset;
        seen.wdata = top->range_wdata;
        seen.strb = top->range_strb;
        seen.secure = top->range_secure;
        seen.locked = top->range_locked;
        seen.prot = top->pprot;
      });
      const std::string what = std::string(unit.name) + (write ? " write " : " read ") + hex(addr);
      EXPECT_EQ(r.waits, kRegisterWaits, what + " wait states");
      EXPECT_EQ(seen.cycles, 1, what + " cycles with the range selected");
      EXPECT_EQ(seen.index, 1, what + " selected in the first access cycle");
      EXPECT_EQ(seen.write, write, what + " direction");
      EXPECT_EQ(seen.offset % size, addr - unit.first, what + " offset");
      if (write) {
        EXPECT_EQ(seen.wdata, data, what + " data");
        EXPECT_EQ(seen.strb, strb, what + " strobes");
      }
      EXPECT_EQ(seen.locked, lock, what + " lock of the setup cycle");
      EXPECT_EQ(seen.secure, !(seen.prot & 2), what + " secure");
      EXPECT_EQ(r.error, error, what + " PSLVERR");
      EXPECT_EQ(r.data, write || error ? 0 : answer, what + " prdata");
    }
  }
  top->cir_busy = 0;
  top->range_err = kAllRanges;
  top->range_rdata = 0;

  // Back to back, every range in turn with no idle cycle between
  for (int pass = 0; pass < 2; ++pass)
    for (int range = 0; range < 6; ++range) {
      top->range_err = kAllRanges & ~(1u << range);
      const uint32_t answer = range == 3 ? 0 : 0xA5000000u | uint32_t(range);
      top->range_rdata = answer;
      const ApbResult r = apb(pass == 0, kUnitRanges[range].first, 0x1234, 0xF,
                              [](int index) { if (index == 0) top->pprot &= 5; });
      EXPECT(!r.error && r.waits == kRegisterWaits, std::string("back-to-back access to ") + kUnitRanges[range].name);
      if (pass == 1) EXPECT_EQ(r.data, answer, std::string("back-to-back read of ") + kUnitRanges[range].name);
    }
  top->range_err = kAllRanges;
  top->range_rdata = 0;
}

// Independent model of the register file for random traffic
struct Model {
  std::map<uint32_t, uint32_t> value;
  uint32_t irq_status = 0;
  uint32_t sticky = 0;
  uint32_t snapshot = 0;

  void reset() {
    value.clear();
    for (const RegSpec& r : kRegs) value[r.addr] = r.reset;
    irq_status = 0;
    sticky = 0;
    snapshot = 0;
  }
};

void case_random_traffic() {
  reset_block();
  Model model;
  model.reset();
  std::vector<uint32_t> addresses;
  for (const RegSpec& r : kRegs) addresses.push_back(r.addr);
  const uint32_t extra[] = {0x0018, 0x0300, 0x0504, 0x0600, 0x0102, 0x8001, 0xA000, 0x01AC, 0x0230};
  for (uint32_t a : extra) addresses.push_back(a);

  for (int op = 0; op < 4000; ++op) {
    const bool locked = (rng() % 4) == 0;
    top->rx_state = locked ? 1 + rng() % 5 : 0;
    top->counter = (static_cast<uint64_t>(rng()) << 8 | (rng() & 0xFF)) & 0xFFFFFFFF00ull;
    if (rng() % 8 == 0) {
      const uint32_t evt = rng() & 0x7F;
      top->rx_evt = evt;
      step();
      top->rx_evt = 0;
      if (evt & (1 << kEvtRxDone)) model.irq_status |= EU_IRQ_RX_DONE;
      if (evt & (1 << kEvtRxTimeout)) model.irq_status |= EU_IRQ_RX_TIMEOUT;
      if (evt & (1 << kEvtSfdTimeout)) model.irq_status |= EU_IRQ_SFD_TIMEOUT;
      if (evt & (1 << kEvtSampleGap)) model.irq_status |= EU_IRQ_SAMPLE_GAP;
      if (evt & (1 << kEvtPllLoss)) model.irq_status |= EU_IRQ_PLL_LOSS;
      if (evt & (1 << kEvtDetect)) model.irq_status |= EU_IRQ_DETECT;
      if (evt & (1 << kEvtSfdDetect)) model.irq_status |= EU_IRQ_SFD_DETECT;
    }
    const uint32_t addr = addresses[rng() % addresses.size()];
    const bool write = rng() & 1;
    const uint32_t data = rng();
    const uint8_t strb = rng() & 0xF;
    uint32_t lanes = 0;
    for (int b = 0; b < 4; ++b)
      if (strb & (1 << b)) lanes |= 0xFFu << (8 * b);

    const RegSpec* r = find_reg(addr);
    bool error = r == nullptr;
    uint32_t expected = 0;
    if (r && write) {
      if (r->access == Access::RO) error = true;
      if (lockable(addr) && locked) error = true;
    }
    if (!error && !write && r) {
      switch (r->access) {
        case Access::W1C:
          expected = addr == EU_REG_STICKY ? model.sticky : model.irq_status;
          break;
        case Access::WO:
          expected = 0;
          break;
        case Access::TIMER:
          expected = addr == EU_REG_TIMER_LO ? static_cast<uint32_t>(top->counter) : model.snapshot;
          break;
        case Access::RO:
          expected = addr == EU_REG_ID ? EU_BLOCK_ID
                   : addr == EU_REG_STATUS ? (locked ? (EU_STATUS_RX_BUSY | EU_STATUS_LOCKED |
                                                        (static_cast<uint32_t>(top->rx_state) << 8))
                                                     : 0)
                                           : 0;
          break;
        case Access::RW:
          expected = model.value[addr];
          break;
      }
    }
    const uint64_t counter_now = top->counter;
    // Keep the frame configuration legal-looking for CTRL, and skip commands
    if (addr == EU_REG_CTRL && write) {
      ApbResult res = apb_write(addr, data & ~0x1Fu, strb);
      EXPECT(!res.error, "CTRL write");
      continue;
    }
    ApbResult res = apb(write, addr, data, strb, nullptr);
    EXPECT_EQ(res.error, error, "PSLVERR at " + hex(addr) + (write ? " write" : " read"));
    if (!write) EXPECT_EQ(res.data, expected, "read data at " + hex(addr));
    if (!error && write && r) {
      if (r->access == Access::RW) {
        model.value[addr] = ((model.value[addr] & ~lanes) | (data & lanes)) & r->writable;
      } else if (r->access == Access::W1C) {
        if (addr == EU_REG_STICKY) model.sticky &= ~(data & lanes);
        else model.irq_status &= ~(data & lanes);
      }
    }
    if (!error && !write && addr == EU_REG_TIMER_LO) model.snapshot = static_cast<uint32_t>(counter_now >> 32);
    if (case_errors) break;
  }
  quiet_inputs();
  reset_block();
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  top = std::make_unique<Veu_regs_tb>(context.get());

  unsigned seed = 1;
  for (int k = 1; k < argc; ++k) {
    if (std::strncmp(argv[k], "+seed=", 6) == 0) seed = static_cast<unsigned>(std::atoi(argv[k] + 6));
  }
  rng.seed(seed);

  // The model starts from whatever state Verilator chose, reset alone defines it
  top->clk = 0;
  quiet_inputs();
  top->rst_n = 0;
  top->eval();
  reset_block(3);

  struct Case {
    const char* name;
    void (*run)();
  };
  const Case cases[] = {
      {"header", case_header},
      {"reset_values", case_reset_values},
      {"access_types", case_access_types},
      {"field_mapping", case_field_mapping},
      {"pslverr", case_pslverr},
      {"lock", case_lock},
      {"status", case_status},
      {"w1c_set_wins", case_w1c},
      {"pstrb", case_pstrb},
      {"commands", case_commands},
      {"arm_pairs", case_pairs},
      {"irq_level", case_irq_level},
      {"timer_snapshot", case_timer},
      {"results", case_results},
      {"tap_reads", case_tap_reads},
      {"reset_first_access", case_reset_first_access},
      {"reset_mid_transfer", case_reset_mid_transfer},
      {"unit_ranges", case_unit_ranges},
      {"random_traffic", case_random_traffic},
  };
  int failures = 0;
  for (const Case& c : cases) {
    case_errors = 0;
    c.run();
    idle_cycles(2);
    if (context->gotError()) {
      ++case_errors;
      std::printf("  assertion failed in %s\n", c.name);
      context->gotError(false);
    }
    std::printf("%s regs.%s (seed %u)\n", case_errors ? "FAIL" : "PASS", c.name, seed);
    failures += case_errors ? 1 : 0;
    context->gotFinish(false);
  }
  top->final();
  if (failures) std::printf("regs: %d case(s) failed\n", failures);
  return failures ? 1 : 0;
}

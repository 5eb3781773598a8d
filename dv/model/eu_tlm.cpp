#include "eu_tlm.h"

#include <algorithm>

#include "eu_regs.h"

namespace eu {

namespace {

constexpr uint64_t kTimeMask = (uint64_t(1) << 40) - 1;
constexpr uint64_t kNever = UINT64_MAX;
constexpr uint32_t kRoundIrqBits = EU_IRQ_ROUND_DONE | EU_IRQ_RECORD;
constexpr uint32_t kIrqMask = 0x1FFFu | kRoundIrqBits;
constexpr uint32_t kStickyMask = 0x1Fu;
constexpr int kTapMaxWaits = 64;

// Cycle bounds of events whose latency the interface does not fix. Each is
// counted from the cycle that the unit documents for its trigger.
constexpr uint64_t kArmErrorLast = 3;     // after the first access cycle of the CTRL write
constexpr uint64_t kLateFirst = 1;        // after the late check
constexpr uint64_t kLateLast = 3;
constexpr uint64_t kDoneFirst = 1;        // after the last chip
constexpr uint64_t kDoneLast = 4;
constexpr uint64_t kCloseLast = 4;        // RX search closed by a TX start
constexpr uint64_t kCloseEventLast = 6;
constexpr uint64_t kCirClear = 4;         // CIR_BUSY after the receiver goes idle
constexpr uint64_t kPllLossLast = 3;      // after the trigger

int64_t signed40(uint64_t value) {
  value &= kTimeMask;
  return (value >> 39) ? int64_t(value) - (int64_t(1) << 40) : int64_t(value);
}

uint32_t lane_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane)
    if (strobe >> lane & 1) mask |= 0xFFu << (8 * lane);
  return mask;
}

int trit_value(uint32_t bits) {
  bits &= 3;
  return bits == 1 ? 1 : bits == 3 ? -1 : 0;
}

uint8_t chip_bits(int value) { return value > 0 ? 1 : value < 0 ? 3 : 0; }

// REGISTER MAP
enum class Kind {
  constant,
  ctrl,
  status,
  irq_status,
  irq_enable,
  sticky,
  rw,
  timer_lo,
  timer_hi,
  result,
  live,
  front,
  round_cmd,
  remote_commit,
  fifo_data,
  fifo_level
};

struct Entry {
  uint16_t address;
  Kind kind;
  uint32_t reset;
  uint32_t mask;
  bool lockable;
};

const std::vector<Entry>& register_map() {
  static const std::vector<Entry> map = [] {
    std::vector<Entry> entries = {
        {EU_REG_ID, Kind::constant, EU_BLOCK_ID, 0xFFFFFFFFu, false},
        {EU_REG_CTRL, Kind::ctrl, 0, 0x1Fu, false},
        {EU_REG_STATUS, Kind::status, 0, 0x003F073Fu, false},
        {EU_REG_IRQ_STATUS, Kind::irq_status, 0, kIrqMask, false},
        {EU_REG_IRQ_ENABLE, Kind::irq_enable, 0, kIrqMask, false},
        {EU_REG_STICKY, Kind::sticky, 0, kStickyMask, false},

        {EU_REG_FRAME_CFG, Kind::rw, EU_REG_FRAME_CFG_RESET, 0x007F07FFu, true},
        {EU_REG_PRE_LEN, Kind::rw, EU_REG_PRE_LEN_RESET, 0x00001FFFu, true},
        {EU_REG_RX_WINDOW, Kind::rw, EU_REG_RX_WINDOW_RESET, 0xFFFFFFFFu, true},
        {EU_REG_SFD_TIMEOUT, Kind::rw, EU_REG_SFD_TIMEOUT_RESET, 0x00001FFFu, true},
        {EU_REG_FRONT_CFG, Kind::rw, EU_REG_FRONT_CFG_RESET, 0x3FFF0F1Fu, true},
        {EU_REG_DRIFT, Kind::rw, EU_REG_DRIFT_RESET, 0x00FFFFFFu, true},
        {EU_REG_NCO_FREQ, Kind::rw, EU_REG_NCO_FREQ_RESET, 0x00FFFFFFu, true},
        {EU_REG_ACQ_CFG0, Kind::rw, EU_REG_ACQ_CFG0_RESET, 0x0F0FFF07u, true},
        {EU_REG_ACQ_CFG1, Kind::rw, EU_REG_ACQ_CFG1_RESET, 0x003F1F1Fu, true},
        {EU_REG_PCIR_CFG, Kind::rw, EU_REG_PCIR_CFG_RESET, 0x000000FFu, true},
        {EU_REG_SFD_CFG, Kind::rw, EU_REG_SFD_CFG_RESET, 0x0001FFFFu, true},
        {EU_REG_FP_PRE_CFG, Kind::rw, EU_REG_FP_PRE_CFG_RESET, 0x03FFFFFFu, true},
        {EU_REG_FP_PRE_TAIL, Kind::rw, EU_REG_FP_PRE_TAIL_RESET, 0x000F03FFu, true},
        {EU_REG_TX_TIME_LO, Kind::rw, 0, 0xFFFFFFFFu, true},
        {EU_REG_TX_TIME_HI, Kind::rw, 0, 0x000000FFu, true},
        {EU_REG_TX_ANT_DLY, Kind::rw, 0, 0x0000FFFFu, true},
        {EU_REG_RX_ANT_DLY, Kind::rw, 0, 0x0000FFFFu, true},
        {EU_REG_TX_LEAD, Kind::rw, EU_REG_TX_LEAD_RESET, 0x0000FFFFu, true},
        {EU_REG_TIMER_LO, Kind::timer_lo, 0, 0xFFFFFFFFu, false},
        {EU_REG_TIMER_HI, Kind::timer_hi, 0, 0x000000FFu, false},

        {EU_REG_RX_TS_LO, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_RX_TS_HI, Kind::result, 0, 0x000000FFu, false},
        {EU_REG_TX_TS_LO, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_TX_TS_HI, Kind::result, 0, 0x000000FFu, false},
        {EU_REG_PRE_FP, Kind::result, 0, 0x83FFFFFFu, false},
        {EU_REG_PRE_FP_POWER, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_PRE_PEAK_POWER, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_PRE_NOISE, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_ACQ_STATUS, Kind::live, 0, 0xFFFFFFFFu, false},
        {EU_REG_FRONT_STATUS, Kind::front, 0, 0x3Fu, false},
        {EU_REG_ACQ_EARLY, Kind::live, 0, 0x1FFu, false},

        // carrier and timing loop
        {EU_REG_LOOP_CFG, Kind::rw, EU_REG_LOOP_CFG_RESET, 0xFF0Fu, true},
        {EU_REG_LOOP_GAIN0, Kind::rw, EU_REG_LOOP_GAIN0_RESET, 0x3F3Fu, true},
        {EU_REG_LOOP_GAIN1, Kind::rw, EU_REG_LOOP_GAIN1_RESET, 0x3F3Fu, true},
        {EU_REG_LOOP_GAIN2, Kind::rw, EU_REG_LOOP_GAIN2_RESET, 0x3F3Fu, true},
        {EU_REG_LOOP_GAIN_STS, Kind::rw, EU_REG_LOOP_GAIN_STS_RESET, 0x3F3Fu, true},
        {EU_REG_LOOP_STEP, Kind::rw, EU_REG_LOOP_STEP_RESET, 0x3FFF3FFFu, true},
        {EU_REG_LOOP_RECIP, Kind::rw, EU_REG_LOOP_RECIP_RESET, 0xFFFFFFFFu, true},
        {EU_REG_LOOP_GAIN_STS1, Kind::rw, EU_REG_LOOP_GAIN_STS1_RESET, 0x3F3Fu, true},
        {EU_REG_LOOP_GAIN_STS2, Kind::rw, EU_REG_LOOP_GAIN_STS2_RESET, 0x3F3Fu, true},
        {EU_REG_LOOP_STS_STEP, Kind::rw, EU_REG_LOOP_STS_STEP_RESET, 0x3FFF3FFFu, true},
        {EU_REG_CLOCK_OFFSET, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_LOOP_FREQ, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_LOOP_STATUS, Kind::live, 0, 0xFFFF00FFu, false},

        // STS
        {EU_REG_STS_CFG, Kind::rw, 0x00400100u, 0x00FFFF17u, true},
        {EU_REG_STS_GAP, Kind::rw, 0x00000100u, 0xFFF8FFF8u, true},
        {EU_REG_FP_STS_CFG, Kind::rw, 0x002044FFu, 0x03FFFFFFu, true},
        {EU_REG_FP_STS_TAIL, Kind::rw, 0x00050000u, 0x000F03FFu, true},

        // relay
        {EU_REG_RELAY_FP_DIFF, Kind::rw, EU_REG_RELAY_FP_DIFF_RESET, 0xFFFFu, true},
        {EU_REG_RELAY_PEAK, Kind::rw, EU_REG_RELAY_PEAK_RESET, 0xFFu, true},
        {EU_REG_RELAY_EARLY, Kind::rw, EU_REG_RELAY_EARLY_RESET, 0xFFFFFFFFu, true},
        {EU_REG_RELAY_POWER, Kind::rw, EU_REG_RELAY_POWER_RESET, 0xFFFFu, true},
        {EU_REG_RELAY_GAIN, Kind::rw, EU_REG_RELAY_GAIN_RESET, 0xFFFFu, true},
        {EU_REG_RELAY_ALIAS, Kind::rw, EU_REG_RELAY_ALIAS_RESET, 0xFFFFu, true},
        {EU_REG_RELAY_SPACE, Kind::rw, EU_REG_RELAY_SPACE_RESET, 0x00FF03FFu, true},
        {EU_REG_RELAY_FLOOR, Kind::rw, EU_REG_RELAY_FLOOR_RESET, 0xFFFFFFFFu, true},
        {EU_REG_RELAY_DEPTH, Kind::rw, EU_REG_RELAY_DEPTH_RESET, 0xFFFFu, true},
        {EU_REG_RELAY_VERDICT, Kind::result, 0, 0xFFFFu, false},
        {EU_REG_RELAY_PRE_FP, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_RELAY_STS_FP, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_STS_FP, Kind::result, 0, 0x83FFFFFFu, false},
        {EU_REG_STS_FP_POWER, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_STS_PEAK_POWER, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_STS_NOISE, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_STS_TS_LO, Kind::result, 0, 0xFFFFFFFFu, false},
        {EU_REG_STS_TS_HI, Kind::result, 0, 0xFFu, false},

        // round controller
        {EU_REG_ROUND_CFG, Kind::rw, 0, 0x00000717u, true},
        {EU_REG_ROUND_CMD, Kind::round_cmd, 0, 0, false},
        {EU_REG_ROUND_STATUS, Kind::result, 0, 0xFF07FFF1u, false},
        {EU_REG_ROUND_NUM, Kind::rw, 0, 0xFFu, false},
        {EU_REG_ROUND_TIME_LO, Kind::rw, 0, 0xFFFFFFFFu, false},
        {EU_REG_ROUND_TIME_HI, Kind::rw, 0, 0xFFu, false},
        {EU_REG_RESP_OFFSET, Kind::rw, 0, 0xFFFFFFFFu, false},
        {EU_REG_SLOT_SPACING, Kind::rw, 0, 0xFFFFFFFFu, false},
        {EU_REG_FINAL_OFFSET, Kind::rw, 0, 0xFFFFFFFFu, false},
        {EU_REG_RX_LEAD, Kind::rw, 0, 0xFFFFFFFFu, false},
        {EU_REG_REMOTE_R_LO, Kind::rw, 0, 0xFFFFFFFFu, false},
        {EU_REG_REMOTE_R_HI, Kind::rw, 0, 0xFFu, false},
        {EU_REG_REMOTE_D_LO, Kind::rw, 0, 0xFFFFFFFFu, false},
        {EU_REG_REMOTE_D_HI, Kind::rw, 0, 0xFFu, false},
        {EU_REG_REMOTE_COMMIT, Kind::remote_commit, 0, 0, false},
        {EU_REG_REMOTE_STATUS, Kind::result, 0, 0xFFu, false},

        // result FIFO
        {EU_REG_FIFO_DATA, Kind::fifo_data, 0, 0xFFFFFFFFu, false},
        {EU_REG_FIFO_LEVEL, Kind::fifo_level, 0, EU_FIFO_LEVEL_MASK, false},
    };
    for (unsigned w = 0; w < EU_CODE_WORDS; ++w)
      entries.push_back({uint16_t(EU_REG_CODE(w)), Kind::rw, 0, 0xFFFFFFFFu, true});
    for (unsigned w = 0; w < EU_SFD_PATTERN_WORDS; ++w)
      entries.push_back({uint16_t(EU_REG_SFD_PATTERN(w)), Kind::rw, 0, 0xFFFFFFFFu, true});
    for (unsigned w = 0; w < EU_STS_CTR_WORDS; ++w)
      entries.push_back({uint16_t(EU_REG_STS_CTR(w)), Kind::rw, 0, 0xFFFFFFFFu, true});
    return entries;
  }();
  return map;
}

const Entry* find_entry(uint16_t address) {
  static const std::vector<const Entry*> table = [] {
    std::vector<const Entry*> words(0x800 / 4, nullptr);
    for (const Entry& entry : register_map()) words[entry.address / 4] = &entry;
    return words;
  }();
  if (address & 3 || address >= 0x800) return nullptr;
  return table[address / 4];
}

bool in_range(uint16_t address, uint16_t first, uint16_t last) { return address >= first && address <= last; }

TlmAnswer refused() {
  TlmAnswer answer;
  answer.slverr = true;
  return answer;
}

}  // namespace

// SETUP

TlmModel::TlmModel() : regs_(0x800 / 4, 0) { reset_registers(); }

void TlmModel::reset_registers() {
  std::fill(regs_.begin(), regs_.end(), 0u);
  for (const Entry& entry : register_map()) regs_[entry.address / 4] = entry.reset;
  timer_stage_lo_ = 0;
  timer_stage_hi_ = 0;
  timer_snapshot_ = 0;
  key_ = {};
  key_written_ = {};
  tx_ts_ = 0;
  tx_ts_known_ = true;
  tx_ts_first_ = tx_ts_last_ = 0;
  tx_ts_next_ = 0;
  tx_ts_next_certain_ = true;
  irq_one_ = 0;
  irq_x_ = 0;
  windows_.clear();
  pulse_now_ = 0;
  sample_ = Sample{};
  answer_ = TlmAnswer{};
  tx_ = Tx{};
  rx_ = Rx{};
  counter_ = 0;
  pll_sync_ = {};
}

uint32_t TlmModel::reg(uint16_t address) const { return regs_[(address & 0x7FC) / 4]; }

bool TlmModel::pair_legal(uint32_t frame_cfg) {
  const int length = int(frame_cfg & 0xFF);
  const int delta_log2 = int(frame_cfg >> 8 & 7);
  return length >= 15 && length <= 128 && delta_log2 >= 1 && delta_log2 <= 5 && (length << delta_log2) <= 512;
}

uint64_t TlmModel::span_chips() const {
  const uint32_t frame = reg(EU_REG_FRAME_CFG);
  const uint64_t length = frame & 0xFF;
  const uint64_t delta = uint64_t(1) << (frame >> 8 & 7);
  const uint64_t sfd = frame >> 16 & 0x7F;
  const uint64_t pre = reg(EU_REG_PRE_LEN) & 0x1FFF;
  return (pre + sfd) * length * delta;
}

uint64_t TlmModel::sts_chips_count() const {
  const uint32_t cfg = reg(EU_REG_STS_CFG);
  const uint32_t gap = reg(EU_REG_STS_GAP);
  const uint64_t segs = cfg & 7;
  if (segs == 0) return 0;
  return uint64_t(gap & 0xFFF8) + segs * (cfg >> 8 & 0xFF) * 1024 + (segs - 1) * (gap >> 16 & 0xFFF8);
}

bool TlmModel::key_valid() const {
  return key_written_[0] && key_written_[1] && key_written_[2] && key_written_[3];
}

// A start with an STS needs a legal layout and a valid key. A layout with
// SEGS at zero is not checked, because no STS follows.
bool TlmModel::sts_ready() const {
  const uint32_t cfg = reg(EU_REG_STS_CFG);
  const uint32_t segs = cfg & 7;
  if (segs == 0) return true;
  const uint32_t kchips = cfg >> 8 & 0xFF;
  const uint32_t gap0 = reg(EU_REG_STS_GAP) & 0xFFF8;
  return segs <= 4 && kchips >= 1 && kchips <= 128 && gap0 >= 256 && key_valid();
}

// EVENT WINDOWS

void TlmModel::raise(uint32_t mask, uint64_t first, uint64_t last, bool maybe) {
  windows_.push_back(Window{mask, first, last, maybe});
}

uint32_t TlmModel::irq_unknown_now() const {
  uint32_t unknown = irq_x_;
  for (const Window& window : windows_)
    if (window.first <= now_ && now_ <= window.last) unknown |= window.mask;
  return unknown & ~irq_one_;
}

void TlmModel::settle_windows() {
  std::vector<Window> open;
  for (const Window& window : windows_) {
    if (window.last < now_) {
      if (window.maybe)
        irq_x_ |= window.mask & ~irq_one_;
      else
        irq_one_ |= window.mask;
    } else {
      open.push_back(window);
    }
  }
  windows_.swap(open);
  irq_x_ &= ~irq_one_;
}

TlmWord TlmModel::irq_status() const {
  TlmWord word;
  const uint32_t unknown = irq_unknown_now();
  word.value = irq_one_ & ~unknown;
  word.known = ~unknown;
  return word;
}

// BUSY AND LOCK

bool TlmModel::tx_busy_known(bool& busy) const {
  switch (tx_.phase) {
    case TxPhase::idle:
      busy = false;
      return true;
    case TxPhase::ending:
      if (now_ >= tx_.end_first && now_ <= tx_.end_last) return false;
      busy = now_ < tx_.end_first;
      return true;
    default:
      busy = true;
      return true;
  }
}

bool TlmModel::rx_busy_known(bool& busy) const {
  if (!rx_.searching) {
    busy = false;
    return true;
  }
  if (now_ >= rx_.end_first && now_ <= rx_.end_last) return false;
  busy = now_ < rx_.end_first;
  return true;
}

bool TlmModel::busy_known(bool& busy) const {
  bool tx = false;
  bool rx = false;
  const bool tx_known = tx_busy_known(tx);
  const bool rx_known = rx_busy_known(rx);
  if ((tx_known && tx) || (rx_known && rx)) {
    busy = true;
    return true;
  }
  if (!tx_known || !rx_known || now_ < rx_.cir_clear) return false;
  busy = false;
  return true;
}

bool TlmModel::locked_known(bool& locked) const { return busy_known(locked); }

TlmWord TlmModel::status() const {
  TlmWord word;
  bool rx = false;
  bool tx = false;
  const bool rx_known = rx_busy_known(rx);
  const bool tx_known = tx_busy_known(tx);
  bool locked = false;
  const bool locked_is_known = locked_known(locked);
  word.value = (rx ? EU_STATUS_RX_BUSY : 0u) | (tx ? EU_STATUS_TX_BUSY : 0u) |
               (pll_sync_[1] ? EU_STATUS_PLL_LOCKED : 0u) | (locked ? EU_STATUS_LOCKED : 0u) |
               (key_valid() ? EU_STATUS_KEY_VALID : 0u) |
               (rx ? uint32_t(EU_RX_SEARCH) << EU_STATUS_RX_STATE_SHIFT : 0u);
  word.known = 0xFFFFFFFFu;
  if (!rx_known) word.known &= ~(EU_STATUS_RX_BUSY | EU_STATUS_RX_STATE_MASK);
  if (!tx_known) word.known &= ~EU_STATUS_TX_BUSY;
  if (!locked_is_known) word.known &= ~EU_STATUS_LOCKED;

  // CIR_BUSY runs from the arm to the end of the first-path job. On an idle
  // channel no job runs, so the bit is left open while the receiver is armed
  // and must be clear a few cycles after.
  if (rx_.searching || now_ < rx_.cir_clear) word.known &= ~EU_STATUS_CIR_BUSY;
  return word;
}

bool TlmModel::settled(int ahead) const {
  const uint64_t last = now_ + uint64_t(ahead);
  auto overlaps = [&](uint64_t first, uint64_t end) { return first <= last && end >= now_; };
  if (tx_.phase == TxPhase::checking) return false;
  if (tx_.phase == TxPhase::ending && overlaps(tx_.end_first, tx_.end_last)) return false;
  if (tx_.phase == TxPhase::sending && overlaps(tx_.last_cycle, tx_.end_last)) return false;
  if (rx_.searching && rx_.end_first != kNever && overlaps(rx_.end_first, rx_.end_last)) return false;
  if (rx_.searching && rx_.timeout_cycle != kNever && overlaps(rx_.timeout_cycle, rx_.timeout_cycle + 3))
    return false;
  if (rx_.cir_clear > now_) return false;
  if (tx_.phase == TxPhase::waiting && rx_.searching && overlaps(tx_.start_cycle, tx_.start_cycle + 1))
    return false;
  for (const Window& window : windows_)
    if (overlaps(window.first, window.last)) return false;
  if (!pll_sync_[0] || !pll_sync_[1]) return false;
  if (pulse_now_) return false;
  return true;
}

// PORTS

TlmPorts TlmModel::ports() const {
  TlmPorts ports;
  if (!reset_seen_) {
    ports.tx_known = ports.irq_known = ports.rx_known = false;
    return ports;
  }

  // TRANSMIT
  if ((tx_.phase == TxPhase::sending || tx_.phase == TxPhase::ending) && now_ >= tx_.first_cycle &&
      now_ <= tx_.last_cycle) {
    ports.tx_en = true;
    // After a lock loss the port may drop one cycle ahead of the model.
    if (!pll_sync_[0] || !pll_sync_[1]) ports.tx_known = false;
    for (int lane = 0; lane < 2; ++lane) {
      const int64_t chip = 2 * int64_t(now_ - tx_.first_cycle) + lane - tx_.lane;
      if (chip >= 0 && chip < int64_t(tx_.chips.size()))
        ports.tx_chip |= uint8_t(chip_bits(tx_.chips[size_t(chip)]) << (2 * lane));
    }
  }

  // INTERRUPT
  const TlmWord status = irq_status();
  const uint32_t enable = reg(EU_REG_IRQ_ENABLE);
  if (status.value & status.known & enable) {
    ports.irq = true;
  } else if (~status.known & enable & kIrqMask) {
    ports.irq_known = false;
  }

  // RECEIVER ENABLE
  bool rx = false;
  ports.rx_known = rx_busy_known(rx);
  ports.rx_en = rx;
  return ports;
}

// APB

TlmAnswer TlmModel::answer(const TlmTransfer& transfer) const {
  const uint16_t address = transfer.address;
  const bool tap_pre = in_range(address, EU_TAP_WINDOW_BASE, EU_TAP_WINDOW_END);
  const bool tap_sts = in_range(address, EU_STS_TAP_WINDOW_BASE, EU_STS_TAP_WINDOW_END);

  // TAP WINDOWS
  if (tap_pre || tap_sts) {
    TlmAnswer answer;
    answer.max_waits = kTapMaxWaits;
    if (transfer.write || (address & 3)) {
      answer.slverr = true;
      return answer;
    }
    answer.min_waits = kRegisterWaits + 1;
    answer.shape = tap_pre ? TlmShape::tap28 : TlmShape::tap25;
    answer.data.known = 0;
    // The correlator can own the RAM only while a frame is received.
    if (rx_.searching || now_ < rx_.cir_clear) answer.slverr_known = false;
    return answer;
  }

  if (address & 3) return refused();

  // KEY RANGE
  if (in_range(address, EU_REG_KEY_BASE, 0x05FF)) {
    if (address > EU_REG_KEY(3) || (transfer.prot & 2)) return refused();
    TlmAnswer answer;
    answer.data.value = 0;
    if (transfer.write) {
      answer.slverr_known = sample_.locked_known;
      answer.slverr = sample_.locked_known && sample_.locked;
    }
    return answer;
  }

  const Entry* entry = find_entry(address);
  if (!entry) return refused();

  TlmAnswer answer;
  if (transfer.write) {
    switch (entry->kind) {
      case Kind::constant:
      case Kind::status:
      case Kind::result:
      case Kind::live:
      case Kind::front:
      case Kind::fifo_data:
      case Kind::fifo_level:
        answer.slverr = true;
        return answer;
      default:
        break;
    }
    if (entry->lockable) {
      answer.slverr_known = sample_.locked_known;
      answer.slverr = sample_.locked_known && sample_.locked;
    }
    return answer;
  }

  switch (entry->kind) {
    case Kind::constant:
    case Kind::irq_enable:
    case Kind::rw:
      answer.data.value = regs_[address / 4];
      break;
    case Kind::ctrl:
    case Kind::live:
    case Kind::round_cmd:
    case Kind::remote_commit:
    case Kind::fifo_level:
      answer.data.value = 0;
      break;
    case Kind::fifo_data:
      answer.slverr = true;
      break;
    case Kind::sticky:
      answer.data.value = 0;
      break;
    case Kind::status:
      answer.data = status();
      break;
    case Kind::irq_status:
      answer.data = irq_status();
      break;
    case Kind::timer_lo:
      answer.data.value = uint32_t(counter_);
      break;
    case Kind::timer_hi:
      answer.data.value = timer_snapshot_;
      break;
    case Kind::front:
      answer.shape = TlmShape::agc;
      answer.data.known = ~0x3Fu;
      break;
    case Kind::result:
      if (address == EU_REG_TX_TS_LO || address == EU_REG_TX_TS_HI) {
        const bool open = !tx_ts_known_ || (tx_ts_last_ && now_ >= tx_ts_first_ && now_ <= tx_ts_last_);
        answer.data.value = address == EU_REG_TX_TS_LO ? uint32_t(tx_ts_) : uint32_t(tx_ts_ >> 32) & 0xFF;
        if (open) answer.data.known = address == EU_REG_TX_TS_LO ? 0u : ~0xFFu;
      } else if (address == EU_REG_REMOTE_STATUS) {
        answer.data.value = regs_[address / 4];
      } else {
        answer.data.value = 0;
      }
      break;
  }
  return answer;
}

void TlmModel::write_register(uint16_t address, uint32_t data, uint32_t lanes) {
  const Entry* entry = find_entry(address);
  if (!entry) return;
  uint32_t& word = regs_[address / 4];
  word = ((word & ~lanes) | (data & lanes)) & entry->mask;
}

void TlmModel::setup(const TlmTransfer&) {
  sample_.locked_known = locked_known(sample_.locked);
  sample_.busy_known = busy_known(sample_.busy);
  sample_.tx_busy_known = tx_busy_known(sample_.tx_busy);
}

TlmAnswer TlmModel::access(const TlmTransfer& transfer) {
  answer_ = answer(transfer);
  access_cycle_ = now_;
  access_counter_ = counter_;
  return answer_;
}

// The write took effect at the edge that ended the first access cycle. Only
// the command pulses and the W1C clears show when, and both are placed by
// that cycle here.
void TlmModel::complete(const TlmTransfer& transfer, bool slverr_seen) {
  const bool refused = answer_.slverr_known ? answer_.slverr : slverr_seen;
  if (refused) return;
  const uint16_t address = transfer.address;
  const uint32_t lanes = lane_mask(transfer.strobe);

  if (!transfer.write) {
    if (address == EU_REG_TIMER_LO) timer_snapshot_ = uint32_t(access_counter_ >> 32) & 0xFF;
    return;
  }

  if (in_range(address, EU_REG_KEY_BASE, EU_REG_KEY(3))) {
    const int word = (address - EU_REG_KEY_BASE) / 4;
    key_[size_t(word)] = (key_[size_t(word)] & ~lanes) | (transfer.data & lanes);
    key_written_[size_t(word)] = true;
    return;
  }

  const Entry* entry = find_entry(address);
  if (!entry) return;
  switch (entry->kind) {
    case Kind::ctrl:
      command(transfer.data & lanes & 0x1F);
      break;
    case Kind::irq_status: {
      // An event in the cycle of the clear still sets the bit.
      const uint32_t clear = transfer.data & lanes & kIrqMask;
      irq_one_ &= ~clear;
      irq_x_ &= ~clear;
      std::vector<Window> open;
      for (Window window : windows_) {
        const uint32_t hit = window.mask & clear;
        if (hit && window.last <= access_cycle_) continue;
        if (hit && window.first <= access_cycle_) {
          irq_x_ |= hit;
          window.maybe = true;
        }
        open.push_back(window);
      }
      windows_.swap(open);
      break;
    }
    case Kind::sticky:
      break;
    case Kind::round_cmd:
      round_command(transfer.data & lanes & (EU_ROUND_CMD_START | EU_ROUND_CMD_ABORT));
      break;
    case Kind::remote_commit: {
      const uint32_t bits = transfer.data & lanes;
      const uint32_t slot = 1u << (bits & EU_REMOTE_COMMIT_SLOT_MASK);
      uint32_t& valid = regs_[EU_REG_REMOTE_STATUS / 4];
      if (bits & (EU_REMOTE_COMMIT_R_VALID | EU_REMOTE_COMMIT_D_VALID))
        valid |= slot;
      else
        valid &= ~slot;
      break;
    }
    case Kind::timer_lo:
      timer_stage_lo_ = (timer_stage_lo_ & ~lanes) | (transfer.data & lanes);
      break;
    case Kind::timer_hi:
      timer_stage_hi_ = ((timer_stage_hi_ & ~lanes) | (transfer.data & lanes)) & 0xFF;
      break;
    default:
      write_register(address, transfer.data, lanes);
      break;
  }
}

// COMMANDS

// Called in the completing cycle of a CTRL write, where the accepted commands
// pulse. The decisions use the busy state of the setup cycle.
void TlmModel::command(uint32_t bits) {
  const bool abort = bits & (EU_CTRL_ABORT | EU_CTRL_ZEROIZE);
  const bool busy = sample_.busy;
  const bool tx_busy = sample_.tx_busy;
  if ((!sample_.busy_known && (bits & (EU_CTRL_RX_START | EU_CTRL_TIMER_LOAD))) ||
      (!sample_.tx_busy_known && (bits & EU_CTRL_TX_START)))
    undecided_ = true;
  const bool legal = pair_legal(reg(EU_REG_FRAME_CFG));
  bool arm_error = false;
  uint32_t pulse = bits & (EU_CTRL_ABORT | EU_CTRL_ZEROIZE);

  if ((bits & EU_CTRL_RX_START) && !abort) {
    if (legal && !busy && sts_ready())
      pulse |= EU_CTRL_RX_START;
    else
      arm_error = true;
  }
  if ((bits & EU_CTRL_TX_START) && !abort) {
    if (legal && !tx_busy && sts_ready())
      pulse |= EU_CTRL_TX_START;
    else
      arm_error = true;
  }
  if (bits & EU_CTRL_TIMER_LOAD) {
    if (!busy)
      pulse |= EU_CTRL_TIMER_LOAD;
    else
      arm_error = true;
  }
  if (arm_error) raise(EU_IRQ_ARM_ERROR, access_cycle_ + 1, access_cycle_ + kArmErrorLast);
  pulse_now_ |= pulse;
}

// The model follows no round, so an accepted START leaves it behind the
// block and is flagged. ABORT of an idle round does nothing.
void TlmModel::round_command(uint32_t bits) {
  if (!(bits & EU_ROUND_CMD_START) || (bits & EU_ROUND_CMD_ABORT)) return;
  if (!sample_.busy_known) undecided_ = true;
  const bool refuse =
      sample_.busy || !pair_legal(reg(EU_REG_FRAME_CFG)) || reg(EU_REG_RX_WINDOW) == 0 || !sts_ready();
  if (refuse)
    raise(EU_IRQ_ARM_ERROR, access_cycle_ + 1, access_cycle_ + kArmErrorLast);
  else
    undecided_ = true;
}

// Events of the ended frame that would show two or more cycles after the
// pulse are dropped, and those that may already be on their way stay open.
void TlmModel::cancel_events(uint32_t mask, uint64_t pulse) {
  std::vector<Window> open;
  for (Window window : windows_) {
    if (window.mask & mask) {
      if (window.first >= pulse + 2) continue;
      if (window.last >= pulse + 1) window.maybe = true;
    }
    open.push_back(window);
  }
  windows_.swap(open);
}

void TlmModel::end_tx(uint64_t pulse) {
  cancel_events(EU_IRQ_TX_DONE | EU_IRQ_TX_LATE, pulse);
  if (tx_ts_last_) {
    if (tx_ts_first_ < pulse + 2) tx_ts_known_ = false;
    tx_ts_last_ = 0;
  }
  if (tx_.phase != TxPhase::idle) tx_ = Tx{};
}

void TlmModel::end_rx(uint64_t pulse) {
  cancel_events(EU_IRQ_RX_TIMEOUT, pulse);
  if (rx_.searching) {
    rx_.searching = false;
    rx_.cir_clear = pulse + 1 + kCirClear;
  }
}

std::vector<int8_t> TlmModel::frame_chips() const {
  const uint32_t frame = reg(EU_REG_FRAME_CFG);
  const int length = int(frame & 0xFF);
  const int delta = 1 << (frame >> 8 & 7);
  const int sfd_len = int(frame >> 16 & 0x7F);
  const int pre_syms = int(reg(EU_REG_PRE_LEN) & 0x1FFF);
  std::vector<int> code(static_cast<size_t>(length));
  for (int j = 0; j < length; ++j) code[size_t(j)] = trit_value(reg(uint16_t(EU_REG_CODE(j / 16))) >> (2 * (j % 16)));
  std::vector<int> pattern(static_cast<size_t>(sfd_len));
  for (int s = 0; s < sfd_len; ++s)
    pattern[size_t(s)] = trit_value(reg(uint16_t(EU_REG_SFD_PATTERN(s / 16))) >> (2 * (s % 16)));

  std::vector<int8_t> chips;
  chips.reserve(span_chips() + sts_chips_count());
  for (int symbol = 0; symbol < pre_syms + sfd_len; ++symbol) {
    const int sign = symbol < pre_syms ? 1 : pattern[size_t(symbol - pre_syms)];
    for (int j = 0; j < length; ++j) {
      chips.push_back(int8_t(code[size_t(j)] * sign));
      chips.insert(chips.end(), size_t(delta - 1), int8_t(0));
    }
  }

  const uint32_t cfg = reg(EU_REG_STS_CFG);
  if (cfg & 7) {
    StsFormat layout;
    layout.segs = int(cfg & 7);
    layout.spacing8 = (cfg >> 4) & 1;
    layout.seg_kchips = int(cfg >> 8 & 0xFF);
    layout.margin = int(cfg >> 16 & 0xFF);
    layout.gap0 = reg(EU_REG_STS_GAP) & 0xFFFF;
    layout.gap = reg(EU_REG_STS_GAP) >> 16;
    StsSecret secret;
    for (int w = 0; w < 4; ++w) {
      secret.key[size_t(w)] = key_[size_t(w)];
      secret.counter[size_t(w)] = reg(uint16_t(EU_REG_STS_CTR(w)));
    }
    const Trits sts = sts_chips(layout, sts_polarities(secret, layout.pulses()));
    chips.insert(chips.end(), sts.begin(), sts.end());
  }
  return chips;
}

// The frame is taken from the registers in the pulse cycle. They are locked
// from the next cycle on, so this is what the transmitter sends.
void TlmModel::arm_tx() {
  tx_ = Tx{};
  tx_.phase = TxPhase::checking;
  tx_.pulse = now_;
  const uint64_t time = (uint64_t(reg(EU_REG_TX_TIME_HI) & 0xFF) << 32) | reg(EU_REG_TX_TIME_LO);
  tx_.rmarker = time & kTimeMask & ~uint64_t(0x7F);
  const uint64_t first_chip = (tx_.rmarker - 128 * span_chips()) & kTimeMask;
  tx_.start = (first_chip - 256 * 3) & kTimeMask;
  tx_.chips = frame_chips();
}

void TlmModel::late_check() {
  const uint64_t lead = reg(EU_REG_TX_LEAD) & 0xFFFF;
  const int64_t margin = signed40(tx_.start - counter_ - 256 * lead);
  if (margin < 0) {
    ++stats_.tx_late;
    tx_.late = true;
    tx_.phase = TxPhase::ending;
    tx_.first_cycle = tx_.last_cycle = 0;
    tx_.chips.clear();
    tx_.end_first = now_ + kLateFirst;
    tx_.end_last = now_ + kLateLast;
    raise(EU_IRQ_TX_LATE | EU_IRQ_TX_DONE, tx_.end_first, tx_.end_last);
    return;
  }
  const uint64_t cycles = ((tx_.start >> 8) - (counter_ >> 8)) & 0xFFFFFFFFu;
  tx_.start_cycle = now_ + cycles;
  tx_.first_cycle = tx_.start_cycle + 3;
  tx_.lane = int(tx_.start >> 7 & 1);
  const uint64_t chips = tx_.chips.size();
  tx_.last_cycle = tx_.first_cycle + (uint64_t(tx_.lane) + chips - 1) / 2;
  tx_.end_first = tx_.last_cycle + kDoneFirst;
  tx_.end_last = tx_.last_cycle + kDoneLast;
  tx_.phase = TxPhase::waiting;
  ++stats_.tx_sent;
  if (reg(EU_REG_STS_CFG) & 7) ++stats_.tx_sts;
  if ((tx_.start & kTimeMask) < counter_ || tx_.rmarker < tx_.start) ++stats_.tx_wrap;
  if (tx_.lane) ++stats_.tx_odd;
  raise(EU_IRQ_TX_DONE, tx_.end_first, tx_.end_last);
  tx_ts_next_ = (tx_.rmarker + (reg(EU_REG_TX_ANT_DLY) & 0xFFFF)) & kTimeMask;
  tx_ts_next_certain_ = true;
  tx_ts_first_ = tx_.end_first;
  tx_ts_last_ = tx_.end_last;
}

// CLOCK

void TlmModel::step(bool rst_n, bool pll_lock) {
  if (!rst_n) {
    if (!in_reset_) ++stats_.resets;
    reset_registers();
    reset_seen_ = true;
    in_reset_ = true;
    ++now_;
    return;
  }
  in_reset_ = false;

  // COMMAND PULSES
  const uint32_t pulse = pulse_now_;
  pulse_now_ = 0;
  bool loading = false;
  const bool abort = pulse & (EU_CTRL_ABORT | EU_CTRL_ZEROIZE);
  if (abort) {
    if (tx_.phase != TxPhase::idle || rx_.searching) ++stats_.frames_aborted;
    end_tx(now_);
    end_rx(now_);
  }
  if (pulse & EU_CTRL_ZEROIZE) {
    key_ = {};
    key_written_ = {};
  }
  if (pulse & EU_CTRL_TIMER_LOAD) loading = true;
  if (pulse & EU_CTRL_RX_START) {
    if (pll_sync_[1]) {
      rx_ = Rx{};
      rx_.searching = true;
      ++stats_.rx_armed;
      const uint64_t window = reg(EU_REG_RX_WINDOW);
      rx_.timeout_cycle = window ? now_ + window : kNever;
    } else {
      raise(EU_IRQ_PLL_LOSS, now_ + 2, now_ + kPllLossLast);
    }
  }
  if (pulse & EU_CTRL_TX_START) arm_tx();

  // PLL LOSS
  // The synchronized lock ends any frame, after ABORT in priority. A TX ended
  // by it sets PLL_LOSS and TX_DONE.
  if (!pll_sync_[1] && !abort) {
    if (tx_.phase != TxPhase::idle || rx_.searching) ++stats_.pll_losses;
    if (rx_.searching) {
      end_rx(now_);
      raise(EU_IRQ_PLL_LOSS, now_ + 2, now_ + kPllLossLast);
    }
    if (tx_.phase != TxPhase::idle && tx_.phase != TxPhase::ending) {
      end_tx(now_);
      raise(EU_IRQ_PLL_LOSS | EU_IRQ_TX_DONE, now_ + 2, now_ + kPllLossLast);
    } else if (tx_.phase == TxPhase::ending) {
      // The last chip has left, so the unit may already be idle.
      for (Window& window : windows_)
        if (window.mask & (EU_IRQ_TX_DONE | EU_IRQ_TX_LATE)) window.maybe = true;
      raise(EU_IRQ_PLL_LOSS | EU_IRQ_TX_DONE, now_ + 2, now_ + kPllLossLast, true);
      if (tx_ts_last_) tx_ts_next_certain_ = false;
    }
  }

  // TRANSMIT
  if (tx_.phase == TxPhase::checking && now_ == tx_.pulse + 3) late_check();
  if (tx_.phase == TxPhase::waiting && now_ == tx_.start_cycle) {
    tx_.phase = TxPhase::sending;
    // A search still open when the TX starts is closed with RX timeout status.
    if (rx_.searching && (rx_.end_first == kNever)) {
      rx_.end_first = now_ + 1;
      rx_.end_last = now_ + kCloseLast;
      rx_.timeout_cycle = kNever;
      raise(EU_IRQ_RX_TIMEOUT, now_ + 1, now_ + kCloseEventLast);
    }
  }
  if (tx_.phase == TxPhase::sending && now_ >= tx_.last_cycle) tx_.phase = TxPhase::ending;

  // RECEIVE
  if (rx_.searching && now_ == rx_.timeout_cycle) {
    rx_.end_first = now_ + 1;
    rx_.end_last = now_;
    rx_.timeout_cycle = kNever;
    ++stats_.rx_timeout;
    raise(EU_IRQ_RX_TIMEOUT, now_ + 2, now_ + 3);
  }

  // COUNTER AND SYNCHRONIZER
  if (loading)
    counter_ = ((uint64_t(timer_stage_hi_ & 0xFF) << 32) | (timer_stage_lo_ & 0xFFFFFF00u)) & kTimeMask;
  else
    counter_ = (counter_ + 256) & kTimeMask;
  pll_sync_[1] = pll_sync_[0];
  pll_sync_[0] = pll_lock;

  ++now_;

  // SETTLED WINDOWS
  settle_windows();
  if (tx_.phase == TxPhase::ending && now_ > tx_.end_last) {
    tx_.phase = TxPhase::idle;
    tx_.chips.clear();
  }
  if (tx_ts_last_ && now_ > tx_ts_last_) {
    tx_ts_ = tx_ts_next_;
    tx_ts_known_ = tx_ts_next_certain_;
    tx_ts_last_ = 0;
  }
  if (rx_.searching && now_ > rx_.end_last) {
    rx_.searching = false;
    rx_.cir_clear = rx_.end_last + kCirClear;
  }
}

}  // namespace eu

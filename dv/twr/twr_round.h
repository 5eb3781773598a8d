#pragma once

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "twr_bench.h"

namespace eu {

constexpr uint64_t kWatchdogCycles = 4000000;
constexpr double kPicoPerUnit = 15.65;
constexpr double kSpeedOfLight = 299792458.0;
constexpr uint32_t kFixedGainFrontCfg = 0x20100608;  // AGC off at code 32, other fields at reset
constexpr uint32_t kLoopRecip8GHz = 0x3CF00000;       // 487.5, u11.21
constexpr uint32_t kAntennaDelay = 768;               // units, also the modelled chain delay
constexpr uint32_t kRecordLimitCycles = 6000;         // target 4
constexpr uint32_t kRangingLimitCycles = 2000;
constexpr int64_t kWindowSlackCycles = 4;  // command pipeline between the counter compare and rx_en
constexpr uint32_t kFrameIrqs = EU_IRQ_TX_DONE | EU_IRQ_TX_LATE | EU_IRQ_CIR_DONE | EU_IRQ_RELAY_DONE |
                                EU_IRQ_RX_TIMEOUT | EU_IRQ_SFD_TIMEOUT | EU_IRQ_SAMPLE_GAP | EU_IRQ_PLL_LOSS |
                                EU_IRQ_ARM_ERROR | kIrqRoundDone;

// Target 1 allows 60 ps RMS on one RX timestamp. DS-TWR takes
// (e1 + 2 e2 + e3) / 4 of the three RX errors, 0.61 of one error RMS, and a
// round passes within four times that plus a unit for the rounding and the
// chain delay taken on a nominal clock. The single-sided ToF takes
// (e1 + e2) / 2, 0.71 of one error, plus D times the 0.2 ppm of target 2
// over two.
constexpr double kTimestampRmsUnits = 60.0 / kPicoPerUnit;
constexpr double kDsToleranceUnits = 4.0 * 0.612 * kTimestampRmsUnits + 1.0;
constexpr double kSsToleranceUnits = 4.0 * 0.707 * kTimestampRmsUnits + 1.0;
constexpr double kOffsetTargetPpm = 0.2;

struct FrameLayout {
  int code_len = 63;
  int delta_log2 = 1;
  int pre_syms = 64;
  int sfd_len = 16;
  StsLayout sts{1, false, 1, 256, 0};

  int sym_samples() const { return 2 * code_len * (1 << delta_log2); }
  uint64_t span_cycles() const { return uint64_t(pre_syms + sfd_len) * uint64_t(code_len << delta_log2) / 2; }
  uint64_t sts_cycles() const { return uint64_t(sts.chips()) / 2; }
  std::string name() const {
    return std::to_string(code_len) + "_" + std::to_string(1 << delta_log2) + "_s" + std::to_string(sts.segs) + "x" +
           std::to_string(sts.seg_kchips);
  }
};

// Settings of the first-path engines and the relay checker. Runs are those
// of the STS top-level runs with the relay checker at reset. Longest puts
// the back-search bound and every relay read count at its most, and
// LongestTails also the tails of both first-path jobs, which can leave the
// STS job without a path and so with fewer reads.
enum class Settings { Runs, Longest, LongestTails };

// What a case does to a round
struct RoundPlan {
  FrameLayout layout;
  int slots = 1;
  std::vector<double> ppm;       // per instance, initiator first
  std::vector<double> distance;  // metres per responder
  bool multipath = true;
  int rounds = 1;
  uint8_t first_round = 0x21;
  bool near_wrap = false;      // a counter wrap inside the first round
  int muted_slot = -1;         // first round: the Response never arrives
  int false_slot = -1;         // first round: a preamble burst ahead of the Response
  int sfd_timeout_slot = -1;   // first round: only a preamble with no SFD in the slot
  bool stale_remote = false;   // first round: the responder holds a set of an earlier round, and the
                               // initiator gets one after the second START
  bool replace_remote = false; // with stale_remote: the right set replaces it during the round
  bool final_late = false;     // first round: FINAL_OFFSET puts the Final inside the last Response
  int late_slot = -1;          // first round: that responder's RESP_OFFSET makes its Response late
  bool commit_responder = true;
  bool commit_initiator = true;   // D before the Final
  bool ranging_after = true;      // Rb and Db after the round
  uint32_t sfd_timeout = 96;
  bool sts_phase = true;  // LOOP_CFG.STS_ENABLE
  bool loop = true;       // LOOP_CFG.ENABLE and DRIFT_TRACK
  Settings settings = Settings::Runs;  // first-path engine and relay checker
  int instances = 0;  // fewer than the slots plus one for cases that run a side alone
  uint64_t seed = 1;
};

struct SlotTruth {
  double tof_units = 0;    // one-way flight, antenna to antenna
  double offset_ppm = 0;   // responder against initiator
};

// Per instance state of one round
struct NodeRun {
  bool responder = false;
  int slot = 0;
  RoundSchedule schedule;
  RoundTrace trace;
  std::array<RemoteSet, kRoundSlotsMax> remote{};
  bool late_commit = false;  // responder: the set came after its round record
  RemoteSet late_remote;
  std::vector<uint64_t> tx_ts;
  int rx_frames = 0;
  int pending_slot = -1;  // slot of the RX frame just completed
  bool cir_pending = false;
  bool verdict_pending = false;  // a frame without an STS has its verdict ahead of CIR_DONE
  bool irq_high = false;
  uint64_t irq_rise = 0;  // cycle
  uint32_t events = 0;  // every interrupt seen in the round
  std::vector<std::pair<uint64_t, uint64_t>> windows;  // rx_en high, first and last cycle
  int last_index = 0;
  bool last_phase = false;
  bool round_done = false;
  uint64_t record_irq_cycle = 0;
  bool record_irq = false;
  uint64_t last_frame_end = 0;  // cycle
  uint64_t last_push_cycle = 0;
  CounterBlock counter{};
  std::vector<Record> records;
};

struct RoundOutcome {
  bool good = true;
  std::vector<double> ds_error;  // units, per DS-TWR record
  std::vector<double> ss_error;
  std::vector<double> offset_tof_error;  // units, clock offset error times half the reply
  std::vector<int64_t> latency;  // per instance, cycles from the last frame's end to its last record
  int64_t ranging_cycles = -1;
};

class RoundRun {
 public:
  explicit RoundRun(const RoundPlan& plan);
  RoundOutcome run(const std::string& name);

  // Air and instances, for cases that drive a round by hand
  Air& air() { return *air_; }
  TwrNode& node(int index) { return *nodes_[size_t(index)]; }
  void setup();
  void program_round(int index, uint8_t round);
  NodeRun& state(int index) { return runs_[size_t(index)]; }
  const CounterBlock& counter() const { return counter_; }
  uint64_t blocks() const { return blocks_; }
  const FrameLayout& layout() const { return plan_.layout; }

  // After run(): ranging records until the FIFO is full and one more
  bool fill_fifo();

 private:
  bool one_round(int round_index, RoundOutcome& outcome);
  void handle(int index, int round_index);
  void finish(int index);
  void commit(int index, int slot, uint8_t round, bool r_valid, uint64_t r, bool d_valid, uint64_t d);
  bool check_tx(int index, int schedule_index, uint64_t rmarker, const CounterBlock& counter);
  FrameReport read_frame(int index, bool received);
  TxFrameConfig frame_config(uint64_t rmarker, const CounterBlock& counter) const;

  RoundPlan plan_;
  std::unique_ptr<Air> air_;
  std::vector<std::unique_ptr<TwrNode>> nodes_;
  std::vector<NodeRun> runs_;
  std::vector<SlotTruth> truth_;
  std::array<uint32_t, 4> key_{};
  CounterBlock counter_{};
  Random random_;
  uint64_t blocks_ = 0;
  int offset_frames_ = 0;      // received frames, with LOOP_STATUS read
  int sts_phase_frames_ = 0;   // STS_PHASE set
  int sts_result_frames_ = 0;  // STS_RESULT set
  std::array<uint32_t, 4> odd_bits_{};  // below a cycle in RESP_OFFSET, SLOT_SPACING, FINAL_OFFSET, ROUND_TIME
};

// LAYOUTS AND DRAWS

const CodeBook& code_book();
std::vector<AirPath> draw_paths(Random& random, double direct, bool multipath);

}  // namespace eu

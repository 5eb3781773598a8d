#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

#include "eu_model_range.h"

namespace eu {

constexpr int kRoundSlotsMax = 8;
constexpr int kRecordWords = 8;
using Record = std::array<uint32_t, kRecordWords>;

// HEADER FIELDS
constexpr uint32_t kRecordResponder = 1u << 3;
constexpr uint32_t kRecordRanging = 1u << 4;
constexpr uint32_t kRecordMissed = 1u << 5;
constexpr int kRecordRoundShift = 8;
constexpr uint32_t kRecordDsValid = 1u << 16;
constexpr uint32_t kRecordSsValid = 1u << 17;
constexpr uint32_t kRecordOffsetValid = 1u << 18;
constexpr uint32_t kRecordPreFpValid = 1u << 19;
constexpr uint32_t kRecordStsFpValid = 1u << 20;
constexpr uint32_t kRecordVerdictValid = 1u << 21;
constexpr uint32_t kRecordUnreliable = 1u << 22;
constexpr uint32_t kRecordOverflow = 1u << 23;
constexpr uint32_t kRecordDsZero = 1u << 24;
constexpr uint32_t kRecordLength = 8u << 28;

// Round registers as firmware writes them
struct RoundSchedule {
  bool responder = false;
  int slots = 1;  // M
  int own_slot = 0;
  uint8_t round = 0;
  uint64_t round_time = 0;  // Poll RMARKER, initiator only
  uint32_t resp_offset = 0;
  uint32_t slot_spacing = 0;
  uint32_t final_offset = 0;
  uint32_t rx_lead = 0;
  uint32_t tx_ant_dly = 0;
};

// What the block reported for one RX frame of the round
struct FrameReport {
  bool received = false;
  uint64_t rx_ts = 0;
  bool offset_valid = false;
  int32_t clock_offset = 0;
  uint32_t pre_fp = 0;  // PRE_FP as read
  uint32_t pre_fp_power = 0;
  uint32_t pre_noise = 0;
  bool relay_done = false;  // the frame's verdict was written
  uint32_t sts_fp = 0;      // STS_FP as read
  uint32_t verdict = 0;
};

// One slot's committed remote set
struct RemoteSet {
  bool r_valid = false;
  bool d_valid = false;
  uint64_t r = 0;
  uint64_t d = 0;
};

// The frames of one round as one instance saw them
struct RoundTrace {
  bool poll_sent = true;   // initiator
  bool final_sent = true;  // initiator
  std::array<FrameReport, kRoundSlotsMax> responses{};  // initiator, per slot
  FrameReport poll;            // responder
  bool response_sent = true;   // responder
  FrameReport final_frame;     // responder
};

// TIMES
uint64_t chip_time(uint64_t time);
uint64_t poll_rmarker(const RoundSchedule& schedule);
uint64_t final_rmarker(const RoundSchedule& schedule);
uint64_t response_expected(const RoundSchedule& schedule, int slot);  // initiator window centre
uint64_t response_rmarker(const RoundSchedule& schedule, uint64_t poll_rx_ts);  // responder TX
uint64_t final_expected(const RoundSchedule& schedule, uint64_t poll_rx_ts);    // responder window centre

// Local intervals of a slot: valid flags follow the frames that exist
struct LocalIntervals {
  bool round_valid = false;  // Ra (initiator) or Rb (responder)
  bool reply_valid = false;  // Da (initiator) or Db (responder)
  uint64_t round = 0;
  uint64_t reply = 0;
};
LocalIntervals local_intervals(const RoundSchedule& schedule, const RoundTrace& trace, int slot);

// A commit after the slot's round record starts a ranging record when the
// slot holds at least one local interval.
bool ranging_expected(const RoundSchedule& schedule, const RoundTrace& trace, int slot);

// The record of one slot
Record round_record(const RoundSchedule& schedule, const RoundTrace& trace, int slot, const RemoteSet& remote,
                    bool ranging);

// Ranging request the record is built from, for reporting
RangeRequest round_request(const RoundSchedule& schedule, const RoundTrace& trace, int slot, const RemoteSet& remote,
                           bool& any);

// STS COUNTER BLOCK, a 128-bit integer in four words, word 0 bits 31:0
using CounterBlock = std::array<uint32_t, 4>;
CounterBlock counter_add(const CounterBlock& counter, uint64_t step);
// AES blocks of a frame's STS: pulses over 128
uint64_t sts_blocks(int segs, int seg_kchips, bool spacing8);
// Counter block of the frame at schedule index i, and after the round
CounterBlock frame_counter(const CounterBlock& start, uint64_t blocks, int index);
CounterBlock counter_after_round(const CounterBlock& start, uint64_t blocks, int slots);

}  // namespace eu

#include "eu_model_round.h"

namespace eu {

namespace {

constexpr uint64_t kTimeMask = (uint64_t(1) << 40) - 1;
constexpr uint64_t kChipMask = kTimeMask & ~uint64_t(0x7F);
constexpr uint32_t kFoundBit = 1u << 31;
constexpr uint32_t kIndexMask = 0xFFFFu;
constexpr uint32_t kAliasedBit = 1u << 10;

uint64_t wrap(uint64_t value) { return value & kTimeMask; }

const FrameReport& slot_frame(const RoundSchedule& schedule, const RoundTrace& trace, int slot) {
  return schedule.responder ? trace.final_frame : trace.responses[size_t(slot)];
}

}  // namespace

// TIMES

uint64_t chip_time(uint64_t time) { return time & kChipMask; }

uint64_t poll_rmarker(const RoundSchedule& schedule) { return chip_time(schedule.round_time); }

uint64_t final_rmarker(const RoundSchedule& schedule) {
  return chip_time(schedule.round_time + schedule.final_offset);
}

uint64_t response_expected(const RoundSchedule& schedule, int slot) {
  return wrap(schedule.round_time + schedule.resp_offset + uint64_t(slot) * schedule.slot_spacing);
}

uint64_t response_rmarker(const RoundSchedule& schedule, uint64_t poll_rx_ts) {
  return chip_time(poll_rx_ts + schedule.resp_offset + uint64_t(schedule.own_slot) * schedule.slot_spacing);
}

uint64_t final_expected(const RoundSchedule& schedule, uint64_t poll_rx_ts) {
  return wrap(poll_rx_ts + schedule.final_offset);
}

// INTERVALS

LocalIntervals local_intervals(const RoundSchedule& schedule, const RoundTrace& trace, int slot) {
  LocalIntervals local;
  if (!schedule.responder) {
    const FrameReport& response = trace.responses[size_t(slot)];
    if (!trace.poll_sent || !response.received) return local;
    const uint64_t poll_tx = wrap(poll_rmarker(schedule) + schedule.tx_ant_dly);
    const uint64_t final_tx = wrap(final_rmarker(schedule) + schedule.tx_ant_dly);
    local.round_valid = true;
    local.round = wrap(response.rx_ts - poll_tx);
    local.reply_valid = trace.final_sent;
    if (local.reply_valid) local.reply = wrap(final_tx - response.rx_ts);
    return local;
  }
  if (!trace.poll.received || !trace.response_sent) return local;
  const uint64_t response_tx = wrap(response_rmarker(schedule, trace.poll.rx_ts) + schedule.tx_ant_dly);
  local.reply_valid = true;
  local.reply = wrap(response_tx - trace.poll.rx_ts);
  local.round_valid = trace.final_frame.received;
  if (local.round_valid) local.round = wrap(trace.final_frame.rx_ts - response_tx);
  return local;
}

bool ranging_expected(const RoundSchedule& schedule, const RoundTrace& trace, int slot) {
  const LocalIntervals local = local_intervals(schedule, trace, slot);
  return local.round_valid || local.reply_valid;
}

// Initiator: Ra, Da local and Rb, Db remote, single-sided with R = Ra and
// D = Db. Responder: Rb, Db local and Ra, Da remote, single-sided with
// R = Rb and D = Da. The offset comes from the slot's RX frame, and is zero
// when that frame gave none.
RangeRequest round_request(const RoundSchedule& schedule, const RoundTrace& trace, int slot, const RemoteSet& remote,
                           bool& any) {
  const LocalIntervals local = local_intervals(schedule, trace, slot);
  const FrameReport& frame = slot_frame(schedule, trace, slot);
  RangeRequest request;
  request.want_ds = local.round_valid && local.reply_valid && remote.r_valid && remote.d_valid;
  request.want_ss = local.round_valid && remote.d_valid;
  if (schedule.responder) {
    request.ra = remote.r;
    request.da = remote.d;
    request.rb = local.round;
    request.db = local.reply;
  } else {
    request.ra = local.round;
    request.da = local.reply;
    request.rb = remote.r;
    request.db = remote.d;
  }
  request.r = local.round;
  request.d = remote.d;
  request.clock_offset = frame.received && frame.offset_valid ? frame.clock_offset : 0;
  any = request.want_ds || request.want_ss;
  return request;
}

// RECORD

Record round_record(const RoundSchedule& schedule, const RoundTrace& trace, int slot, const RemoteSet& remote,
                    bool ranging) {
  Record record{};
  const FrameReport& frame = slot_frame(schedule, trace, slot);
  const bool missed = schedule.responder ? !trace.response_sent || !frame.received : !frame.received;

  uint32_t header = uint32_t(slot & 7) | uint32_t(schedule.round) << kRecordRoundShift | kRecordLength;
  if (schedule.responder) header |= kRecordResponder;
  if (ranging) header |= kRecordRanging;
  if (missed) header |= kRecordMissed;

  // RANGING
  bool any = false;
  const RangeRequest request = round_request(schedule, trace, slot, remote, any);
  if (any) {
    const RangeResponse response = range_model(request);
    if (response.ds_valid) {
      header |= kRecordDsValid;
      record[1] = uint32_t(response.ds_tof);
    }
    if (response.ds_zero) header |= kRecordDsZero;
    if (response.ss_valid) {
      header |= kRecordSsValid;
      record[2] = uint32_t(response.ss_tof);
    }
    if (response.ds_overflow || response.ss_overflow) header |= kRecordOverflow;
  }

  // FIGURES OF THE SLOT'S RX FRAME
  if (frame.received) {
    if (frame.offset_valid) {
      header |= kRecordOffsetValid;
      record[3] = uint32_t(frame.clock_offset);
    }
    if (frame.pre_fp & kFoundBit) {
      header |= kRecordPreFpValid;
      record[4] |= frame.pre_fp & kIndexMask;
      record[5] = frame.pre_fp_power;
    }
    record[6] = frame.pre_noise;
  }

  // A frame that ended before its SFD still has a verdict.
  if (frame.relay_done) {
    if (frame.sts_fp & kFoundBit) {
      header |= kRecordStsFpValid;
      record[4] |= (frame.sts_fp & kIndexMask) << 16;
    }
    header |= kRecordVerdictValid;
    record[7] = frame.verdict;
    if (frame.verdict & kAliasedBit) header |= kRecordUnreliable;
  }
  record[0] = header;
  return record;
}

// STS COUNTER BLOCK

CounterBlock counter_add(const CounterBlock& counter, uint64_t step) {
  CounterBlock sum{};
  unsigned __int128 carry = 0;
  for (size_t word = 0; word < 4; ++word) {
    const uint64_t addend = word == 0 ? uint32_t(step) : word == 1 ? uint32_t(step >> 32) : 0;
    const unsigned __int128 total = (unsigned __int128)counter[word] + addend + carry;
    sum[word] = uint32_t(total);
    carry = total >> 32;
  }
  return sum;
}

uint64_t sts_blocks(int segs, int seg_kchips, bool spacing8) {
  if (segs == 0) return 0;
  const uint64_t pulses = uint64_t(segs) * uint64_t(seg_kchips) * 1024 / (spacing8 ? 8 : 4);
  return pulses / 128;
}

CounterBlock frame_counter(const CounterBlock& start, uint64_t blocks, int index) {
  return counter_add(start, blocks * uint64_t(index));
}

CounterBlock counter_after_round(const CounterBlock& start, uint64_t blocks, int slots) {
  return counter_add(start, blocks * uint64_t(slots + 2));
}

}  // namespace eu

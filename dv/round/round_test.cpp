#include <array>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "eu_frame.h"
#include "eu_model_round.h"
#include "eu_sts_frame.h"
#include "eu_regs.h"
#include "eu_top_bench.h"

using namespace eu;

namespace {

constexpr uint64_t TS_MASK = (uint64_t(1) << 40) - 1;
constexpr int RESET_CYCLES = 8;
constexpr int CODE_LEN = 31;
constexpr int DELTA_LOG2 = 2;
constexpr int PRE_SYMS = 32;
constexpr int SFD_SYMS = 8;
constexpr uint64_t WATCHDOG_CYCLES = 400000;

// Schedule in cycles. The Response leaves after the Poll's CIR work, and
// the Final window opens after the Response has left.
constexpr int64_t ROUND_LEAD = 5000;
constexpr int64_t RESP_OFFSET = 5000;
constexpr int64_t SLOT_SPACING = 5000;
constexpr int64_t FINAL_OFFSET = 10000;  // one slot, and 5,000 more for each further slot
constexpr int64_t RX_LEAD = 3000;
constexpr uint32_t RX_WINDOW = 1500;

constexpr int64_t TOF_TOLERANCE = 8;  // time units
constexpr int64_t RECORD_LATENCY = 6000;  // cycles, requirement target 4

std::string format_text(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format_text(const char* pattern, ...) {
  char buffer[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(buffer, sizeof buffer, pattern, args);
  va_end(args);
  return buffer;
}

std::array<uint32_t, 4> counter_plus(const std::array<uint32_t, 4>& counter, uint32_t step) {
  std::array<uint32_t, 4> sum = counter;
  uint64_t carry = step;
  for (uint32_t& word : sum) {
    const uint64_t total = uint64_t(word) + carry;
    word = uint32_t(total);
    carry = total >> 32;
  }
  return sum;
}

// TWO INSTANCES
// Both benches tick in lockstep, so one cycle number serves both. Each
// instance hears the other through its own channel.
class RoundPair {
 public:
  RoundPair(uint64_t seed, const ChannelConfig& config)
      : initiator_(seed, false, WATCHDOG_CYCLES),
        responder_(seed + 1, false, WATCHDOG_CYCLES),
        to_responder_(config, seed * 31 + 7),
        to_initiator_(config, seed * 31 + 11) {}

  TopBench& initiator() { return initiator_; }
  TopBench& responder() { return responder_; }
  Channel& to_responder() { return to_responder_; }
  Channel& to_initiator() { return to_initiator_; }

  void tick() {
    initiator_.tick();
    responder_.tick();
  }

  // Brings the lagging bench up to the other after transfers on one side.
  void align() {
    while (initiator_.cycle() < responder_.cycle()) initiator_.tick();
    while (responder_.cycle() < initiator_.cycle()) responder_.tick();
  }

  bool healthy() const { return initiator_.healthy() && responder_.healthy(); }

  // One APB transfer on a bench with the other ticking alongside
  uint32_t transfer(TopBench& bench, bool write, uint16_t address, uint32_t value, bool& good) {
    Veu_top& top = bench.top();
    top.psel = 1;
    top.penable = 0;
    top.pwrite = write;
    top.paddr = address;
    top.pwdata = write ? value : 0;
    top.pstrb = write ? 0xF : 0;
    tick();
    top.penable = 1;
    uint32_t data = 0;
    for (int wait = 0; wait < 64; ++wait) {
      top.eval();
      if (top.pready) {
        data = top.prdata;
        if (top.pslverr) good = false;
        break;
      }
      tick();
    }
    tick();
    top.psel = 0;
    top.penable = 0;
    top.pwrite = 0;
    top.eval();
    return data;
  }

  uint32_t read(TopBench& bench, uint16_t address, bool& good) {
    return transfer(bench, false, address, 0, good);
  }

  void write(TopBench& bench, uint16_t address, uint32_t value, bool& good) {
    transfer(bench, true, address, value, good);
  }

 private:
  TopBench initiator_;
  TopBench responder_;
  Channel to_responder_;
  Channel to_initiator_;
};

uint32_t read_word(TopBench& bench, uint16_t address, bool& good) {
  const ApbResult result = bench.apb().read(address);
  if (result.slverr || result.timeout) good = false;
  return result.data;
}

void write_word(TopBench& bench, uint16_t address, uint32_t value, bool& good) {
  const ApbResult result = bench.apb().write(address, value);
  if (result.slverr || result.timeout) good = false;
}

void write_table(TopBench& bench, uint16_t base, int words, const Trits& trits, bool& good) {
  for (int word = 0; word < words; ++word) {
    uint32_t value = 0;
    for (int k = 0; k < 16; ++k) {
      const size_t element = size_t(16 * word + k);
      if (element < trits.size()) value |= trit_bits(trits[element]) << (2 * k);
    }
    write_word(bench, uint16_t(base + 4 * word), value, good);
  }
}

// Frame and schedule of a round, times in cycles
struct Plan {
  int code_len = CODE_LEN;
  int delta_log2 = DELTA_LOG2;
  int slots = 1;
  int own_slot = 0;
  bool sts = false;  // one segment of 1,024 chips at spacing 4
  int64_t resp_offset = RESP_OFFSET;
  int64_t final_offset = FINAL_OFFSET;
  int64_t rx_lead = RX_LEAD;
  uint32_t rx_window = RX_WINDOW;  // detection takes about a thousand cycles at N = 1,024
  int64_t slot_spacing = SLOT_SPACING;
  bool commit_early = false;  // the initiator commits a remote set before START
  bool record_race = false;   // and another while its round record is formed
  bool commit_race = false;   // two commits per ranging record after the round
};

Plan short_plan(int slots, int own_slot) {
  Plan plan;
  plan.slots = slots;
  plan.own_slot = own_slot;
  plan.final_offset = FINAL_OFFSET + SLOT_SPACING * (slots - 1);
  return plan;
}

void configure(TopBench& bench, const Trits& code, const Trits& sfd, bool responder, const Plan& plan, bool& good) {
  const int slots = plan.slots;
  const int own_slot = responder ? plan.own_slot : 0;
  const int n_samples = 2 * plan.code_len << plan.delta_log2;
  write_word(bench, EU_REG_FRAME_CFG,
             EU_FIELD_SET(EU_FRAME_CFG_CODE_LEN, plan.code_len) |
                 EU_FIELD_SET(EU_FRAME_CFG_DELTA_LOG2, plan.delta_log2) |
                 EU_FIELD_SET(EU_FRAME_CFG_SFD_LEN, sfd.size()),
             good);
  write_word(bench, EU_REG_PRE_LEN, PRE_SYMS, good);
  write_table(bench, EU_REG_CODE_BASE, EU_CODE_WORDS, code, good);
  write_table(bench, EU_REG_SFD_PATTERN_BASE, EU_SFD_PATTERN_WORDS, sfd, good);
  write_word(bench, EU_REG_FP_PRE_TAIL,
             EU_FIELD_SET(EU_FP_PRE_TAIL_START, (n_samples - 48 + 24) % n_samples) |
                 EU_FIELD_SET(EU_FP_PRE_TAIL_LOG2, 5),
             good);
  write_word(bench, EU_REG_FP_PRE_CFG,
             (EU_REG_FP_PRE_CFG_RESET & ~EU_FP_PRE_CFG_THRESH_MULT_MASK) | EU_FIELD_SET(EU_FP_PRE_CFG_THRESH_MULT, 0xFF),
             good);
  write_word(bench, EU_REG_RX_WINDOW, plan.rx_window, good);
  write_word(bench, EU_REG_ROUND_CFG,
             (responder ? EU_ROUND_CFG_RESPONDER : 0) | EU_FIELD_SET(EU_ROUND_CFG_SLOTS, slots - 1) |
                 EU_FIELD_SET(EU_ROUND_CFG_OWN_SLOT, own_slot),
             good);
  write_word(bench, EU_REG_RESP_OFFSET, uint32_t(256 * plan.resp_offset), good);
  write_word(bench, EU_REG_SLOT_SPACING, uint32_t(256 * plan.slot_spacing), good);
  write_word(bench, EU_REG_FINAL_OFFSET, uint32_t(256 * plan.final_offset), good);
  write_word(bench, EU_REG_RX_LEAD, uint32_t(256 * plan.rx_lead), good);
  write_word(bench, EU_REG_IRQ_ENABLE, responder ? EU_IRQ_CIR_DONE : EU_IRQ_RECORD, good);
}

int64_t counter_origin(TopBench& bench, bool& good) {
  // The read returns the counter of its first access cycle.
  const uint32_t counter = read_word(bench, EU_REG_TIMER_LO, good);
  return int64_t(bench.cycle()) - 1 - kRegisterWaits - int64_t(counter / 256);
}

struct FifoRecord {
  uint32_t words[EU_RECORD_WORDS] = {};
};

std::vector<FifoRecord> pop_records(TopBench& bench, bool& good) {
  std::vector<FifoRecord> records;
  const uint32_t level = read_word(bench, EU_REG_FIFO_LEVEL, good) & EU_FIFO_LEVEL_MASK;
  if (level % EU_RECORD_WORDS) good = false;
  for (uint32_t n = 0; n < level / EU_RECORD_WORDS; ++n) {
    FifoRecord record;
    for (uint32_t w = 0; w < EU_RECORD_WORDS; ++w) record.words[w] = read_word(bench, EU_REG_FIFO_DATA, good);
    records.push_back(record);
  }
  return records;
}

std::string record_text(const FifoRecord& record) {
  std::string text;
  for (uint32_t w = 0; w < EU_RECORD_WORDS; ++w) text += format_text("%s%08x", w ? " " : "", record.words[w]);
  return text;
}

bool same_record(const FifoRecord& record, const eu::Record& expected) {
  for (uint32_t w = 0; w < EU_RECORD_WORDS; ++w)
    if (record.words[w] != expected[w]) return false;
  return true;
}

std::string model_text(const eu::Record& record) {
  FifoRecord copy;
  for (uint32_t w = 0; w < EU_RECORD_WORDS; ++w) copy.words[w] = record[w];
  return record_text(copy);
}

uint64_t read_time(TopBench& bench, uint16_t address, bool& good) {
  return read_word(bench, address, good) | uint64_t(read_word(bench, uint16_t(address + 4), good) & 0xFF) << 32;
}

// Figures of the last RX frame as firmware reads them
FrameReport read_report(TopBench& bench, bool& good) {
  FrameReport frame;
  frame.received = true;
  frame.rx_ts = read_time(bench, EU_REG_RX_TS_LO, good);
  frame.pre_fp = read_word(bench, EU_REG_PRE_FP, good);
  frame.pre_fp_power = read_word(bench, EU_REG_PRE_FP_POWER, good);
  frame.pre_noise = read_word(bench, EU_REG_PRE_NOISE, good);
  frame.offset_valid = read_word(bench, EU_REG_LOOP_STATUS, good) & EU_LOOP_STATUS_VALID;
  frame.clock_offset = int32_t(read_word(bench, EU_REG_CLOCK_OFFSET, good));
  frame.relay_done = true;
  frame.sts_fp = read_word(bench, EU_REG_STS_FP, good);
  frame.verdict = read_word(bench, EU_REG_RELAY_VERDICT, good);
  return frame;
}

void stage_remote(TopBench& bench, const RemoteSet& set, bool& good) {
  write_word(bench, EU_REG_REMOTE_R_LO, uint32_t(set.r), good);
  write_word(bench, EU_REG_REMOTE_R_HI, uint32_t(set.r >> 32), good);
  write_word(bench, EU_REG_REMOTE_D_LO, uint32_t(set.d), good);
  write_word(bench, EU_REG_REMOTE_D_HI, uint32_t(set.d >> 32), good);
}

constexpr uint32_t COMMIT_BOTH = EU_REMOTE_COMMIT_R_VALID | EU_REMOTE_COMMIT_D_VALID;

// COMMIT RACE
// After the round, a commit asks for a ranging record and a second commit
// for the same slot lands while that record is formed, at the cycles just
// before the push and in it. The RECORD interrupt of a single commit gives
// the push cycle plus the interrupt's own lag, so the offsets are spread
// densely below it. Each second set must stay valid and give a ranging
// record of its own.
bool commit_race(TopBench& a, const RoundSchedule& schedule, const RoundTrace& trace, int slot, const RemoteSet& base,
                 const char* name) {
  bool good = true;
  std::string note;
  auto fail = [&](const std::string& text) {
    if (note.empty()) note = text;
    good = false;
  };
  const uint32_t commit = COMMIT_BOTH | EU_FIELD_SET(EU_REMOTE_COMMIT_SLOT, slot);

  // one commit alone
  write_word(a, EU_REG_IRQ_STATUS, EU_IRQ_ALL, good);
  stage_remote(a, base, good);
  const uint64_t before = a.cycle();
  write_word(a, EU_REG_REMOTE_COMMIT, commit, good);
  const uint64_t first = a.cycle();
  const int64_t write_cycles = int64_t(first - before);
  while (!a.top().irq && a.cycle() < first + 3000) a.tick();
  const int64_t irq_after = int64_t(a.cycle() - first);
  std::fprintf(stderr, "%s: RECORD interrupt %lld cycles after a lone commit\n", name, (long long)irq_after);
  a.run(50);
  std::vector<FifoRecord> records = pop_records(a, good);
  if (records.size() != 1 || !same_record(records.front(), round_record(schedule, trace, slot, base, true)))
    fail(format_text("%zu records after a lone commit", records.size()));

  const int64_t offsets[] = {irq_after - 180, irq_after - 105, irq_after - 16, irq_after - 8, irq_after - 7,
                             irq_after - 6,   irq_after - 5,   irq_after - 4,  irq_after - 3, irq_after - 2,
                             irq_after - 1,   irq_after,       irq_after + 1};
  int step = 0;
  for (const int64_t offset : offsets) {
    ++step;
    const RemoteSet first_set{true, true, base.r, base.d + uint64_t(64 * step)};
    const RemoteSet second_set{true, true, base.r + uint64_t(192 * step), base.d};
    stage_remote(a, first_set, good);
    write_word(a, EU_REG_REMOTE_COMMIT, commit, good);
    const uint64_t start = a.cycle();
    stage_remote(a, second_set, good);
    const uint64_t launch = start + uint64_t(offset - write_cycles);
    if (a.cycle() > launch) {
      fail(format_text("second commit %lld cycles after the first cannot be placed", (long long)offset));
      continue;
    }
    while (a.cycle() < launch) a.tick();
    write_word(a, EU_REG_REMOTE_COMMIT, commit, good);
    a.run(700);
    records = pop_records(a, good);
    const eu::Record expected[2] = {round_record(schedule, trace, slot, first_set, true),
                                    round_record(schedule, trace, slot, second_set, true)};
    const bool whole = records.size() == 2 && same_record(records[0], expected[0]) &&
                       same_record(records[1], expected[1]);
    if (!whole) {
      std::string seen;
      for (const FifoRecord& record : records) seen += " [" + record_text(record) + "]";
      const std::string text =
          format_text("second commit %lld cycles after the first: %zu records%s, expected [%s] [%s]", (long long)offset,
                      records.size(), seen.c_str(), model_text(expected[0]).c_str(), model_text(expected[1]).c_str());
      std::fprintf(stderr, "%s: %s\n", name, text.c_str());
      fail(text);
    }
    if (read_word(a, EU_REG_REMOTE_STATUS, good) != 0)
      fail(format_text("second commit %lld cycles after the first: REMOTE_STATUS still set", (long long)offset));
  }
  if (!note.empty()) std::fprintf(stderr, "%s: %s\n", name, note.c_str());
  return good;
}

// TWO INSTANCES
// One initiator and one responder at OWN_SLOT run a round of M slots over a
// single-path channel with no clock offset. The other slots have no
// responder, so the initiator marks them missed. The round records carry no
// ToF, because no remote values are committed before the round. Each end then
// commits the other end's intervals, and the ranging records must give the
// channel delay.
bool run_pair(const CodeBook& book, uint64_t seed, const Plan& plan, const char* name) {
  Random random(seed * 977 + 5);
  const int slots = plan.slots;
  const int own_slot = plan.own_slot;
  const Trits code = book.code(plan.code_len);
  const Trits sfd = book.sfd(SFD_SYMS);
  const Frame plain = build_frame(code, 1 << plan.delta_log2, PRE_SYMS, sfd);
  const int64_t span = 128 * int64_t(plain.rmarker_chip);  // first chip to RMARKER, time units

  // With an STS, frame i of the schedule carries the counter block C + B i.
  StsFormat layout;
  layout.segs = plan.sts ? 1 : 0;
  StsSecret secret;
  for (uint32_t& word : secret.key) word = uint32_t(random.next());
  for (uint32_t& word : secret.counter) word = uint32_t(random.next());
  auto frame_at = [&](int index) {
    if (!plan.sts) return plain;
    StsSecret frame_secret = secret;
    frame_secret.counter = counter_plus(secret.counter, uint32_t(layout.blocks() * size_t(index)));
    return build_sts_frame(code, 1 << plan.delta_log2, PRE_SYMS, sfd, layout, frame_secret);
  };
  const Frame poll_frame = frame_at(0);
  const Frame response_frame = frame_at(1 + own_slot);
  const Frame final_frame = frame_at(slots + 1);
  const int64_t sts_span = plan.sts ? 128 * int64_t(layout.span_chips()) : 0;  // RMARKER to frame end
  bool good = true;
  std::string note;
  auto fail = [&](const std::string& text) {
    if (note.empty()) note = text;
    good = false;
  };

  ChannelConfig config;
  const double delay = random.uniform(20.0, 60.0);  // samples
  config.paths = {{delay, std::polar(1.0, random.uniform(0.0, 6.28))}};
  config.amplitude = 6.0;
  config.noise_sigma = 1.0;
  RoundPair pair(seed, config);
  TopBench& a = pair.initiator();
  TopBench& b = pair.responder();

  a.reset(RESET_CYCLES);
  b.reset(RESET_CYCLES);
  configure(a, code, sfd, false, plan, good);
  configure(b, code, sfd, true, plan, good);
  if (plan.sts) {
    for (TopBench* bench : {&a, &b}) {
      for (uint32_t word = 0; word < 4; ++word) {
        write_word(*bench, uint16_t(EU_REG_KEY(word)), secret.key[word], good);
        write_word(*bench, uint16_t(EU_REG_STS_CTR(word)), secret.counter[word], good);
      }
      write_word(*bench, EU_REG_STS_CFG, layout.cfg_word(), good);
      write_word(*bench, EU_REG_STS_GAP, layout.gap_word(), good);
    }
  }
  pair.align();
  const int64_t origin_a = counter_origin(a, good);
  const int64_t origin_b = counter_origin(b, good);
  pair.align();
  b.attach(&pair.to_responder(), origin_b);
  a.attach(&pair.to_initiator(), origin_a);
  const int64_t a_to_b = 256 * (origin_a - origin_b);  // initiator time to responder time

  // The Poll and the Final leave at programmed times, so both go into the
  // channel now.
  const uint64_t round_time = uint64_t(256 * (int64_t(a.cycle()) - origin_a + ROUND_LEAD) + span) & TS_MASK;
  const uint64_t poll_rmarker = round_time & ~uint64_t(0x7F);
  const uint64_t final_rmarker = (round_time + uint64_t(256 * plan.final_offset)) & TS_MASK & ~uint64_t(0x7F);
  write_word(a, EU_REG_ROUND_TIME_LO, uint32_t(round_time), good);
  write_word(a, EU_REG_ROUND_TIME_HI, uint32_t(round_time >> 32), good);
  const RemoteSet early_set{true, true, uint64_t(256 * (plan.final_offset - plan.resp_offset)),
                            uint64_t(256 * plan.resp_offset)};
  if (plan.commit_early) {
    stage_remote(a, early_set, good);
    write_word(a, EU_REG_REMOTE_COMMIT, COMMIT_BOTH | EU_FIELD_SET(EU_REMOTE_COMMIT_SLOT, own_slot), good);
  }
  pair.align();
  pair.to_responder().transmit(poll_frame.chips, double(int64_t(poll_rmarker) - span + a_to_b) / 64.0,
                               poll_frame.preamble_chips);
  pair.to_responder().transmit(final_frame.chips, double(int64_t(final_rmarker) - span + a_to_b) / 64.0,
                               final_frame.preamble_chips);

  // The responder window opens some 300 cycles before the Poll arrives.
  const int64_t poll_arrival = origin_a + (int64_t(poll_rmarker) - span) / 256 + int64_t(delay / 4);
  write_word(a, EU_REG_ROUND_CMD, EU_ROUND_CMD_START, good);
  pair.align();
  while (int64_t(b.cycle()) < poll_arrival - 300) pair.tick();
  write_word(b, EU_REG_ROUND_CMD, EU_ROUND_CMD_START, good);
  pair.align();
  const bool started = (read_word(a, EU_REG_ROUND_STATUS, good) & EU_ROUND_STATUS_ACTIVE) &&
                       (read_word(b, EU_REG_ROUND_STATUS, good) & EU_ROUND_STATUS_ACTIVE);
  pair.align();
  if (!started) fail("a round did not start");

  // Lockstep run. The Response goes into the channel once the responder's
  // first chips show which chip lane it starts in.
  const uint64_t limit = a.cycle() + uint64_t(plan.final_offset + plan.resp_offset + 20000);
  bool response_sent = false;
  bool poll_read = false;
  uint64_t poll_ts = 0;
  int64_t record_cycle_a = -1;
  int64_t record_cycle_b = -1;
  // The commit of the record race lands about 100 cycles after the Final
  // leaves, inside the ranging request of the round record.
  const RemoteSet race_set{true, true, early_set.r + 0x1234, early_set.d - 0x567};
  int tx_ends = 0;
  bool tx_was = false;
  int64_t final_end = -1;
  int64_t race_cycle = -1;
  while (a.cycle() < limit && pair.healthy() && (record_cycle_a < 0 || record_cycle_b < 0)) {
    pair.tick();
    if (tx_was && !a.top().tx_en && ++tx_ends == 2) final_end = int64_t(a.cycle());
    tx_was = a.top().tx_en;
    if (plan.record_race && race_cycle < 0 && final_end >= 0 && int64_t(a.cycle()) >= final_end + 90) {
      pair.write(a, EU_REG_REMOTE_R_LO, uint32_t(race_set.r), good);
      pair.write(a, EU_REG_REMOTE_R_HI, uint32_t(race_set.r >> 32), good);
      pair.write(a, EU_REG_REMOTE_D_LO, uint32_t(race_set.d), good);
      pair.write(a, EU_REG_REMOTE_D_HI, uint32_t(race_set.d >> 32), good);
      pair.write(a, EU_REG_REMOTE_COMMIT, COMMIT_BOTH | EU_FIELD_SET(EU_REMOTE_COMMIT_SLOT, own_slot), good);
      race_cycle = int64_t(a.cycle());
    }
    if (!response_sent && b.tx().size() >= 16) {
      const int64_t first_cycle = int64_t(b.tx().front().cycle);
      int64_t first_chip = -1;
      for (int lane = 0; lane < 2 && first_chip < 0; ++lane) {
        bool match = true;
        for (const TxCycle& cycle : b.tx()) {
          for (int j = 0; j < 2; ++j) {
            const int64_t index = 2 * (int64_t(cycle.cycle) - first_cycle) + j - lane;
            const int bits = (cycle.chips >> (2 * j)) & 3;
            const int value = bits == 1 ? 1 : bits == 3 ? -1 : 0;
            const int expected = index >= 0 && index < int64_t(response_frame.chips.size())
                                     ? response_frame.chips[size_t(index)]
                                     : 0;
            if (value != expected) match = false;
          }
        }
        if (match) first_chip = 256 * (first_cycle - origin_b) + 128 * lane;
      }
      if (first_chip < 0) fail("Response chips do not match the frame");
      else
        pair.to_initiator().transmit(response_frame.chips, double(first_chip - a_to_b) / 64.0,
                                     response_frame.preamble_chips);
      response_sent = true;
    }
    // The responder's first CIR_DONE belongs to the Poll, and its RX_TS is
    // the Poll's until the Final arrives.
    if (!poll_read && b.top().irq) {
      poll_ts = uint64_t(pair.read(b, EU_REG_RX_TS_LO, good)) |
                uint64_t(pair.read(b, EU_REG_RX_TS_HI, good) & 0xFF) << 32;
      pair.write(b, EU_REG_IRQ_ENABLE, EU_IRQ_RECORD, good);
      poll_read = true;
    } else if (poll_read && record_cycle_b < 0 && b.top().irq) {
      record_cycle_b = int64_t(b.cycle());
    }
    if (record_cycle_a < 0 && a.top().irq) record_cycle_a = int64_t(a.cycle());
  }
  if (!pair.healthy()) fail("an instance hung or asserted");
  if (!poll_read) fail("no Poll timestamp on the responder");
  if (record_cycle_a < 0 || record_cycle_b < 0) fail("no round record");
  while (pair.healthy() && ((read_word(a, EU_REG_ROUND_STATUS, good) & EU_ROUND_STATUS_ACTIVE) ||
                            (read_word(b, EU_REG_ROUND_STATUS, good) & EU_ROUND_STATUS_ACTIVE)) &&
         a.cycle() < limit + 20000) {
    pair.align();
    pair.tick();
  }
  pair.align();

  // Record latency from the end of the last frame, the end of the Final's
  // STS or SFD
  const int64_t final_end_a = origin_a + (int64_t(final_rmarker) + sts_span) / 256;
  const int64_t final_end_b = origin_b + (int64_t(final_rmarker) + sts_span + a_to_b) / 256 + int64_t(delay / 4);
  std::fprintf(stderr, "%s: record %lld cycles after the Final on the initiator, %lld on the responder\n", name,
               (long long)(record_cycle_a - final_end_a), (long long)(record_cycle_b - final_end_b));
  if (record_cycle_a - final_end_a > RECORD_LATENCY || record_cycle_b - final_end_b > RECORD_LATENCY)
    fail("a record came later than 6,000 cycles after the Final");

  // Round status and records
  const uint32_t status_a = read_word(a, EU_REG_ROUND_STATUS, good);
  const uint32_t status_b = read_word(b, EU_REG_ROUND_STATUS, good);
  const uint32_t missed_a = ((1u << slots) - 1) & ~(1u << own_slot);
  if (EU_FIELD_GET(status_a, EU_ROUND_STATUS_END) != EU_ROUND_END_DONE ||
      EU_FIELD_GET(status_b, EU_ROUND_STATUS_END) != EU_ROUND_END_DONE ||
      EU_FIELD_GET(status_a, EU_ROUND_STATUS_MISSED) != missed_a || (status_b & EU_ROUND_STATUS_MISSED_MASK))
    fail(format_text("ROUND_STATUS 0x%08x and 0x%08x, IRQ_STATUS 0x%04x and 0x%04x", status_a, status_b,
                     read_word(a, EU_REG_IRQ_STATUS, good), read_word(b, EU_REG_IRQ_STATUS, good)));
  if (read_word(a, EU_REG_ROUND_NUM, good) != 1 || read_word(b, EU_REG_ROUND_NUM, good) != 1)
    fail("ROUND_NUM did not step");
  const FrameReport response_report = read_report(a, good);
  std::vector<FifoRecord> round_a = pop_records(a, good);
  const std::vector<FifoRecord> round_b = pop_records(b, good);
  pair.align();

  // With remote values committed, the initiator's records are checked
  // whole against the round model.
  RoundSchedule schedule;
  schedule.slots = slots;
  schedule.round_time = round_time;
  schedule.resp_offset = uint32_t(256 * plan.resp_offset);
  schedule.slot_spacing = uint32_t(256 * plan.slot_spacing);
  schedule.final_offset = uint32_t(256 * plan.final_offset);
  schedule.rx_lead = uint32_t(256 * plan.rx_lead);
  RoundTrace trace;
  trace.responses[size_t(own_slot)] = response_report;
  if (plan.record_race) {
    if (race_cycle < 0 || record_cycle_a < race_cycle)
      fail(format_text("race commit at %lld, round record at %lld", (long long)race_cycle, (long long)record_cycle_a));
    std::fprintf(stderr, "%s: commit %lld cycles after the Final, round record %lld cycles after the commit\n", name,
                 (long long)(race_cycle - final_end), (long long)(record_cycle_a - race_cycle));
    if (round_a.size() != size_t(slots) + 1) {
      fail(format_text("%zu initiator records, expected the round records and one ranging record", round_a.size()));
    } else {
      const eu::Record expected = round_record(schedule, trace, own_slot, race_set, true);
      std::fprintf(stderr, "%s: ranging record %s\n", name, record_text(round_a.back()).c_str());
      if (!same_record(round_a.back(), expected))
        fail("ranging record of the commit during the round record, expected " + model_text(expected));
      round_a.pop_back();
    }
  }
  if (plan.commit_early && round_a.size() == size_t(slots)) {
    for (int slot = 0; slot < slots; ++slot) {
      const eu::Record expected = round_record(schedule, trace, slot, early_set, false);
      if (!same_record(round_a[size_t(slot)], expected))
        fail(format_text("initiator slot %d record %s, expected %s", slot, record_text(round_a[size_t(slot)]).c_str(),
                         model_text(expected).c_str()));
    }
  }
  if (plan.commit_early && read_word(a, EU_REG_REMOTE_STATUS, good) != 0) fail("remote set valid after the round");
  // A frame without an STS ends with the NO_STS_FP verdict.
  const uint32_t must = EU_RECORD_OFFSET_VALID | EU_RECORD_PRE_FP_VALID | (8u << EU_RECORD_LENGTH_SHIFT) |
                        EU_RECORD_VERDICT_VALID | (plan.sts ? EU_RECORD_STS_FP_VALID : 0);
  const uint32_t checked = must | EU_RECORD_STS_FP_VALID | EU_RECORD_VERDICT_VALID | EU_RECORD_RESPONDER_MASK | EU_RECORD_MISSED | EU_RECORD_RANGING_MASK |
                           EU_RECORD_SLOT_MASK | EU_RECORD_ROUND_MASK | EU_RECORD_DS_VALID;
  if (round_a.size() != size_t(slots) || round_b.size() != 1) {
    fail(format_text("%zu and %zu round records", round_a.size(), round_b.size()));
  } else {
    for (int slot = 0; slot < slots; ++slot) {
      const uint32_t header = round_a[size_t(slot)].words[0];
      const uint32_t expected = slot == own_slot ? must | uint32_t(slot)
                                                 : EU_RECORD_MISSED | (8u << EU_RECORD_LENGTH_SHIFT) | uint32_t(slot);
      const uint32_t tof = plan.commit_early && slot == own_slot ? EU_RECORD_DS_VALID : 0;
      if ((header & checked) != (expected | tof))
        fail(format_text("initiator slot %d header 0x%08x", slot, header));
      if (slot == own_slot && !plan.sts && round_a[size_t(slot)].words[7] != EU_VERDICT_NO_STS_FP)
        fail(format_text("initiator slot %d verdict 0x%08x", slot, round_a[size_t(slot)].words[7]));
      std::fprintf(stderr, "%s: round record %s\n", name, record_text(round_a[size_t(slot)]).c_str());
    }
    const uint32_t header = round_b.front().words[0];
    if ((header & checked) != (must | EU_RECORD_RESPONDER_MASK | uint32_t(own_slot)))
      fail(format_text("responder header 0x%08x", header));
    if (!plan.sts && round_b.front().words[7] != EU_VERDICT_NO_STS_FP)
      fail(format_text("responder verdict 0x%08x", round_b.front().words[7]));
    std::fprintf(stderr, "%s: round record %s\n", name, record_text(round_b.front()).c_str());
  }

  // Intervals from the timestamps that each end reports
  const uint64_t resp_rx = read_word(a, EU_REG_RX_TS_LO, good) | uint64_t(read_word(a, EU_REG_RX_TS_HI, good)) << 32;
  const uint64_t final_tx = read_word(a, EU_REG_TX_TS_LO, good) | uint64_t(read_word(a, EU_REG_TX_TS_HI, good)) << 32;
  const uint64_t resp_tx = read_word(b, EU_REG_TX_TS_LO, good) | uint64_t(read_word(b, EU_REG_TX_TS_HI, good)) << 32;
  const uint64_t final_rx = read_word(b, EU_REG_RX_TS_LO, good) | uint64_t(read_word(b, EU_REG_RX_TS_HI, good)) << 32;
  pair.align();
  if (final_tx != final_rmarker) fail("Final TX timestamp off its programmed time");
  const uint64_t ra = (resp_rx - poll_rmarker) & TS_MASK;
  const uint64_t da = (final_tx - resp_rx) & TS_MASK;
  const uint64_t rb = (final_rx - resp_tx) & TS_MASK;
  const uint64_t db = (resp_tx - poll_ts) & TS_MASK;
  if (plan.commit_race) good &= commit_race(a, schedule, trace, own_slot, RemoteSet{true, true, rb, db}, name);
  pair.align();

  write_word(a, EU_REG_REMOTE_R_LO, uint32_t(rb), good);
  write_word(a, EU_REG_REMOTE_R_HI, uint32_t(rb >> 32), good);
  write_word(a, EU_REG_REMOTE_D_LO, uint32_t(db), good);
  write_word(a, EU_REG_REMOTE_D_HI, uint32_t(db >> 32), good);
  write_word(a, EU_REG_REMOTE_COMMIT,
             EU_REMOTE_COMMIT_R_VALID | EU_REMOTE_COMMIT_D_VALID | EU_FIELD_SET(EU_REMOTE_COMMIT_SLOT, own_slot), good);
  write_word(b, EU_REG_REMOTE_R_LO, uint32_t(ra), good);
  write_word(b, EU_REG_REMOTE_R_HI, uint32_t(ra >> 32), good);
  write_word(b, EU_REG_REMOTE_D_LO, uint32_t(da), good);
  write_word(b, EU_REG_REMOTE_D_HI, uint32_t(da >> 32), good);
  write_word(b, EU_REG_REMOTE_COMMIT,
             EU_REMOTE_COMMIT_R_VALID | EU_REMOTE_COMMIT_D_VALID | EU_FIELD_SET(EU_REMOTE_COMMIT_SLOT, own_slot), good);
  pair.align();
  for (int n = 0; n < 2000; ++n) pair.tick();

  // Ranging records
  const double truth = delay * 64.0;
  for (TopBench* bench : {&a, &b}) {
    const std::vector<FifoRecord> records = pop_records(*bench, good);
    pair.align();
    if (records.size() != 1) {
      fail(format_text("%zu ranging records", records.size()));
      continue;
    }
    const FifoRecord& record = records.front();
    std::fprintf(stderr, "%s: ranging record %s\n", name, record_text(record).c_str());
    const uint32_t header = record.words[0];
    if (!(header & EU_RECORD_RANGING_MASK) || !(header & EU_RECORD_DS_VALID) || !(header & EU_RECORD_SS_VALID) ||
        EU_FIELD_GET(header, EU_RECORD_SLOT) != uint32_t(own_slot)) {
      fail(format_text("ranging record header 0x%08x", header));
      continue;
    }
    const double ds = double(int32_t(record.words[EU_RECORD_DS_TOF])) / 64.0;
    const double ss = double(int32_t(record.words[EU_RECORD_SS_TOF])) / 64.0;
    std::fprintf(stderr, "%s: %s DS-TWR %.2f units, single-sided %.2f, channel %.2f\n", name,
                 bench == &a ? "initiator" : "responder", ds, ss, truth);
    if (std::fabs(ds - truth) > TOF_TOLERANCE) fail(format_text("DS-TWR ToF %.2f units, channel %.2f", ds, truth));
    if (read_word(*bench, EU_REG_REMOTE_STATUS, good) != 0) fail("remote set still valid after its record");
  }
  pair.align();
  if (!pair.healthy()) fail("an instance hung or asserted");
  if (!note.empty()) std::fprintf(stderr, "%s: %s\n", name, note.c_str());
  return good;
}

bool case_one_slot(const CodeBook& book, uint64_t seed) {
  return run_pair(book, seed, short_plan(1, 0), "one_slot");
}

// Three slots with a responder in slot 0 only. The spacing is half of
// RX_LEAD, so the open times of slots 1 and 2 have passed when Response 0
// ends, and both are marked missed while that frame's CIR, first-path and
// relay work still runs. Record 0 must keep every figure of Response 0 and
// give both ToF from the set committed before START.
bool case_missed_after_response(const CodeBook& book, uint64_t seed) {
  Plan plan = short_plan(3, 0);
  plan.slot_spacing = RX_LEAD / 2;
  const Frame frame = build_frame(book.code(plan.code_len), 1 << plan.delta_log2, PRE_SYMS, book.sfd(SFD_SYMS));
  plan.final_offset = plan.resp_offset + 2 * plan.slot_spacing + int64_t(frame.chips.size() / 2) + 8000;
  plan.commit_early = true;
  return run_pair(book, seed, plan, "missed_after_response");
}

// A one-slot round with remote values before START. A second set is
// committed while the round record is formed, and after the round two
// commits meet each ranging record.
bool case_commit_in_record(const CodeBook& book, uint64_t seed) {
  Plan plan = short_plan(1, 0);
  plan.commit_early = true;
  plan.record_race = true;
  plan.commit_race = true;
  return run_pair(book, seed, plan, "commit_in_record");
}

bool case_third_of_three(const CodeBook& book, uint64_t seed) {
  return run_pair(book, seed, short_plan(3, 2), "third_of_three");
}

// The worst case of requirement target 4: N = 1,024 at (128, 4) with the
// shortest STS, where the responder's record waits for the Final's CIR,
// first paths and relay verdict.
bool case_long_symbols_sts(const CodeBook& book, uint64_t seed) {
  Plan plan;
  plan.code_len = 128;
  plan.delta_log2 = 2;
  plan.sts = true;
  plan.resp_offset = 16000;
  plan.final_offset = 30000;
  plan.rx_lead = 11000;
  plan.rx_window = 4000;
  return run_pair(book, seed, plan, "long_symbols_sts");
}

// MISSED SLOT
// An initiator alone runs a round whose Response never comes. The slot's
// record must be marked MISSED and carry no ToF and no figures, and the
// round still ends as done. RESP_OFFSET is written in two halves to check
// the byte strobes of the round registers.
bool case_missed_slot(const CodeBook& book, uint64_t seed) {
  const Trits code = book.code(CODE_LEN);
  const Trits sfd = book.sfd(SFD_SYMS);
  const Frame frame = build_frame(code, 1 << DELTA_LOG2, PRE_SYMS, sfd);
  const int64_t span = 128 * int64_t(frame.rmarker_chip);
  bool good = true;
  std::string note;
  auto fail = [&](const std::string& text) {
    if (note.empty()) note = text;
    good = false;
  };

  TopBench a(seed, false, WATCHDOG_CYCLES);
  a.reset(RESET_CYCLES);
  configure(a, code, sfd, false, short_plan(1, 0), good);
  const uint32_t resp_offset = uint32_t(256 * RESP_OFFSET);
  write_word(a, EU_REG_RESP_OFFSET, 0, good);
  good &= !a.apb().write(EU_REG_RESP_OFFSET, resp_offset, 0x3).slverr;
  good &= !a.apb().write(EU_REG_RESP_OFFSET, resp_offset, 0xC).slverr;
  const uint32_t read_back = read_word(a, EU_REG_RESP_OFFSET, good);
  if (read_back != resp_offset) fail(format_text("RESP_OFFSET 0x%08x after two half writes", read_back));

  const int64_t origin = counter_origin(a, good);
  const uint64_t round_time = uint64_t(256 * (int64_t(a.cycle()) - origin + ROUND_LEAD) + span) & TS_MASK;
  write_word(a, EU_REG_ROUND_TIME_LO, uint32_t(round_time), good);
  write_word(a, EU_REG_ROUND_TIME_HI, uint32_t(round_time >> 32), good);
  write_word(a, EU_REG_IRQ_ENABLE, EU_IRQ_ROUND_DONE, good);
  write_word(a, EU_REG_ROUND_CMD, EU_ROUND_CMD_START, good);
  const uint64_t limit = a.cycle() + uint64_t(ROUND_LEAD + FINAL_OFFSET + 20000);
  while (a.cycle() < limit && a.healthy() && !a.top().irq) a.tick();
  if (!a.top().irq) fail("no ROUND_DONE");

  const uint32_t status = read_word(a, EU_REG_ROUND_STATUS, good);
  if (EU_FIELD_GET(status, EU_ROUND_STATUS_END) != EU_ROUND_END_DONE ||
      EU_FIELD_GET(status, EU_ROUND_STATUS_MISSED) != 1 || (status & EU_ROUND_STATUS_ACTIVE))
    fail(format_text("ROUND_STATUS 0x%08x", status));
  const std::vector<FifoRecord> records = pop_records(a, good);
  if (records.size() != 1) {
    fail(format_text("%zu records", records.size()));
  } else {
    const FifoRecord& record = records.front();
    std::fprintf(stderr, "missed_slot: record %s\n", record_text(record).c_str());
    const uint32_t expected = EU_RECORD_MISSED | (8u << EU_RECORD_LENGTH_SHIFT);
    if (record.words[0] != expected) fail(format_text("header 0x%08x", record.words[0]));
    for (uint32_t w = 1; w < EU_RECORD_WORDS; ++w)
      if (record.words[w] != 0) fail(format_text("record word %u is 0x%08x", w, record.words[w]));
  }
  if (!a.healthy()) fail("the instance hung or asserted");
  if (!note.empty()) std::fprintf(stderr, "missed_slot: %s\n", note.c_str());
  return good;
}

// ABORT AND COUNTER BLOCK
// A round of two slots with a one-segment STS of 1,024 chips at spacing 4
// (B = 2 blocks) is aborted by ROUND_CMD before its Poll. STS_CTR must move
// on by B (M + 2) = 8 with the carry into the second word, ROUND_NUM must
// step, no record may be pushed, and while the round runs the CTRL starts are
// refused and the frame configuration is locked.
bool case_abort_counter(const CodeBook& book, uint64_t seed) {
  const Trits code = book.code(CODE_LEN);
  const Trits sfd = book.sfd(SFD_SYMS);
  bool good = true;
  std::string note;
  auto fail = [&](const std::string& text) {
    if (note.empty()) note = text;
    good = false;
  };

  TopBench a(seed, false, WATCHDOG_CYCLES);
  a.reset(RESET_CYCLES);
  configure(a, code, sfd, false, short_plan(2, 0), good);
  for (uint32_t word = 0; word < 4; ++word) write_word(a, uint16_t(EU_REG_KEY(word)), 0x01020304u * (word + 1), good);
  write_word(a, EU_REG_STS_CFG,
             EU_FIELD_SET(EU_STS_CFG_SEGS, 1) | EU_FIELD_SET(EU_STS_CFG_KCHIPS, 1) |
                 EU_FIELD_SET(EU_STS_CFG_MARGIN, 0x40),
             good);
  const uint32_t counter[4] = {0xFFFFFFFCu, 0x00000001u, 0x89ABCDEFu, 0x01234567u};
  for (uint32_t word = 0; word < 4; ++word) write_word(a, uint16_t(EU_REG_STS_CTR(word)), counter[word], good);
  write_word(a, EU_REG_ROUND_NUM, 0xFF, good);

  const int64_t origin = counter_origin(a, good);
  const uint64_t round_time = uint64_t(256 * (int64_t(a.cycle()) - origin + 50000)) & TS_MASK;
  write_word(a, EU_REG_ROUND_TIME_LO, uint32_t(round_time), good);
  write_word(a, EU_REG_ROUND_TIME_HI, uint32_t(round_time >> 32), good);
  write_word(a, EU_REG_IRQ_STATUS, EU_IRQ_ALL, good);
  write_word(a, EU_REG_ROUND_CMD, EU_ROUND_CMD_START, good);
  a.run(100);

  // lock and refusals inside the round
  const uint32_t status = read_word(a, EU_REG_STATUS, good);
  if (!(status & EU_STATUS_LOCKED)) fail(format_text("STATUS 0x%08x in a round", status));
  if (!a.apb().write(EU_REG_FRAME_CFG, 0).slverr) fail("FRAME_CFG written in a round");
  if (!a.apb().write(EU_REG_ROUND_TIME_LO, 0).slverr) fail("ROUND_TIME_LO written in a round");
  if (!a.apb().write(EU_REG_STS_CTR(0), 0).slverr) fail("STS_CTR0 written in a round");
  write_word(a, EU_REG_CTRL, EU_CTRL_RX_START, good);
  if (!(read_word(a, EU_REG_IRQ_STATUS, good) & EU_IRQ_ARM_ERROR)) fail("RX_START in a round set no ARM_ERROR");
  write_word(a, EU_REG_IRQ_STATUS, EU_IRQ_ALL, good);
  write_word(a, EU_REG_ROUND_CMD, EU_ROUND_CMD_START, good);
  if (!(read_word(a, EU_REG_IRQ_STATUS, good) & EU_IRQ_ARM_ERROR)) fail("a second START set no ARM_ERROR");

  write_word(a, EU_REG_ROUND_CMD, EU_ROUND_CMD_ABORT | EU_ROUND_CMD_START, good);
  a.run(20);
  const uint32_t round_status = read_word(a, EU_REG_ROUND_STATUS, good);
  if ((round_status & EU_ROUND_STATUS_ACTIVE) ||
      EU_FIELD_GET(round_status, EU_ROUND_STATUS_END) != EU_ROUND_END_CMD_ABORT ||
      EU_FIELD_GET(round_status, EU_ROUND_STATUS_ROUND) != 0xFF)
    fail(format_text("ROUND_STATUS 0x%08x after the abort", round_status));
  if (read_word(a, EU_REG_ROUND_NUM, good) != 0) fail("ROUND_NUM did not wrap to 0");
  if (!(read_word(a, EU_REG_IRQ_STATUS, good) & EU_IRQ_ROUND_DONE)) fail("no ROUND_DONE after the abort");
  if (read_word(a, EU_REG_FIFO_LEVEL, good) != 0) fail("a record after the abort");
  const uint32_t expected[4] = {0x00000004u, 0x00000002u, 0x89ABCDEFu, 0x01234567u};
  for (uint32_t word = 0; word < 4; ++word) {
    const uint32_t value = read_word(a, uint16_t(EU_REG_STS_CTR(word)), good);
    if (value != expected[word]) fail(format_text("STS_CTR%u 0x%08x, expected 0x%08x", word, value, expected[word]));
  }
  if (a.apb().read(EU_REG_FIFO_DATA).slverr == false) fail("FIFO_DATA read while empty gave no PSLVERR");
  if (!a.healthy()) fail("the instance hung or asserted");
  if (!note.empty()) std::fprintf(stderr, "abort_counter: %s\n", note.c_str());
  return good;
}

// END CODES
// Rounds on one instance that end without records: a Poll TX refused as
// late, CTRL ABORT, ZEROIZE, PLL lock loss, and a responder that hears no
// Poll. Each must give its END code, ROUND_DONE and an empty FIFO.
bool case_end_codes(const CodeBook& book, uint64_t seed) {
  const Trits code = book.code(CODE_LEN);
  const Trits sfd = book.sfd(SFD_SYMS);
  bool good = true;
  std::string note;
  auto fail = [&](const std::string& text) {
    if (note.empty()) note = text;
    good = false;
  };

  TopBench a(seed, false, WATCHDOG_CYCLES);
  a.reset(RESET_CYCLES);
  configure(a, code, sfd, false, short_plan(1, 0), good);
  const int64_t origin = counter_origin(a, good);

  struct Ending {
    const char* what;
    uint32_t end;
  };
  const Ending endings[] = {{"late Poll", EU_ROUND_END_POLL_LATE}, {"CTRL ABORT", EU_ROUND_END_CTRL_ABORT},
                            {"ZEROIZE", EU_ROUND_END_CTRL_ABORT},  {"PLL loss", EU_ROUND_END_PLL_LOSS},
                            {"no Poll", EU_ROUND_END_NO_POLL}};
  for (const Ending& ending : endings) {
    const bool late = ending.end == EU_ROUND_END_POLL_LATE;
    const bool responder = ending.end == EU_ROUND_END_NO_POLL;
    if (responder) write_word(a, EU_REG_ROUND_CFG, EU_ROUND_CFG_RESPONDER, good);
    const int64_t lead = late ? 10 : 50000;
    const uint64_t round_time = uint64_t(256 * (int64_t(a.cycle()) - origin + lead)) & TS_MASK;
    write_word(a, EU_REG_ROUND_TIME_LO, uint32_t(round_time), good);
    write_word(a, EU_REG_ROUND_TIME_HI, uint32_t(round_time >> 32), good);
    write_word(a, EU_REG_IRQ_STATUS, EU_IRQ_ALL, good);
    write_word(a, EU_REG_ROUND_CMD, EU_ROUND_CMD_START, good);
    a.run(50);
    if (ending.end == EU_ROUND_END_CTRL_ABORT) {
      write_word(a, EU_REG_CTRL, std::string(ending.what) == "ZEROIZE" ? EU_CTRL_ZEROIZE : EU_CTRL_ABORT, good);
    } else if (ending.end == EU_ROUND_END_PLL_LOSS) {
      a.top().pll_lock = 0;
      a.run(10);
      a.top().pll_lock = 1;
    }
    for (int n = 0; n < 4000 && (read_word(a, EU_REG_ROUND_STATUS, good) & EU_ROUND_STATUS_ACTIVE); ++n) a.run(10);
    a.run(10);
    const uint32_t status = read_word(a, EU_REG_ROUND_STATUS, good);
    if ((status & EU_ROUND_STATUS_ACTIVE) || EU_FIELD_GET(status, EU_ROUND_STATUS_END) != ending.end)
      fail(format_text("%s: ROUND_STATUS 0x%08x", ending.what, status));
    if (!(read_word(a, EU_REG_IRQ_STATUS, good) & EU_IRQ_ROUND_DONE)) fail(format_text("%s: no ROUND_DONE", ending.what));
    if (read_word(a, EU_REG_FIFO_LEVEL, good) != 0) fail(format_text("%s: a record was pushed", ending.what));
  }
  if (read_word(a, EU_REG_ROUND_NUM, good) != 5) fail("ROUND_NUM did not step once per round");
  if (!a.healthy()) fail("the instance hung or asserted");
  if (!note.empty()) std::fprintf(stderr, "end_codes: %s\n", note.c_str());
  return good;
}

// STS COUNTER BLOCK IN A ROUND
// An initiator alone runs one slot with a one-segment STS of 1,024 chips at
// spacing 4, so B = 2. The Poll at schedule index 0 must carry the STS of
// STS_CTR and the Final at index 2 that of STS_CTR + 4, both checked chip by
// chip at the port. At the end STS_CTR must read STS_CTR + 6.
bool case_sts_counter(const CodeBook& book, uint64_t seed) {
  Random random(seed * 131 + 3);
  const Trits code = book.code(CODE_LEN);
  const Trits sfd = book.sfd(SFD_SYMS);
  StsFormat layout;
  layout.segs = 1;
  layout.seg_kchips = 1;
  StsSecret secret;
  for (uint32_t& word : secret.key) word = uint32_t(random.next());
  for (uint32_t& word : secret.counter) word = uint32_t(random.next());
  secret.counter[0] = 0xFFFFFFFEu;
  bool good = true;
  std::string note;
  auto fail = [&](const std::string& text) {
    if (note.empty()) note = text;
    good = false;
  };

  TopBench a(seed, false, WATCHDOG_CYCLES);
  a.reset(RESET_CYCLES);
  configure(a, code, sfd, false, short_plan(1, 0), good);
  for (uint32_t word = 0; word < 4; ++word) write_word(a, uint16_t(EU_REG_KEY(word)), secret.key[word], good);
  for (uint32_t word = 0; word < 4; ++word)
    write_word(a, uint16_t(EU_REG_STS_CTR(word)), secret.counter[word], good);
  write_word(a, EU_REG_STS_CFG, layout.cfg_word(), good);
  write_word(a, EU_REG_STS_GAP, layout.gap_word(), good);

  const Frame plain = build_frame(code, 1 << DELTA_LOG2, PRE_SYMS, sfd);
  const int64_t span = 128 * int64_t(plain.rmarker_chip);
  const int64_t origin = counter_origin(a, good);
  const uint64_t round_time = uint64_t(256 * (int64_t(a.cycle()) - origin + ROUND_LEAD) + span) & TS_MASK;
  write_word(a, EU_REG_ROUND_TIME_LO, uint32_t(round_time), good);
  write_word(a, EU_REG_ROUND_TIME_HI, uint32_t(round_time >> 32), good);
  write_word(a, EU_REG_IRQ_ENABLE, EU_IRQ_ROUND_DONE, good);
  write_word(a, EU_REG_ROUND_CMD, EU_ROUND_CMD_START, good);
  const uint64_t limit = a.cycle() + uint64_t(ROUND_LEAD + FINAL_OFFSET + 20000);
  while (a.cycle() < limit && a.healthy() && !a.top().irq) a.tick();
  if (!a.top().irq) fail("no ROUND_DONE");

  // Each frame's chips at the port against the frame built with its counter block
  struct Sent {
    const char* name;
    uint64_t rmarker;
    uint32_t step;
  };
  const Sent sent[] = {{"Poll", round_time & ~uint64_t(0x7F), 0},
                       {"Final", (round_time + uint64_t(256 * FINAL_OFFSET)) & TS_MASK & ~uint64_t(0x7F), 4}};
  for (const Sent& frame_sent : sent) {
    StsSecret frame_secret = secret;
    frame_secret.counter = counter_plus(secret.counter, frame_sent.step);
    const Frame frame = build_sts_frame(code, 1 << DELTA_LOG2, PRE_SYMS, sfd, layout, frame_secret);
    const int64_t first_chip = int64_t(frame_sent.rmarker) - span;
    Trits seen(frame.chips.size(), 0);
    for (const TxCycle& cycle : a.tx()) {
      for (int lane = 0; lane < 2; ++lane) {
        const int bits = (cycle.chips >> (2 * lane)) & 3;
        const int64_t index = (256 * (int64_t(cycle.cycle) - origin) + 128 * lane - first_chip) / 128;
        if (index >= 0 && index < int64_t(seen.size())) seen[size_t(index)] = int8_t(bits == 1 ? 1 : bits == 3 ? -1 : 0);
      }
    }
    size_t wrong = 0;
    for (size_t index = 0; index < seen.size(); ++index) wrong += seen[index] != frame.chips[index];
    if (wrong) fail(format_text("%s: %zu of %zu chips differ from the frame", frame_sent.name, wrong, seen.size()));
  }

  const std::array<uint32_t, 4> expected = counter_plus(secret.counter, 6);
  for (uint32_t word = 0; word < 4; ++word) {
    const uint32_t value = read_word(a, uint16_t(EU_REG_STS_CTR(word)), good);
    if (value != expected[word]) fail(format_text("STS_CTR%u 0x%08x, expected 0x%08x", word, value, expected[word]));
  }
  if (!a.healthy()) fail("the instance hung or asserted");
  if (!note.empty()) std::fprintf(stderr, "sts_counter: %s\n", note.c_str());
  return good;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
    else if (argv[n][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[n]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);
  const CodeBook book(EU_CASES_DIR);

  struct Case {
    const char* name;
    bool (*run)(const CodeBook&, uint64_t);
  };
  const Case cases[] = {{"one_slot", case_one_slot},
                        {"third_of_three", case_third_of_three},
                        {"long_symbols_sts", case_long_symbols_sts},
                        {"missed_slot", case_missed_slot},
                        {"abort_counter", case_abort_counter},
                        {"end_codes", case_end_codes},
                        {"sts_counter", case_sts_counter},
                        {"missed_after_response", case_missed_after_response},
                        {"commit_in_record", case_commit_in_record}};
  int failures = 0;
  int ran = 0;
  for (const Case& entry : cases) {
    if (!only.empty() && only != entry.name) continue;
    ran++;
    bool good = false;
    try {
      good = entry.run(book, seed);
    } catch (const std::exception& error) {
      std::fprintf(stderr, "%s: %s\n", entry.name, error.what());
    }
    std::fflush(stderr);
    std::printf("%s round.%s seed=%llu\n", good ? "PASS" : "FAIL", entry.name, static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    failures += !good;
  }
  if (ran == 0) {
    std::printf("FAIL round: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}

#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Veu_tsr_range_tb.h"
#include "eu_model_range.h"
#include "eu_random.h"
#include "verilated.h"

using namespace eu;

namespace {

constexpr uint64_t kMask40 = (uint64_t(1) << 40) - 1;
constexpr int32_t kPpm = 65536;  // one ppm in clock_offset_t
constexpr uint64_t kWatchdogCycles = 2000;

// Accept to the first cycle of the response
constexpr uint64_t kLatencyBoth = 193;
constexpr uint64_t kLatencyDs = 102;
constexpr uint64_t kLatencySs = 92;
constexpr uint64_t kLatencyNone = 1;

struct Vector {
  std::string name;
  RangeRequest request;
  double true_tof = -1.0;  // time units, when the vector is a physical round
};

struct CaseResult {
  uint64_t vectors = 0;
  uint64_t errors = 0;
};

uint64_t expected_latency(const RangeRequest& request) {
  if (request.want_ds && request.want_ss) return kLatencyBoth;
  if (request.want_ds) return kLatencyDs;
  if (request.want_ss) return kLatencySs;
  return kLatencyNone;
}

// PHYSICAL ROUNDS
// The initiator A runs on our clock, the responder B runs fast by ppm. Each
// interval is the difference of two 40-bit timestamps, so any of them wraps.
Vector physical_round(Random& random, const std::string& name, double ppm, bool wrap) {
  const double rate = 1.0 + ppm * 1e-6;
  const double tof = random.uniform(0.0, 40000.0);
  const double reply_b = random.uniform(1e6, 3e8);
  const double reply_a = random.uniform(1e6, 3e8);
  const uint64_t start_a = wrap ? kMask40 - random.range(0, int64_t(4e8)) : random.next() & kMask40;
  const uint64_t start_b = wrap ? kMask40 - random.range(0, int64_t(4e8)) : random.next() & kMask40;

  // A: poll out, response in, final out. B: poll in, response out, final in.
  const uint64_t a_poll = start_a;
  const uint64_t a_resp = (a_poll + uint64_t(2 * tof + reply_b + 0.5)) & kMask40;
  const uint64_t a_final = (a_resp + uint64_t(reply_a + 0.5)) & kMask40;
  const uint64_t b_poll = start_b;
  const uint64_t b_resp = (b_poll + uint64_t(reply_b * rate + 0.5)) & kMask40;
  const uint64_t b_final = (b_resp + uint64_t((2 * tof + reply_a) * rate + 0.5)) & kMask40;

  Vector vector;
  vector.name = name;
  vector.request.ra = (a_resp - a_poll) & kMask40;
  vector.request.da = (a_final - a_resp) & kMask40;
  vector.request.rb = (b_final - b_resp) & kMask40;
  vector.request.db = (b_resp - b_poll) & kMask40;
  vector.request.r = vector.request.ra;
  vector.request.d = vector.request.db;
  vector.request.clock_offset = int32_t(ppm * kPpm);
  vector.true_tof = tof;
  return vector;
}

uint64_t edge_value(Random& random) {
  static const uint64_t values[] = {0, 1, 2, kMask40, kMask40 - 1, uint64_t(1) << 39,
                                    (uint64_t(1) << 39) - 1, uint64_t(1) << 20, 0xFFFFFFFF};
  if (random.chance(0.6)) return values[random.range(0, 8)];
  return random.next() & kMask40;
}

int32_t random_offset(Random& random) {
  switch (random.range(0, 3)) {
    case 0: return int32_t(random.next());
    case 1: return int32_t(random.range(-40 * kPpm, 40 * kPpm));
    case 2: return random.chance(0.5) ? INT32_MIN : INT32_MAX;
    default: return int32_t(random.range(-3, 3));
  }
}

void random_mode(Random& random, RangeRequest& request) {
  const int mode = int(random.range(0, 9));
  request.want_ds = mode != 1 && mode != 9;
  request.want_ss = mode != 2 && mode != 9;
}

Vector random_vector(Random& random) {
  Vector vector;
  RangeRequest& request = vector.request;
  const int kind = int(random.range(0, 3));
  switch (kind) {
    case 0:
      vector = physical_round(random, "range.random", random.uniform(-60.0, 60.0), random.chance(0.3));
      break;
    case 1:
      request.ra = random.next() & kMask40;
      request.rb = random.next() & kMask40;
      request.da = random.next() & kMask40;
      request.db = random.next() & kMask40;
      request.r = random.next() & kMask40;
      request.d = random.next() & kMask40;
      break;
    case 2: {
      const int bits = int(random.range(1, 40));
      for (uint64_t* field : {&request.ra, &request.rb, &request.da, &request.db, &request.r,
                              &request.d})
        *field = random.next() >> (64 - bits);
      break;
    }
    default:
      for (uint64_t* field : {&request.ra, &request.rb, &request.da, &request.db, &request.r,
                              &request.d})
        *field = edge_value(random);
      break;
  }
  vector.name = "range.random";
  if (kind != 0 || random.chance(0.5)) {
    request.clock_offset = random_offset(random);
    vector.true_tof = -1.0;
  }
  random_mode(random, request);
  return vector;
}

// A single-sided vector whose exact ToF is target + 1/2 in 2^-6 units. With
// an offset of 10^6 the correction is D/2048 units of 2^-6.
Vector half_way(const std::string& name, int64_t target) {
  int64_t q = int64_t(1) << 27;
  while (((target - q) % 32 + 32) % 32 != 0) q++;
  Vector vector;
  vector.name = name;
  vector.request.want_ds = false;
  vector.request.d = uint64_t(2048 * q + 1024);
  vector.request.r = uint64_t(int64_t(vector.request.d) + (target - q) / 32);
  vector.request.clock_offset = 1000000;
  return vector;
}

Vector make(const std::string& name, uint64_t ra, uint64_t rb, uint64_t da, uint64_t db, uint64_t r,
            uint64_t d, int32_t offset, bool ds = true, bool ss = true) {
  Vector vector;
  vector.name = name;
  vector.request = {ds, ss, ra & kMask40, rb & kMask40, da & kMask40, db & kMask40,
                    r & kMask40, d & kMask40, offset};
  return vector;
}

std::vector<Vector> directed(Random& random) {
  std::vector<Vector> list;
  const uint64_t max = kMask40;

  // wrap of every interval, with the top bit set as well
  for (int round = 0; round < 200; round++)
    list.push_back(physical_round(random, "range.wrap", random.uniform(-40.0, 40.0), true));
  const uint64_t big = (uint64_t(1) << 39) + 12345;
  for (int field = 0; field < 6; field++) {
    uint64_t values[6] = {100000000, 100000000 + 400, 100000000, 100000000 - 400, 100000000 + 800,
                          100000000};
    values[field] = big;
    list.push_back(make("range.wrap", values[0], values[1], values[2], values[3], values[4],
                        values[5], 40 * kPpm));
  }

  // zero and all-ones values
  list.push_back(make("range.zero_ones", 0, 0, 0, 0, 0, 0, 0));
  list.push_back(make("range.zero_ones", max, max, max, max, max, max, -1));
  list.push_back(make("range.zero_ones", max, 0, 0, 0, max, 0, INT32_MAX));
  list.push_back(make("range.zero_ones", 0, max, 0, 0, 0, max, INT32_MIN));
  list.push_back(make("range.zero_ones", 0, 0, max, 0, max, max, 0));
  list.push_back(make("range.zero_ones", 0, 0, 0, max, 0, max, 0));
  list.push_back(make("range.zero_ones", 1, 0, 0, 0, 1, 0, 0));
  list.push_back(make("range.zero_ones", 1, 1, 1, 1, 1, 1, 1));

  // largest numerator and the zero or widest denominator
  list.push_back(make("range.numerator", max, max, 0, 0, max, 0, 0));
  list.push_back(make("range.numerator", 0, 0, max, max, 0, max, 0));
  list.push_back(make("range.numerator", max, max, max, max, 0, max, INT32_MIN));
  list.push_back(make("range.numerator", max, max, 1, 0, max, 1, INT32_MAX));
  list.push_back(make("range.numerator", uint64_t(1) << 30, uint64_t(1) << 30, 0, 0, 0, 0, 0));
  list.push_back(make("range.numerator", uint64_t(1) << 27, uint64_t(1) << 27, 0, 0, 0, 0, 0));
  list.push_back(make("range.denominator", 0, 0, 0, 0, 5, 3, 0));
  list.push_back(make("range.denominator", 0, 0, 0, 0, 5, 3, 0, true, false));
  list.push_back(make("range.denominator", 0, 1, 0, 0, 0, 0, 0));
  list.push_back(make("range.denominator", 0, 0, 0, 1, 0, 0, 0));
  for (int i = 0; i < 100; i++) {
    const uint64_t x = (uint64_t(1) << 27) + random.range(-100000, 100000);
    list.push_back(make("range.denominator", x, x + random.range(0, 3), random.range(0, 3),
                        random.range(0, 3), 0, 0, 0));
  }

  // negative results
  for (int i = 0; i < 100; i++) {
    const uint64_t reply = random.range(1000000, 200000000);
    list.push_back(make("range.negative", reply - random.range(0, 5000), reply, reply, reply,
                        reply - random.range(0, 5000), reply, random_offset(random)));
  }
  list.push_back(make("range.negative", 0, 0, 1, 1, 0, 1, 0));

  // clock offsets at +-40 ppm and at the ends of the format
  for (double ppm : {40.0, -40.0, 39.999, -39.999, 0.0}) {
    for (int i = 0; i < 50; i++) list.push_back(physical_round(random, "range.offset", ppm, false));
  }
  for (int32_t offset : {INT32_MIN, INT32_MAX, INT32_MIN + 1, -1, 1, 40 * kPpm, -40 * kPpm}) {
    list.push_back(make("range.offset", 0, 0, 0, 0, 0, max, offset, false, true));
    list.push_back(make("range.offset", 0, 0, 0, 0, max, max, offset, false, true));
    list.push_back(make("range.offset", 0, 0, 0, 0, 0, 100000000, offset, false, true));
  }

  // rounding and saturation at the edges of the word
  for (int64_t target : {int64_t(INT32_MAX), int64_t(INT32_MAX) - 1, int64_t(INT32_MIN),
                         int64_t(INT32_MIN) - 1, int64_t(0), int64_t(-1), int64_t(5), int64_t(-6)})
    list.push_back(half_way("range.rounding", target));

  // each mode alone
  for (int mode = 0; mode < 4; mode++) {
    for (int i = 0; i < 20; i++) {
      Vector vector = physical_round(random, "range.modes", random.uniform(-40.0, 40.0), false);
      vector.request.want_ds = mode & 1;
      vector.request.want_ss = mode & 2;
      list.push_back(vector);
    }
  }
  return list;
}

// Physical rounds must land on the true ToF. DS-TWR is exact to first order
// and the compensated single-sided result to the offset's second order.
bool near_truth(const Vector& vector, const RangeResponse& response) {
  if (vector.true_tof < 0) return true;
  const double tolerance = 2.0;
  if (vector.request.want_ds &&
      (!response.ds_valid || std::abs(response.ds_tof / 64.0 - vector.true_tof) > tolerance))
    return false;
  if (vector.request.want_ss &&
      (!response.ss_valid || std::abs(response.ss_tof / 64.0 - vector.true_tof) > tolerance))
    return false;
  return true;
}

void print_response(const char* label, const RangeResponse& response) {
  std::printf("  %s ds %d/%d/%d %" PRId32 " ss %d/%d %" PRId32 "\n", label, response.ds_valid,
              response.ds_zero, response.ds_overflow, response.ds_tof, response.ss_valid,
              response.ss_overflow, response.ss_tof);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t count = 100000;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--vectors") && i + 1 < argc)
      count = std::strtoull(argv[++i], nullptr, 0);
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Veu_tsr_range_tb>(context.get());
  Random random(seed);
  Random pacing(seed * 7 + 3);

  std::deque<Vector> queue;
  for (const Vector& vector : directed(random)) queue.push_back(vector);
  for (uint64_t i = 0; i < count; i++) queue.push_back(random_vector(random));

  std::map<std::string, CaseResult> results;
  for (const Vector& vector : queue) results[vector.name];
  results["range.latency"];
  results["range.handshake"];

  // RESET
  dut->clk = 0;
  dut->rst_n = 0;
  dut->req_valid = 0;
  dut->resp_ready = 0;
  for (int i = 0; i < 4; i++) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }
  dut->rst_n = 1;

  // RUN
  std::deque<std::pair<Vector, uint64_t>> flight;  // accepted, with the accept cycle
  bool driving = false;
  bool answered = false;  // response of the request in flight already seen
  uint64_t cycle = 0;
  uint64_t idle = 0;
  double ready_rate = 1.0;
  bool watchdog = false;
  uint64_t compared = 0;
  const auto wall_start = std::chrono::steady_clock::now();

  while (!queue.empty() || !flight.empty()) {
    if (cycle % 4096 == 0) ready_rate = pacing.chance(0.3) ? 1.0 : pacing.uniform(0.05, 0.9);

    if (!driving && !queue.empty() && pacing.chance(0.7)) {
      const RangeRequest& request = queue.front().request;
      dut->req_ds = request.want_ds;
      dut->req_ss = request.want_ss;
      dut->ra = request.ra;
      dut->rb = request.rb;
      dut->da = request.da;
      dut->db = request.db;
      dut->r = request.r;
      dut->d = request.d;
      dut->clock_offset = uint32_t(request.clock_offset);
      dut->req_valid = 1;
      driving = true;
    }
    dut->resp_ready = pacing.chance(ready_rate);
    dut->clk = 0;
    dut->eval();

    // SAMPLE BEFORE THE EDGE
    const bool accept = dut->req_valid && dut->req_ready;
    if (dut->resp_valid && dut->resp_ready) results["range.handshake"].vectors++;
    if (dut->resp_valid) {
      if (flight.empty()) {
        results["range.handshake"].errors++;
        std::printf("response with no request at cycle %" PRIu64 "\n", cycle);
      } else if (!answered) {
        answered = true;
        const uint64_t latency = cycle - flight.front().second;
        CaseResult& result = results["range.latency"];
        result.vectors++;
        if (latency != expected_latency(flight.front().first.request)) {
          if (result.errors++ < 5)
            std::printf("latency %" PRIu64 " for modes ds %d ss %d\n", latency,
                        flight.front().first.request.want_ds, flight.front().first.request.want_ss);
        }
      }
      if (dut->resp_ready && !flight.empty()) {
        const Vector& vector = flight.front().first;
        RangeResponse seen;
        seen.ds_valid = dut->ds_valid;
        seen.ds_zero = dut->ds_zero;
        seen.ds_overflow = dut->ds_overflow;
        seen.ds_tof = int32_t(dut->ds_tof);
        seen.ss_valid = dut->ss_valid;
        seen.ss_overflow = dut->ss_overflow;
        seen.ss_tof = int32_t(dut->ss_tof);
        const RangeResponse expected = range_model(vector.request);
        CaseResult& result = results[vector.name];
        result.vectors++;
        compared++;
        const bool truth = near_truth(vector, expected);
        if (!(seen == expected) || !truth) {
          if (result.errors++ < 5) {
            const RangeRequest& q = vector.request;
            std::printf("%s mismatch%s: ra %" PRIu64 " rb %" PRIu64 " da %" PRIu64 " db %" PRIu64
                        " r %" PRIu64 " d %" PRIu64 " offset %" PRId32 " ds %d ss %d\n",
                        vector.name.c_str(), truth ? "" : " (model far from the true ToF)", q.ra,
                        q.rb, q.da, q.db, q.r, q.d, q.clock_offset, q.want_ds, q.want_ss);
            print_response("rtl  ", seen);
            print_response("model", expected);
          }
        }
        flight.pop_front();
        answered = false;
      }
    }
    if (accept) {
      flight.emplace_back(queue.front(), cycle);
      queue.pop_front();
      driving = false;
      if (flight.size() > 1) results["range.handshake"].errors++;
    }

    dut->clk = 1;
    dut->eval();
    if (accept) dut->req_valid = 0;
    cycle++;

    idle = (accept || (dut->resp_valid && dut->resp_ready)) ? 0 : idle + 1;
    if (idle > kWatchdogCycles) {
      std::printf("watchdog: %" PRIu64 " cycles without a handshake at cycle %" PRIu64 "\n",
                  kWatchdogCycles, cycle);
      watchdog = true;
      break;
    }
    if (context->gotFinish()) break;
  }
  dut->final();

  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  std::printf("%" PRIu64 " vectors compared in %" PRIu64 " cycles, %.1f s, %.0f vectors/s\n",
              compared, cycle, seconds, compared / seconds);

  bool all = true;
  for (auto& [name, result] : results) {
    const bool pass = !watchdog && result.errors == 0 && result.vectors > 0;
    all = all && pass;
    std::printf("%s %s (%" PRIu64 " vectors, %" PRIu64 " errors)\n", pass ? "PASS" : "FAIL",
                name.c_str(), result.vectors, result.errors);
  }
  return all ? 0 : 1;
}

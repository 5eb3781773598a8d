#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <tuple>
#include <type_traits>
#include <utility>
#include <vector>

#include "Veu_sfd_offset.h"
#include "eu_model_sfd_offset.h"
#include "eu_random.h"

using namespace eu;

namespace {

constexpr int RX_SEARCH = 1;
constexpr int RX_PREAMBLE = 2;
constexpr int CORR_MAX = 896;
constexpr uint64_t ARM_CYCLE = 4;
constexpr uint64_t DETECT_CYCLE = 120;
constexpr int kNoHit = -1;
constexpr int kModelOnly = -2;  // the first hit is held only to the model

const std::vector<int> kSfd16 = {1, -1, -1, -1, -1, -1, 1, -1, 1, -1, -1, 1, 1, 0, -1, 1};
const std::vector<int> kSfd8 = {-1, 0, -1, 1, 0, 1, 1, -1};
const std::vector<int> kSfd8Steps = {1, 1, 1, -1, -1, -1, 1, -1};
const std::vector<int> kSfd8Random = {1, -1, -1, 1, 1, 1, 1, -1};

struct Path {
  int offset = 0;        // chips after the reference path
  double amplitude = 0;  // correlator units
  bool preamble = true;
  bool sfd = true;
  bool edge = false;  // a code sidelobe: (s_k - s_{k+1}) / 2 instead of s_k
  double phase = -1.0;  // radians, 0.3 per chip offset when negative
  double tail = 0.0;    // output in the symbol after the preamble, for a path without the SFD
};

struct Slip {
  int cycle = 0;  // after the detection
  int lane = 0;
  bool skip = false;  // or an invalid lane
};

struct Case {
  std::string name;
  int code_len = 31;
  int delta_log2 = 1;
  std::vector<int> pattern = kSfd16;
  int pre_syms = 24;
  std::vector<Path> paths;
  double sigma = 20.0;     // correlator noise per rail
  double turn = 0.01;      // carrier residual per symbol, turns
  double dc = 0.0;         // common output at every offset after the preamble, decaying over ten symbols
  int borrow_every = 0;    // cycles between lanes dropped by the interpolator, 0 for none
  int skip_every = 0;      // cycles between lanes that pass over an address, 0 for none
  std::vector<Slip> slips;
  bool enable = true;
  int fraction = 0x80;
  int expect_offset = -1;  // or kNoHit, or kModelOnly
  uint64_t seed = 1;
};

// Timebase of the frame after detection, with a lane dropped or an address
// passed over now and then, and the pair phase that acquisition gives with
// it. The slips come after the detection only, so that lane 0 of the
// detection cycle holds an even address.
class Timebase {
 public:
  Timebase(int n, int borrow_every, int skip_every, const std::vector<Slip>& slips)
      : n_(n), borrow_every_(borrow_every), skip_every_(skip_every), slips_(slips) {}

  SfdOffsetTimebase next(uint64_t cycle) {
    SfdOffsetTimebase out;
    out.preamble = cycle >= DETECT_CYCLE;
    out.pair_phase = phase_;
    const int64_t since = int64_t(cycle) - int64_t(DETECT_CYCLE);
    int count = count_;
    int slips = 0;
    for (int lane = 0; lane < 4; ++lane) {
      bool drop = borrow_every_ > 0 && since > 0 && since % borrow_every_ == 0 && lane == 1;
      bool skip = skip_every_ > 0 && since > 0 && since % skip_every_ == 0 && lane == 2;
      for (const Slip& slip : slips_)
        if (slip.cycle == since && slip.lane == lane) (slip.skip ? skip : drop) = true;
      slips += drop || skip;
      out.lane_valid[size_t(lane)] = !drop;
      if (drop) {
        out.addr[size_t(lane)] = 0;
        continue;
      }
      const int step = skip ? 2 : 1;
      if (addr_ + step >= n_) ++count;
      addr_ = (addr_ + step) % n_;
      out.addr[size_t(lane)] = addr_;
      if (lane == 0) out.sym_count = count;
    }
    if (!out.lane_valid[0]) out.sym_count = count_;
    count_ = count;
    phase_ = out.preamble ? phase_ ^ (slips & 1) : 0;
    return out;
  }

 private:
  int n_;
  int borrow_every_;
  int skip_every_;
  std::vector<Slip> slips_;
  int addr_ = -1;
  int count_ = 0;
  int phase_ = 0;
};

// Address of a chip as acquisition places it: its even lane, or else lane 1
// or 3 at pair phase 0, and lane 1 or lane 3 of the cycle before at pair
// phase 1. -1 when neither lane is valid.
int chip_address(const SfdOffsetTimebase& frame, const SfdOffsetTimebase& before, int chip) {
  const size_t even = size_t(2 * chip);
  if (frame.lane_valid[even]) return frame.addr[even];
  if (frame.pair_phase == 0) return frame.lane_valid[even + 1] ? frame.addr[even + 1] : -1;
  if (chip == 1) return frame.lane_valid[1] ? frame.addr[1] : -1;
  return before.lane_valid[3] ? before.addr[3] : -1;
}


struct Bench {
  std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  std::unique_ptr<Veu_sfd_offset> dut;

  Bench() {
    context->randReset(2);
    dut.reset(new Veu_sfd_offset(context.get(), "sfd_offset"));
  }
  ~Bench() { dut->final(); }

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }
};

uint64_t pack_corr(int i, int q) {
  const uint64_t mask = (1u << 11) - 1;
  return (uint64_t(q) & mask) << 11 | (uint64_t(i) & mask);
}

bool run_case(const Case& spec, uint64_t seed, bool model_only) {
  const int n = 2 * (spec.code_len << spec.delta_log2);
  const int a_ref = n - SfdOffsetModel::D0 - (2 << spec.delta_log2);
  const int sfd_len = int(spec.pattern.size());
  Random random(seed * 1000 + spec.seed);

  SfdOffsetConfig config;
  config.sym_samples = n;
  config.delta_log2 = spec.delta_log2;
  config.pattern = spec.pattern;
  config.enable = spec.enable;
  config.fraction = spec.fraction;
  config.noise = int(std::lround(16.0 * 1.2 * spec.sigma));
  SfdOffsetModel model(config);

  Bench bench;
  auto& dut = *bench.dut;
  dut.rst_n = 0;
  bench.tick();
  bench.tick();
  dut.rst_n = 1;
  dut.sfd_len = uint8_t(sfd_len);
  for (int w = 0; w < 4; ++w) dut.sfd_pattern[w] = 0;
  for (int m = 0; m < sfd_len; ++m) {
    const uint32_t trit = spec.pattern[size_t(m)] > 0 ? 1u : spec.pattern[size_t(m)] < 0 ? 3u : 0u;
    dut.sfd_pattern[m / 16] |= trit << (2 * (m % 16));
  }
  dut.search_en = spec.enable;
  dut.search_frac = uint8_t(spec.fraction);
  dut.sym_samples = uint16_t(n);
  dut.delta_log2 = uint8_t(spec.delta_log2);
  dut.noise = uint16_t(config.noise);

  // The frame ends two symbols after its SFD.
  const uint64_t symbol_cycles = uint64_t(n / 4);
  const uint64_t end = DETECT_CYCLE + uint64_t(spec.pre_syms + sfd_len + 2) * symbol_cycles;
  Timebase timebase(n, spec.borrow_every, spec.skip_every, spec.slips);
  SfdOffsetTimebase before;
  std::vector<std::array<std::array<int, 2>, 2>> outputs;  // per cycle, driven four cycles later
  std::vector<SfdOffsetHit> seen;
  std::vector<std::string> faults;

  for (uint64_t cycle = 0; cycle < end + 20; ++cycle) {
    dut.arm = cycle == ARM_CYCLE;
    dut.clear = cycle == ARM_CYCLE || cycle == DETECT_CYCLE;
    const SfdOffsetTimebase frame = timebase.next(cycle);

    // CORRELATOR OUTPUTS OF THIS CYCLE'S CHIPS
    std::array<std::array<int, 2>, 2> y{};
    for (int c = 0; c < 2; ++c) {
      const int address = chip_address(frame, before, c);
      double re = spec.sigma * random.gauss();
      double im = spec.sigma * random.gauss();
      if (address >= 0 && frame.preamble) {
        const int u = ((address - a_ref) % n + n) % n >> 1;
        int count = frame.sym_count;
        if (c > 0 && frame.lane_valid[0] && frame.addr[0] > address) ++count;
        const int k = count - (address < a_ref ? 1 : 0);
        if (u < model.span() && k >= spec.pre_syms) {
          const double level = spec.dc * std::exp(-double(k - spec.pre_syms) / 10.0);
          re += level * std::cos(2.0 * M_PI * spec.turn * k);
          im += level * std::sin(2.0 * M_PI * spec.turn * k);
        }
        for (const Path& path : spec.paths) {
          if (u != path.offset) continue;
          auto sent = [&](int index) -> double {
            if (index < spec.pre_syms) return path.preamble ? 1.0 : 0.0;
            if (!path.sfd && index == spec.pre_syms) return path.tail;
            if (index < spec.pre_syms + sfd_len) return path.sfd ? spec.pattern[size_t(index - spec.pre_syms)] : 0.0;
            return 0.0;
          };
          const double symbol = path.edge ? 0.5 * (sent(k) - sent(k + 1)) : sent(k);
          const double angle = 2.0 * M_PI * spec.turn * k + (path.phase < 0.0 ? 0.3 * path.offset : path.phase);
          re += path.amplitude * symbol * std::cos(angle);
          im += path.amplitude * symbol * std::sin(angle);
        }
      }
      y[size_t(c)][0] = std::clamp(int(std::lround(re)), -CORR_MAX, CORR_MAX);
      y[size_t(c)][1] = std::clamp(int(std::lround(im)), -CORR_MAX, CORR_MAX);
    }
    outputs.push_back(y);
    model.step(cycle, frame, y);
    before = frame;

    // DRIVE
    uint8_t lane_valid = 0;
    uint64_t addr = 0;
    for (int lane = 0; lane < 4; ++lane) {
      lane_valid |= uint8_t(frame.lane_valid[size_t(lane)]) << lane;
      addr |= uint64_t(frame.addr[size_t(lane)]) << (10 * lane);
    }
    dut.lane_valid = lane_valid;
    dut.addr = addr;
    dut.sym_count = uint16_t(frame.sym_count);
    dut.frame_state = frame.preamble ? RX_PREAMBLE : RX_SEARCH;
    dut.pair_phase = frame.pair_phase;
    uint64_t corr = 0;
    if (cycle >= 4) {
      const auto& late = outputs[size_t(cycle - 4)];
      corr = pack_corr(late[0][0], late[0][1]) | pack_corr(late[1][0], late[1][1]) << 22;
    }
    dut.y = corr;
    dut.eval();

    // COMPARE
    auto& hits = model.hits();
    const bool want = !hits.empty() && hits.front().cycle == cycle;
    if (model_only) {
      if (want) seen.push_back(hits.front());
      if (want) hits.pop_front();
      bench.tick();
      continue;
    }
    if (dut.hit) seen.push_back({cycle, int(dut.hit_sym), int(dut.hit_offset), 0});
    if (dut.hit && !want) {
      faults.push_back("cycle " + std::to_string(cycle) + ": hit for symbol " + std::to_string(dut.hit_sym) +
                       " offset " + std::to_string(dut.hit_offset) + " not expected");
    } else if (want && !dut.hit) {
      faults.push_back("cycle " + std::to_string(cycle) + ": expected hit for symbol " +
                       std::to_string(hits.front().sym) + " offset " + std::to_string(hits.front().offset));
    } else if (want && (int(dut.hit_sym) != hits.front().sym || int(dut.hit_offset) != hits.front().offset)) {
      faults.push_back("cycle " + std::to_string(cycle) + ": hit symbol " + std::to_string(dut.hit_sym) +
                       " offset " + std::to_string(dut.hit_offset) + ", expected " +
                       std::to_string(hits.front().sym) + " and " + std::to_string(hits.front().offset));
    }
    if (want) hits.pop_front();
    bench.tick();
  }

  // CHECKS AGAINST THE FRAME
  const int last_sfd = spec.pre_syms + sfd_len - 1;
  if (spec.expect_offset == kNoHit) {
    if (!seen.empty()) faults.push_back("hit where none is expected");
  } else if (spec.expect_offset == kModelOnly) {
    if (seen.empty()) faults.push_back("no hit");
  } else if (seen.empty()) {
    faults.push_back("no hit");
  } else if (seen.front().sym != last_sfd || seen.front().offset != spec.expect_offset) {
    faults.push_back("first hit at symbol " + std::to_string(seen.front().sym) + " offset " +
                     std::to_string(seen.front().offset) + ", expected " + std::to_string(last_sfd) + " and " +
                     std::to_string(spec.expect_offset));
  }

  std::printf("%s sfd_offset%s.%s seed=%" PRIu64 " span=%d threshold=%d of %d hits=%zu barred=%d\n",
              faults.empty() ? "PASS" : "FAIL", model_only ? ".model" : "", spec.name.c_str(), seed, model.span(),
              model.threshold(), model.nonzero(), seen.size(), model.barred());
  for (size_t k = 0; k < faults.size() && k < 8; ++k) std::printf("    %s\n", faults[k].c_str());
  return faults.empty();
}

std::vector<Case> build_cases() {
  std::vector<Case> cases;
  {
    Case c;
    c.name = "replace_10_L31_d2";
    c.paths = {{0, 300, true, false}, {10, 200, false, true}};
    c.expect_offset = 10;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "overlay_25_L63_d2";
    c.code_len = 63;
    c.paths = {{0, 400, true, false}, {25, 150, true, true}, {29, 60, true, true}};
    c.expect_offset = 25;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "last_offset_L127_d4";
    c.code_len = 127;
    c.delta_log2 = 2;
    c.paths = {{0, 300, true, false}, {31, 200, false, true}};
    c.expect_offset = 31;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "benign_L31_d2";
    c.paths = {{0, 300, true, true}, {3, 120, true, true}};
    c.expect_offset = 0;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "sidelobe_L15_d2";
    c.code_len = 15;
    c.paths = {{0, 300, true, true}, {2, 150, true, true, true}};
    c.expect_offset = 0;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "short_span_L15_d2";
    c.code_len = 15;
    c.paths = {{0, 300, true, false}, {12, 200, false, true}};
    c.expect_offset = 12;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "sfd8_off_L63_d2";
    c.code_len = 63;
    c.pattern = kSfd8;
    c.paths = {{0, 300, true, false}, {6, 200, false, true}};
    c.expect_offset = kNoHit;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "borrows_L31_d2";
    c.paths = {{0, 300, true, false}, {7, 250, false, true}};
    c.borrow_every = 53;
    c.expect_offset = kModelOnly;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "skips_L31_d2";
    c.paths = {{0, 300, true, false}, {9, 250, false, true}};
    c.skip_every = 47;
    c.expect_offset = kModelOnly;
    cases.push_back(c);
  }

  // CHIPS AT PAIR PHASE 1
  // One invalid lane soon after the detection leaves the pair phase at 1 for
  // the rest of the frame. Further slips of both kinds at both phases fall on
  // the SFD, with invalid even lanes, whose chips take the address of their
  // other lane, and skips at phase 1, which pass over an offset.
  {
    Case c;
    c.name = "phase1_replace_10_L31_d2";
    c.paths = {{0, 300, true, false}, {10, 200, false, true}};
    c.slips = {{100, 1, false}};
    c.expect_offset = 10;
    cases.push_back(c);
    c.name = "phase1_slips_L31_d2";
    c.slips = {{100, 1, false}, {400, 0, false}, {500, 0, false}, {650, 1, true},  {700, 2, false},
               {800, 2, false}, {850, 2, true},  {950, 3, true},  {1000, 3, false}};
    cases.push_back(c);
    c.name = "phase1_slips_L63_d2";
    c.code_len = 63;
    c.paths = {{0, 400, true, false}, {25, 150, true, true}, {29, 60, true, true}};
    c.slips = {{100, 3, false}, {1500, 0, false}, {1560, 0, false}, {1700, 0, true}, {1800, 2, false},
               {1900, 1, true}, {2000, 2, true},  {2100, 3, true},  {2200, 2, false}};
    c.expect_offset = 25;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "noise_only_L31_d2";
    c.pre_syms = 48;
    c.expect_offset = kNoHit;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "disabled_L31_d2";
    c.paths = {{0, 300, true, false}, {10, 200, false, true}};
    c.enable = false;
    c.expect_offset = kNoHit;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "zero_fraction_L31_d2";
    c.paths = {{0, 300, true, false}, {10, 200, false, true}};
    c.fraction = 0;
    c.expect_offset = kNoHit;
    cases.push_back(c);
  }

  // SCORE TIES
  // Precursors one and two chips ahead of a strong genuine path score as
  // fully as the path, and the larger strength wins the tie.
  {
    Case c;
    c.name = "tie_precursors_L63_d2";
    c.code_len = 63;
    c.paths = {{0, 300, true, false}, {8, 60, false, true}, {9, 110, false, true}, {10, 400, false, true}};
    c.expect_offset = 10;
    cases.push_back(c);
  }
  // Equal scores and equal strengths go to the earlier offset, one unit
  // more on the later offset moves the hit there.
  {
    Case c;
    c.name = "tie_equal_strength_L31_d2";
    c.paths = {{0, 300, true, false}, {5, 200, false, true, false, 0.4}, {12, 200, false, true, false, 0.4}};
    c.sigma = 0.0;
    c.turn = 0.0;
    c.expect_offset = 5;
    cases.push_back(c);
    c.name = "tie_later_stronger_by_one_L31_d2";
    c.paths[2].amplitude = 201.0;
    c.expect_offset = 12;
    cases.push_back(c);
  }

  // PREAMBLE WITHOUT AN SFD
  // The preamble ends and only noise follows. The older places of every path
  // offset hold preamble entries, which agree with these patterns in most
  // places, so the products of the last preamble output with noise must not
  // pass one to three symbols later. The weaker neighbours of the strong path
  // end with it.
  {
    const std::vector<Path> channel = {{0, 600, true, false}, {1, 240, true, false}, {9, 400, true, false},
                                       {10, 160, true, false}, {17, 300, true, false}, {18, 100, true, false}};
    for (const auto& [name, code_len, delta_log2, pattern] :
         std::vector<std::tuple<std::string, int, int, std::vector<int>>>{
             {"preamble_end_L31_d2", 31, 1, kSfd8Steps},
             {"preamble_end_L63_d2", 63, 1, kSfd8Steps},
             {"preamble_end_L31_d4", 31, 2, kSfd8Steps},
             {"preamble_end_L127_d2", 127, 1, kSfd8Steps},
             {"preamble_end_ternary26_d2", 26, 1, kSfd8Steps},
             {"preamble_end_random8_L63_d2", 63, 1, kSfd8Random},
             {"preamble_end_sfd16_L31_d2", 31, 1, kSfd16}}) {
      Case c;
      c.name = name;
      c.code_len = code_len;
      c.delta_log2 = delta_log2;
      c.pattern = pattern;
      c.pre_syms = 32;
      c.paths = channel;
      c.expect_offset = kNoHit;
      cases.push_back(c);
    }
  }
  // Ternary code: a code sidelobe whose output turns over in the symbol where
  // the preamble ends, and the common output that the DC removal leaves at
  // every offset when the code's sum is not zero. The sidelobe's end entry
  // meets a negative place of the pattern four symbols later, while the
  // decaying common output fills the newer places with positive entries.
  {
    Case c;
    c.name = "preamble_end_sidelobes_ternary26_d2";
    c.code_len = 26;
    c.pattern = kSfd8Steps;
    c.pre_syms = 32;
    c.paths = {{0, 600, true, false}, {1, 150, true, false}, {4, 100, true, false, false, -1.0, -1.0},
               {9, 80, true, false, false, -1.0, 0.5}, {17, 90, true, false, false, -1.0, -0.8}};
    c.dc = 100.0;
    c.expect_offset = kNoHit;
    cases.push_back(c);
  }
  // A weak preamble alone, whose end stays balanced in noise more often.
  {
    Case c;
    c.name = "preamble_end_weak_L31_d2";
    c.pattern = kSfd8Steps;
    c.pre_syms = 32;
    c.paths = {{0, 400, true, false}, {5, 200, true, false}, {21, 240, true, false}};
    c.expect_offset = kNoHit;
    cases.push_back(c);
  }

  // GENUINE SFD NEXT TO EDGES
  // The SFD of a strong genuine path after a relay's preamble, with code
  // sidelobes that carry energy only where the SFD changes sign. Their edges
  // lie far below the path and must not bar its window.
  {
    Case c;
    c.name = "replace_sidelobes_L31_d2";
    c.pattern = kSfd8Steps;
    c.paths = {{0, 300, true, false}, {10, 500, false, true}, {8, 150, false, true, true}, {13, 150, false, true, true}};
    c.expect_offset = 10;
    cases.push_back(c);
  }
  // A genuine SFD at four times the noise after a strong relay preamble.
  {
    Case c;
    c.name = "replace_low_snr_L63_d2";
    c.code_len = 63;
    c.pattern = kSfd8Steps;
    c.paths = {{0, 400, true, false}, {1, 160, true, false}, {10, 80, false, true}};
    c.expect_offset = 10;
    cases.push_back(c);
  }
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  bool model_only = false;
  for (int k = 1; k < argc; ++k) {
    if (!std::strcmp(argv[k], "--seed") && k + 1 < argc) seed = std::strtoull(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--case") && k + 1 < argc) only = argv[++k];
    else if (!std::strcmp(argv[k], "--model-only")) model_only = true;
    else if (argv[k][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[k]);
      return 2;
    }
  }
  Verilated::commandArgs(argc, argv);
  int failures = 0;
  int ran = 0;
  for (const Case& spec : build_cases()) {
    if (!only.empty() && spec.name != only) continue;
    ++ran;
    failures += !run_case(spec, seed, model_only);
    std::fflush(stdout);
  }
  if (ran == 0) {
    std::printf("FAIL sfd_offset: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}

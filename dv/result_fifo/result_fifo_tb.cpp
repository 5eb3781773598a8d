#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>

#include "Veu_result_fifo.h"
#include "eu_random.h"
#include "verilated.h"

using namespace eu;

namespace {

constexpr int kRecordWords = 8;
constexpr int kDepth = 4 * kRecordWords;

struct Phase {
  const char* name;
  uint64_t cycles;
  double push_rate;
  double pop_rate;
};

struct Tally {
  uint64_t errors = 0;
  uint64_t events = 0;  // the situation the case is about
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Veu_result_fifo>(context.get());
  Random random(seed);

  // Each phase names the situation it must reach at least once.
  const Phase phases[] = {
      {"fifo.random", 200000, 0.2, 0.7},
      {"fifo.full_drop", 20000, 0.6, 0.05},
      {"fifo.push_with_pop_when_full", 20000, 0.5, 0.5},
      {"fifo.empty_pop", 20000, 0.02, 0.9},
  };
  std::map<std::string, Tally> tallies;

  dut->rst_n = 0;
  dut->push = 0;
  dut->pop = 0;
  for (int i = 0; i < 3; i++) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }
  dut->rst_n = 1;

  std::deque<uint32_t> model;
  bool dropped = false;
  uint32_t serial = 0;
  for (const Phase& phase : phases) {
    Tally& tally = tallies[phase.name];
    for (uint64_t cycle = 0; cycle < phase.cycles; cycle++) {
      const bool push = random.chance(phase.push_rate);
      const bool pop = random.chance(phase.pop_rate);
      uint32_t words[kRecordWords];
      for (int w = 0; w < kRecordWords; w++) {
        words[w] = (w == 0) ? (serial << 8) | 0x80000000u : uint32_t(random.next());
        dut->record[w] = words[w];
      }
      dut->push = push;
      dut->pop = pop;
      dut->clk = 0;
      dut->eval();

      // CHECK BEFORE THE EDGE
      bool ok = dut->level == model.size() && bool(dut->empty) == model.empty() &&
                bool(dut->overflow) == dropped && (model.empty() || dut->pop_data == model.front());
      if (!ok && tally.errors++ < 5)
        std::printf("%s cycle %" PRIu64 ": level %u model %zu empty %u overflow %u head %08x\n",
                    phase.name, cycle, dut->level, model.size(), dut->empty, dut->overflow,
                    dut->pop_data);

      // MODEL
      const bool take_pop = pop && !model.empty();
      const bool take_push = push && int(model.size()) - int(take_pop) + kRecordWords <= kDepth;
      if (take_pop) model.pop_front();
      if (take_push) {
        for (uint32_t word : words) model.push_back(word);
        serial++;
      }
      dropped = push && !take_push;
      if ((phase.name == std::string("fifo.full_drop") && dropped) ||
          (phase.name == std::string("fifo.push_with_pop_when_full") && take_push && take_pop &&
           model.size() == kDepth) ||
          (phase.name == std::string("fifo.empty_pop") && pop && !take_pop) ||
          (phase.name == std::string("fifo.random") && take_push && take_pop))
        tally.events++;

      dut->clk = 1;
      dut->eval();
    }
  }
  dut->final();

  bool all = true;
  for (const Phase& phase : phases) {
    const Tally& tally = tallies[phase.name];
    const bool pass = tally.errors == 0 && tally.events > 0;
    all = all && pass;
    std::printf("%s %s (%" PRIu64 " events, %" PRIu64 " errors)\n", pass ? "PASS" : "FAIL",
                phase.name, tally.events, tally.errors);
  }
  return all ? 0 : 1;
}

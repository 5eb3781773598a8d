#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Veu_sts_gen_tb.h"
#include "eu_model_tx.h"
#include "eu_random.h"
#include "verilated.h"

using namespace eu;

namespace {

constexpr int kFirstBitLatency = 12;  // cycles from start to the first valid bit
constexpr int kKeyWords = 4;
constexpr int kTx = 0;
constexpr int kRx = 1;

AesBlock random_block(Random& random) {
  AesBlock block{};
  for (auto& byte : block) byte = uint8_t(random.bits(8));
  return block;
}

void set_wide(VlWide<4>& wide, const AesBlock& block) {
  for (int w = 0; w < 4; ++w) wide[w] = aes_block_word(block, w);
}

AesBlock get_wide(const VlWide<4>& wide) {
  AesBlock block{};
  for (int w = 0; w < 4; ++w)
    for (int b = 0; b < 4; ++b) block[size_t(12 - 4 * w + b)] = uint8_t(wide[w] >> (24 - 8 * b));
  return block;
}

bool wide_zero(const VlWide<4>& wide) { return (wide[0] | wide[1] | wide[2] | wide[3]) == 0; }

struct KeyAnswer {
  bool ready;
  bool err;
  uint32_t rdata;
};

// BENCH
class Bench {
 public:
  Bench(uint64_t seed, const std::string& name, uint64_t watchdog)
      : context_(new VerilatedContext), random_(seed), name_(name), watchdog_(watchdog) {
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7FFFFFFF));
    context_->assertOn(true);
    context_->fatalOnError(false);
    top_.reset(new Veu_sts_gen_tb(context_.get(), "tb"));
    top_->clk = 0;
    top_->rst_n = 0;
    top_->zeroize = 0;
    set_wide(top_->sts_ctr, AesBlock{});
    top_->key_sel = 0;
    top_->key_write = 0;
    top_->key_offset = 0;
    top_->key_wdata = 0;
    top_->key_strb = 0;
    top_->key_secure = 0;
    top_->key_locked = 0;
    top_->tx_start = 0;
    top_->tx_stop = 0;
    top_->tx_ready = 0;
    top_->rx_start = 0;
    top_->rx_stop = 0;
    top_->rx_ready = 0;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Veu_sts_gen_tb& top() { return *top_; }
  Random& random() { return random_; }
  uint64_t cycle() const { return cycle_; }
  bool hung() const { return cycle_ > watchdog_; }

  bool fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    std::fprintf(stderr, "%s: ", name_.c_str());
    std::vfprintf(stderr, format, args);
    std::fprintf(stderr, "\n");
    va_end(args);
    ++errors_;
    return false;
  }
  bool healthy() {
    if (hung()) fail("watchdog: %" PRIu64 " cycles passed", watchdog_);
    if (context_->gotError()) fail("assertion failed");
    return errors_ == 0;
  }

  // CLOCKING
  void tick() {
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }
  void idle(uint64_t cycles) {
    for (uint64_t n = 0; n < cycles && !hung(); ++n) tick();
  }
  void reset(int cycles) {
    top_->rst_n = 0;
    idle(uint64_t(cycles));
    top_->rst_n = 1;
  }
  void zeroize() {
    top_->zeroize = 1;
    tick();
    top_->zeroize = 0;
  }

  // KEY RANGE
  KeyAnswer key_access(bool write, uint8_t offset, uint32_t data, uint8_t strb, bool secure, bool locked) {
    top_->key_sel = 1;
    top_->key_write = write;
    top_->key_offset = offset;
    top_->key_wdata = data;
    top_->key_strb = strb;
    top_->key_secure = secure;
    top_->key_locked = locked;
    top_->eval();
    const KeyAnswer answer{bool(top_->key_ready), bool(top_->key_err), top_->key_rdata};
    if (!answer.ready) fail("key access at 0x%02x not answered in its cycle", offset);
    if (answer.rdata) fail("key range returned 0x%08x at 0x%02x", answer.rdata, offset);
    tick();
    top_->key_sel = 0;
    top_->key_write = 0;
    top_->eval();
    return answer;
  }
  void write_key(const AesBlock& key) {
    for (int w = 0; w < kKeyWords; ++w) {
      if (key_access(true, uint8_t(4 * w), aes_block_word(key, w), 0xF, true, false).err)
        fail("secure key write %d refused", w);
    }
  }

  // STATE
  bool state_clear() {
    top_->eval();
    return wide_zero(top_->state_key) && top_->state_key_written == 0 && wide_zero(top_->state_counter) &&
           wide_zero(top_->state_aes) && wide_zero(top_->state_round_key) && top_->state_round == 0 &&
           wide_zero(top_->state_cur) && wide_zero(top_->state_next) && top_->state_bit_idx == 0 &&
           top_->state_flags == 0 && !top_->key_valid && !top_->tx_valid && !top_->rx_valid;
  }

  // USERS
  void set_start(int user, bool value) { (user == kRx ? top_->rx_start : top_->tx_start) = value; }
  void set_stop(int user, bool value) { (user == kRx ? top_->rx_stop : top_->tx_stop) = value; }
  void set_ready(int user, bool value) { (user == kRx ? top_->rx_ready : top_->tx_ready) = value; }
  bool valid(int user) { return user == kRx ? top_->rx_valid : top_->tx_valid; }
  bool pol(int user) { return user == kRx ? top_->rx_pol : top_->tx_pol; }

  void start(int user, const AesBlock& counter, bool both = false) {
    set_wide(top_->sts_ctr, counter);
    set_start(user, true);
    if (both) set_start(1 - user, true);
    tick();
    top_->tx_start = 0;
    top_->rx_start = 0;
    // The counter register may change once the frame has started.
    set_wide(top_->sts_ctr, random_block(random_));
  }
  void stop(int user) {
    set_stop(user, true);
    tick();
    set_stop(user, false);
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Veu_sts_gen_tb> top_;
  Random random_;
  std::string name_;
  uint64_t watchdog_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
};

// FRAMES
struct Frame {
  int user = kTx;
  AesBlock key{};
  AesBlock counter{};
  size_t bits = 0;           // bits to take
  double ready_chance = 1;   // chance of taking a valid bit
  bool check_latency = false;
  bool check_rate = false;   // full rate must never starve after the first bit
  bool both_start = false;   // the other user starts in the same cycle
};

// Start a frame, take its bits against OpenSSL and leave it running.
bool take_bits(Bench& bench, const Frame& frame) {
  const std::vector<int> expected = sts_polarities(frame.key, frame.counter, frame.bits);
  const int other = frame.user == kRx ? kTx : kRx;
  bench.start(frame.user, frame.counter, frame.both_start);
  bool good = true;
  size_t taken = 0;
  int waited = 1;
  bool first = true;
  const uint64_t limit = bench.cycle() + 64 + uint64_t(double(frame.bits) * 4 / frame.ready_chance);
  while (taken < frame.bits && bench.cycle() < limit && !bench.hung()) {
    bench.top().eval();
    if (bench.valid(other)) return bench.fail("valid on the other user");
    const bool valid = bench.valid(frame.user);
    if (first && valid) {
      first = false;
      if (frame.check_latency && waited != kFirstBitLatency)
        good = bench.fail("first bit %d cycles after start, expected %d", waited, kFirstBitLatency);
    }
    if (!first && !valid && frame.check_rate)
      return bench.fail("starved at bit %zu (block %zu)", taken, taken / 128);
    const bool ready = valid && bench.random().chance(frame.ready_chance);
    bench.set_ready(frame.user, ready);
    if (ready) {
      const int seen = bench.pol(frame.user) ? 1 : -1;
      if (seen != expected[taken])
        return bench.fail("bit %zu of block %zu is %+d, expected %+d", taken % 128, taken / 128, seen,
                          expected[taken]);
      ++taken;
    }
    bench.tick();
    bench.set_ready(frame.user, false);
    ++waited;
  }
  bench.top().eval();
  if (taken < frame.bits) good = bench.fail("took %zu of %zu bits", taken, frame.bits);
  return good;
}

bool stop_frame(Bench& bench, int user) {
  bench.stop(user);
  bench.top().eval();
  if (bench.top().tx_valid || bench.top().rx_valid) return bench.fail("valid after stop");
  bench.idle(20);
  if (bench.top().tx_valid || bench.top().rx_valid) return bench.fail("valid 20 cycles after stop");
  return true;
}

bool ready_key(Bench& bench, AesBlock& key) {
  key = random_block(bench.random());
  bench.write_key(key);
  bench.top().eval();
  if (!bench.top().key_valid) return bench.fail("key_valid low after four writes");
  return true;
}

// CASES
bool case_key_range(uint64_t seed) {
  Bench bench(seed, "key_range", 20000);
  bench.reset(3);
  bool good = true;
  if (!bench.state_clear()) good = bench.fail("state not clear after reset");

  // Refused accesses change nothing
  const uint32_t word = uint32_t(bench.random().bits(32)) | 1;
  if (!bench.key_access(true, 0x00, word, 0xF, false, false).err) good = bench.fail("non-secure write accepted");
  if (!bench.key_access(false, 0x04, 0, 0xF, false, false).err) good = bench.fail("non-secure read accepted");
  if (!bench.key_access(true, 0x08, word, 0xF, true, true).err) good = bench.fail("locked write accepted");
  for (unsigned offset = 0x10; offset < 0x100; offset += 4) {
    const bool write = bench.random().bits(1);
    if (!bench.key_access(write, uint8_t(offset), word, 0xF, true, false).err)
      good = bench.fail("%s at unmapped offset 0x%02x accepted", write ? "write" : "read", offset);
  }
  for (unsigned offset : {0x01u, 0x02u, 0x07u, 0x0Fu}) {
    if (!bench.key_access(true, uint8_t(offset), word, 0xF, true, false).err)
      good = bench.fail("misaligned write at 0x%02x accepted", offset);
  }
  if (!wide_zero(bench.top().state_key) || bench.top().state_key_written)
    good = bench.fail("a refused access changed the key");

  // Secure reads answer zero without an error, locked or not
  for (int w = 0; w < kKeyWords; ++w) {
    if (bench.key_access(false, uint8_t(4 * w), 0, 0xF, true, w & 1).err) good = bench.fail("secure read %d errored", w);
  }

  // key_valid needs all four words
  AesBlock key = random_block(bench.random());
  const int order[kKeyWords] = {2, 0, 3, 1};
  for (int n = 0; n < kKeyWords; ++n) {
    bench.top().eval();
    if (bench.top().key_valid) good = bench.fail("key_valid after %d words", n);
    if (bench.key_access(true, uint8_t(4 * order[n]), aes_block_word(key, order[n]), 0xF, true, false).err)
      good = bench.fail("secure write %d refused", order[n]);
  }
  bench.top().eval();
  if (!bench.top().key_valid) good = bench.fail("key_valid low after four words");
  if (get_wide(bench.top().state_key) != key) good = bench.fail("key register does not hold the written key");

  // Strobes
  for (int trial = 0; trial < 16; ++trial) {
    const int w = int(bench.random().bits(2));
    const uint8_t strb = uint8_t(bench.random().bits(4));
    const uint32_t data = bench.random().bits(32);
    uint32_t merged = aes_block_word(key, w);
    for (int b = 0; b < 4; ++b)
      if (strb >> b & 1) merged = (merged & ~(0xFFu << 8 * b)) | (data & 0xFFu << 8 * b);
    const size_t top = size_t(12 - 4 * w);
    for (int b = 0; b < 4; ++b) key[top + size_t(b)] = uint8_t(merged >> (24 - 8 * b));
    if (bench.key_access(true, uint8_t(4 * w), data, strb, true, false).err) good = bench.fail("strobed write refused");
  }
  if (get_wide(bench.top().state_key) != key) good = bench.fail("strobed writes did not merge by byte lane");
  if (bench.key_access(true, 0x04, ~aes_block_word(key, 1), 0xF, true, true).err == false)
    good = bench.fail("locked write accepted");
  if (get_wide(bench.top().state_key) != key) good = bench.fail("locked write changed the key");

  // Zeroize clears the key and key_valid
  bench.zeroize();
  if (!bench.state_clear()) good = bench.fail("state not clear after zeroize");
  for (int w = 0; w < 3; ++w) bench.key_access(true, uint8_t(4 * w), 0xFFFFFFFF, 0xF, true, false);
  bench.top().eval();
  if (bench.top().key_valid) good = bench.fail("key_valid after three words following zeroize");
  bench.key_access(true, 0x0C, 0, 0x0, true, false);
  bench.top().eval();
  if (!bench.top().key_valid) good = bench.fail("key_valid low after an accepted write with no strobes");
  return bench.healthy() && good;
}

bool case_stream(uint64_t seed) {
  Bench bench(seed, "stream", 200000);
  bench.reset(2);
  bool good = true;
  for (int n = 0; n < 6 && good; ++n) {
    Frame frame;
    frame.user = n & 1;
    good &= ready_key(bench, frame.key);
    frame.counter = random_block(bench.random());
    frame.bits = 128 * size_t(bench.random().range(2, 6)) + size_t(bench.random().range(0, 127));
    frame.ready_chance = 0.2 + 0.15 * n;
    good = good && take_bits(bench, frame) && stop_frame(bench, frame.user);
  }
  return bench.healthy() && good;
}

// Counter blocks whose increment carries across 32-bit words and wraps at
// 2^128.
bool case_counter_wrap(uint64_t seed) {
  Bench bench(seed, "counter_wrap", 200000);
  bench.reset(2);
  bool good = true;
  AesBlock key{};
  good &= ready_key(bench, key);
  for (int variant = 0; variant < 5 && good; ++variant) {
    Frame frame;
    frame.key = key;
    frame.counter = random_block(bench.random());
    const int ones = variant == 0 ? 16 : variant == 1 ? 4 : variant == 2 ? 8 : variant == 3 ? 12 : 15;
    for (int byte = 16 - ones; byte < 16; ++byte) frame.counter[size_t(byte)] = 0xFF;
    frame.counter[15] = uint8_t(0xFF - bench.random().range(0, 2));
    frame.user = variant & 1;
    frame.bits = 128 * 5;
    frame.ready_chance = 0.7;
    good = take_bits(bench, frame) && stop_frame(bench, frame.user);
    if (!good) bench.fail("variant %d with %d ones", variant, ones);
  }
  return bench.healthy() && good;
}

bool case_full_rate(uint64_t seed, size_t blocks) {
  Bench bench(seed, "full_rate", 400000 + 200 * blocks);
  bench.reset(2);
  bool good = true;
  for (int user = 0; user < 2 && good; ++user) {
    Frame frame;
    frame.user = user;
    good &= ready_key(bench, frame.key);
    frame.counter = random_block(bench.random());
    frame.bits = 128 * blocks;
    frame.check_latency = true;
    frame.check_rate = true;
    good = good && take_bits(bench, frame) && stop_frame(bench, user);
  }
  return bench.healthy() && good;
}

// Frames follow each other with a stop and a start in the next cycle, or
// with a start and no stop, which restarts the keystream.
bool case_back_to_back(uint64_t seed) {
  Bench bench(seed, "back_to_back", 200000);
  bench.reset(2);
  bool good = true;
  AesBlock key{};
  good &= ready_key(bench, key);
  for (int n = 0; n < 8 && good; ++n) {
    Frame frame;
    frame.key = key;
    frame.user = int(bench.random().bits(1));
    frame.counter = random_block(bench.random());
    frame.bits = size_t(bench.random().range(1, 400));
    frame.ready_chance = 0.9;
    frame.check_latency = true;
    good = take_bits(bench, frame);
    if (good && (n & 1)) {
      bench.stop(frame.user);
      bench.top().eval();
      if (bench.top().tx_valid || bench.top().rx_valid) good = bench.fail("valid after stop");
    }
  }
  return bench.healthy() && good;
}

bool case_stop_mid_block(uint64_t seed) {
  Bench bench(seed, "stop_mid_block", 200000);
  bench.reset(2);
  bool good = true;
  AesBlock key{};
  good &= ready_key(bench, key);
  for (int n = 0; n < 6 && good; ++n) {
    Frame frame;
    frame.key = key;
    frame.user = n & 1;
    frame.counter = random_block(bench.random());
    frame.bits = size_t(bench.random().range(1, 127)) + 128 * size_t(n % 3);
    frame.ready_chance = 0.5;
    good = take_bits(bench, frame);
    // Stop while the AES works on a later block or holds it
    bench.idle(uint64_t(bench.random().range(0, 12)));
    good = good && stop_frame(bench, frame.user);
  }
  return bench.healthy() && good;
}

// A stop from the user that does not own the frame is ignored.
bool case_arbitration(uint64_t seed) {
  Bench bench(seed, "arbitration", 200000);
  bench.reset(2);
  bool good = true;
  Frame frame;
  good &= ready_key(bench, frame.key);
  frame.counter = random_block(bench.random());
  frame.both_start = true;
  frame.user = kRx;
  frame.bits = 300;
  frame.ready_chance = 0.8;
  good = good && take_bits(bench, frame);
  bench.stop(kTx);
  bench.top().eval();
  if (!bench.top().rx_valid) good = bench.fail("a stop from TX ended the RX frame");
  good = good && stop_frame(bench, kRx);

  Frame second;
  second.key = frame.key;
  second.user = kTx;
  second.counter = random_block(bench.random());
  second.bits = 200;
  second.ready_chance = 0.8;
  good = good && take_bits(bench, second) && stop_frame(bench, kTx);
  return bench.healthy() && good;
}

// Zeroize and reset at a random cycle of a frame: every state bit is zero in
// the next cycle, and the generator works again once a key is written.
bool case_wipe_mid_block(uint64_t seed, bool use_reset) {
  Bench bench(seed, use_reset ? "reset_mid_block" : "zeroize_mid_block", 400000);
  bench.reset(2);
  bool good = true;
  for (int n = 0; n < 12 && good; ++n) {
    Frame frame;
    frame.user = n & 1;
    good &= ready_key(bench, frame.key);
    frame.counter = random_block(bench.random());
    frame.bits = size_t(bench.random().range(1, 300));
    frame.ready_chance = 0.6;
    good = good && take_bits(bench, frame);
    bench.idle(uint64_t(bench.random().range(0, 14)));
    if (use_reset) {
      bench.reset(int(bench.random().range(1, 3)));
    } else {
      bench.zeroize();
    }
    if (!bench.state_clear()) good = bench.fail("state bits left after %s in frame %d", use_reset ? "reset" : "zeroize", n);
    bench.idle(3);
    if (!bench.state_clear()) good = bench.fail("state bits came back after frame %d", n);
  }
  return bench.healthy() && good;
}

struct Case {
  std::string name;
  std::function<bool(uint64_t)> run;
};

std::vector<Case> build_cases(bool sweep) {
  std::vector<Case> cases;
  cases.push_back({"key_range", case_key_range});
  cases.push_back({"stream", case_stream});
  cases.push_back({"counter_wrap", case_counter_wrap});
  cases.push_back({"full_rate", [sweep](uint64_t seed) { return case_full_rate(seed, sweep ? 1024 : 8); }});
  cases.push_back({"back_to_back", case_back_to_back});
  cases.push_back({"stop_mid_block", case_stop_mid_block});
  cases.push_back({"arbitration", case_arbitration});
  cases.push_back({"zeroize_mid_block", [](uint64_t seed) { return case_wipe_mid_block(seed, false); }});
  cases.push_back({"reset_mid_block", [](uint64_t seed) { return case_wipe_mid_block(seed, true); }});
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int seeds = 1;
  bool sweep = false;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "--seed") && n + 1 < argc) seed = std::strtoull(argv[++n], nullptr, 0);
    else if (!std::strcmp(argv[n], "--seeds") && n + 1 < argc) seeds = std::atoi(argv[++n]);
    else if (!std::strcmp(argv[n], "--sweep")) sweep = true;
    else if (!std::strcmp(argv[n], "--case") && n + 1 < argc) only = argv[++n];
    else if (argv[n][0] != '+') {
      std::fprintf(stderr, "unknown argument %s\n", argv[n]);
      return 2;
    }
  }

  int failures = 0;
  int ran = 0;
  for (const Case& entry : build_cases(sweep)) {
    if (!only.empty() && only != entry.name) continue;
    for (int s = 0; s < seeds; ++s) {
      ++ran;
      bool good = false;
      try {
        good = entry.run(seed + uint64_t(s));
      } catch (const std::exception& error) {
        std::fprintf(stderr, "%s: %s\n", entry.name.c_str(), error.what());
      }
      std::printf("%s sts_gen.%s seed=%" PRIu64 "\n", good ? "PASS" : "FAIL", entry.name.c_str(),
                  seed + uint64_t(s));
      std::fflush(stdout);
      failures += !good;
    }
  }
  if (ran == 0) {
    std::printf("FAIL sts_gen: no case named %s\n", only.c_str());
    return 1;
  }
  return failures ? 1 : 0;
}

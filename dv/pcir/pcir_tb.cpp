#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Veu_pcir_tb.h"
#include "eu_model_pcir.h"
#include "verilated.h"

using namespace eu;

namespace {

enum RxState { RX_IDLE = 0, RX_SEARCH = 1, RX_PREAMBLE = 2, RX_SFD = 3 };
enum class DecTiming { random, latest };

// SCHEDULE OF TIMEBASE CYCLES
struct Lane {
  bool valid = false;
  int addr = 0;
  int64_t frame = 0;
  Cplx sample;
};

struct Cycle {
  bool reset = false;
  bool valid = true;
  Lane lane[kLanes];
  int sym_count = 0;
  bool detect = false;
  int state = RX_IDLE;
  bool dec_valid = false;
  int64_t dec_sym = 0;
  unsigned dec = 0;  // two-bit element
  bool dec_last = false;
  int reception = -1;  // index of the reception whose detection this cycle belongs to
};

struct Signal {
  std::vector<int> code;
  int spacing = 4;  // 2 delta
  std::vector<int> polarity;  // per code symbol
  double amplitude = 40;
  double noise = 4;
  int full_scale = 0;  // nonzero drives every sample at this value
};

struct Reception {
  int origin_addr = 0;
  int symbols = 20;      // code symbols 1 to K get decisions
  bool with_last = true;
  bool direct_redetect = false;  // no search state between this and the next
  int drop_state = RX_SEARCH;     // state after a reception without dec_last
  std::vector<int> decisions;    // per code symbol, value
  int slip_gap = 0;              // lanes between slips, 0 for none
  DecTiming timing = DecTiming::random;
  Signal signal;
};

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  int range(int low, int high) { return low + int(next() % uint64_t(high - low + 1)); }
  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }
  double gauss() {
    double u1 = std::max(uniform(), 1e-300);
    double u2 = uniform();
    return std::sqrt(-2 * std::log(u1)) * std::cos(2 * M_PI * u2);
  }
  bool chance(double p) { return uniform() < p; }

 private:
  std::mt19937_64 engine_;
};

class Schedule {
 public:
  Schedule(int size, Rng &rng) : size_(size), rng_(rng), last_(size - 1) {}

  std::vector<Cycle> cycles;

  void idle(int count, int state) {
    for (int n = 0; n < count; n++) {
      Cycle c = step(nullptr, false, -1, 0);
      c.state = state;
      cycles.push_back(c);
    }
  }

  void reset(int count) {
    for (int n = 0; n < count; n++) {
      Cycle c = step(nullptr, false, -1, 0);
      c.reset = true;
      c.state = RX_IDLE;
      cycles.push_back(c);
    }
    last_ = size_ - 1;
    frame_ = 0;
  }

  // One detection, its symbols and decisions. Returns the index of its first cycle.
  size_t receive(const Reception &rx, int index) {
    size_t first = cycles.size();
    int gap_target = rx.slip_gap ? rx.slip_gap + rng_.range(0, rx.slip_gap) : 0;
    lanes_since_slip_ = 0;

    // Lanes up to two frames past the last decided symbol.
    bool set = true;
    while (true) {
      Cycle c = step(&rx.signal, set, rx.origin_addr, gap_target);
      if (set) c.detect = true;
      set = false;
      c.state = RX_PREAMBLE;
      c.reception = index;
      cycles.push_back(c);
      if (frame_ >= rx.symbols + 2) break;
      if (gap_target && lanes_since_slip_ == 0) gap_target = rx.slip_gap + rng_.range(0, rx.slip_gap);
    }

    // DECISIONS
    auto symbol_of = [&](const Lane &l) { return l.addr >= size_ - kD0Samples ? l.frame + 1 : l.frame; };
    int64_t previous = -100;
    int64_t last_cycle = -1;
    for (int k = 0; k <= rx.symbols; k++) {
      int64_t complete = -1;
      int64_t frame_start = -1;
      for (size_t n = first; n < cycles.size(); n++) {
        for (auto &l : cycles[n].lane) {
          if (!l.valid) continue;
          if (complete < 0 && symbol_of(l) >= k + 1) complete = int64_t(n);
          if (frame_start < 0 && l.frame >= k + 1) frame_start = int64_t(n);
        }
        if (complete >= 0 && frame_start >= 0) break;
      }
      if (complete < 0 || frame_start < 0) continue;
      if (complete == int64_t(first)) continue;  // symbol cut before the detection cycle
      int64_t low = std::max(complete + 1, previous + 8);
      int64_t at = rx.timing == DecTiming::latest ? frame_start : rng_.range(int(std::min(low, frame_start)), int(frame_start));
      Cycle &c = cycles[at];
      c.dec_valid = true;
      c.dec_sym = k;
      c.dec = k < int(rx.decisions.size()) ? unsigned(rx.decisions[k]) & 3 : 1;
      c.dec_last = rx.with_last && k == rx.symbols;
      previous = at;
      if (k == rx.symbols) last_cycle = at;
    }

    // STATE AFTER THE LAST DECISION
    if (rx.with_last && last_cycle >= 0) {
      for (size_t n = last_cycle + 1; n < cycles.size(); n++) cycles[n].state = RX_SFD;
      idle(8, RX_SFD);
      idle(4, RX_IDLE);
    } else if (!rx.direct_redetect) {
      idle(4, rx.drop_state);
      if (rx.drop_state == RX_IDLE) idle(6, RX_SEARCH);
    }
    return first;
  }

 private:
  Cycle step(const Signal *signal, bool set, int origin, int gap_target) {
    Cycle c;
    bool first_valid = true;
    for (int l = 0; l < kLanes; l++) {
      Lane &lane = c.lane[l];
      bool slip = gap_target && lanes_since_slip_ >= gap_target && (!seek_wrap_ || last_ >= size_ - 2);
      bool invalid = slip && rng_.chance(0.5);
      bool skip = slip && !invalid;
      lanes_since_slip_++;
      if (slip) {
        lanes_since_slip_ = 0;
        seek_wrap_ = rng_.chance(0.6);
      }
      if (set && first_valid && !invalid) {
        skip = false;
        last_ = origin;
        frame_ = 0;
        first_valid = false;
        lane.valid = true;
      } else if (invalid) {
        lane.valid = false;
        invalids++;
      } else {
        int next = last_ + (skip ? 2 : 1);
        for (auto &f : forced_skips) {
          int64_t frame = frame_ + (next >= size_ ? 1 : 0);
          if (!skip && next % size_ == f.addr && frame >= f.first_frame && frame <= f.last_frame) {
            next++;
            skip = true;
          }
        }
        if (skip) skips++;
        if (skip && next >= size_) wrap_skips++;
        if (next >= size_) {
          next -= size_;
          frame_++;
        }
        last_ = next;
        lane.valid = true;
      }
      if (set && l == 0 && invalid) {
        frame_ = 0;
      }
      lane.addr = lane.valid ? last_ : int(rng_.next() % size_);
      lane.frame = frame_;
      lane.sample = sample_at(signal, frame_, last_);
      if (l == 0) c.sym_count = int(frame_);
    }
    // Lane 0 invalid takes the frame of the last address.
    if (!c.lane[0].valid) c.sym_count = int(c.lane[0].frame);
    return c;
  }

  Cplx sample_at(const Signal *signal, int64_t frame, int addr) {
    double i = 0;
    double q = 0;
    if (signal && signal->full_scale) return Cplx{signal->full_scale, signal->full_scale};
    double sigma = signal ? signal->noise : 4.0;
    i = sigma * rng_.gauss();
    q = sigma * rng_.gauss();
    if (signal) {
      int64_t n = frame * size_ + addr + kD0Samples;
      int64_t k = n >= 0 ? n / size_ : -1;
      int r = int(((n % size_) + size_) % size_);
      int pol = k >= 0 && k < int64_t(signal->polarity.size()) ? signal->polarity[k] : 1;
      if (r % signal->spacing == 0) {
        int m = r / signal->spacing;
        i += pol * signal->code[m] * signal->amplitude;
        q -= 0.5 * pol * signal->code[m] * signal->amplitude;
      }
    }
    auto quantize = [](double v) { return int64_t(std::clamp(std::lround(v), -127L, 127L)); };
    return Cplx{quantize(i), quantize(q)};
  }

  int size_;
  Rng &rng_;
  int last_;

 public:
  struct ForcedSkip {
    int addr;
    int64_t first_frame;
    int64_t last_frame;
  };
  std::vector<ForcedSkip> forced_skips;  // one address passed over in a run of frames

 private:
  int64_t frame_ = 0;
  int lanes_since_slip_ = 0;
  bool seek_wrap_ = false;  // hold the next slip until the frame wrap

 public:
  int skips = 0;
  int invalids = 0;
  int wrap_skips = 0;  // skips that cross the frame wrap
};

// BENCH
struct CaseConfig {
  std::string name;
  int code_len = 31;
  int delta_log2 = 1;
  int settle = 2;
  FpConfig fp{40, 64, 0, 5};
  std::vector<int> code;
  double job_ready_rate = 0.3;
  double tap_ready_rate = 0.6;
  bool apb_during = true;
  bool timing = false;  // job and taps taken at once, cycle counts checked
  int rand_reset = 0;
  bool odd_zero = false;  // zero code elements partly loaded as 10
  uint64_t seed = 1;
};

struct Outcome {
  int errors = 0;
  std::vector<std::string> notes;
  void fail(const std::string &text) {
    if (errors < 12) notes.push_back(text);
    errors++;
  }
  void note(const std::string &text) { notes.push_back(text); }
};

class Bench {
 public:
  Bench(const CaseConfig &cfg) : cfg_(cfg), rng_(cfg.seed * 7919 + 11) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(cfg.rand_reset);
    ctx_->randSeed(int(cfg.seed));
    dut_ = std::make_unique<Veu_pcir_tb>(ctx_.get());
  }
  ~Bench() { dut_->final(); }

  Outcome out;
  std::vector<std::function<void(const PcirModel &)>> on_cir;  // per completed CIR

  void configure() {
    int L = cfg_.code_len;
    int size = 2 * L << cfg_.delta_log2;
    dut_->code_len = L;
    dut_->delta_log2 = cfg_.delta_log2;
    dut_->sym_samples = size;
    dut_->sfd_len = 8;
    dut_->pre_syms = 64;
    dut_->settle_syms = cfg_.settle;
    dut_->fp_thresh_mult = cfg_.fp.thresh_mult;
    dut_->fp_sidelobe_shift = cfg_.fp.sidelobe_shift;
    dut_->fp_bound = cfg_.fp.bound;
    dut_->fp_tail_start = cfg_.fp.tail_start;
    dut_->fp_tail_log2 = cfg_.fp.tail_log2;
    for (int w = 0; w < 8; w++) dut_->code[w] = 0;
    for (int m = 0; m < L; m++) {
      unsigned bits = trit_bits(cfg_.code[m]);
      if (bits == 0 && cfg_.odd_zero && (m & 1)) bits = 2;
      dut_->code[m / 16] |= bits << (2 * (m % 16));
    }
    model_cfg_.code_len = L;
    model_cfg_.delta_log2 = cfg_.delta_log2;
    model_cfg_.code = cfg_.code;
    model_cfg_.settle_syms = cfg_.settle;
    model_cfg_.fp = cfg_.fp;
  }

  // Run a schedule, then serve the CIR jobs until idle.
  void run(const std::vector<Cycle> &schedule, uint64_t limit) {
    configure();
    uint64_t start = cycle_;
    size_t n = 0;
    Cycle quiet;
    quiet.valid = false;
    quiet.state = RX_IDLE;
    Cycle held = quiet;
    held.reset = true;
    for (int r = 0; r < 4; r++) tick(held);
    while (true) {
      bool scheduled = n < schedule.size();
      const Cycle &c = scheduled ? schedule[n] : quiet;
      n++;
      tick(c);
      if (!scheduled && !busy_model() && cycle_ > drain_until_ && sweep_.empty() && !apb_.active) break;
      if (cycle_ - start > limit) {
        out.fail("watchdog: " + std::to_string(limit) + " cycles passed");
        break;
      }
    }
  }

  // Cycle numbers of the last CIR, for the timing checks.
  int64_t last_dec_cycle = -1;
  int64_t last_lane_of_last = -1;  // cycle of the last lane of symbol K
  int64_t job_offer_cycle = -1;
  int64_t tap_last_cycle = -1;
  int cirs_done = 0;
  bool saw_acc_sat = false;
  bool saw_tap_sat = false;
  PcirModel model;

 private:
  bool busy_model() const { return job_phase_ != JobPhase::none || model.accumulating() || model.last_seen(); }

  void tick(const Cycle &c) {
    // INPUTS
    dut_->rst_n = !c.reset;
    dut_->tb_valid = c.valid;
    uint32_t si = 0, sq = 0;
    uint64_t addr = 0;
    uint8_t lane_valid = 0, sym_start = 0;
    for (int l = 0; l < kLanes; l++) {
      si |= uint32_t(uint8_t(c.lane[l].sample.i)) << (8 * l);
      sq |= uint32_t(uint8_t(c.lane[l].sample.q)) << (8 * l);
      addr |= uint64_t(c.lane[l].addr & 0x3FF) << (10 * l);
      if (c.valid && c.lane[l].valid) {
        lane_valid |= 1 << l;
        if (c.lane[l].addr == 0) sym_start |= 1 << l;
      }
    }
    dut_->sample_i = si;
    dut_->sample_q = sq;
    dut_->addr = addr;
    dut_->lane_valid = lane_valid;
    dut_->sym_start = sym_start;
    dut_->sym_count = c.sym_count & 0x3FFF;
    dut_->detect = c.detect;
    dut_->state = c.state;
    dut_->dec_valid = c.dec_valid;
    dut_->dec_sym = c.dec_sym & 0x3FFF;
    dut_->dec = c.dec;
    dut_->dec_last = c.dec_last;
    drive_fp_side(c.reset);
    drive_apb(c.reset);

    dut_->clk = 0;
    dut_->eval();

    // MODEL
    if (c.reset) {
      if (model.accumulating()) model.drop();
      job_phase_ = JobPhase::none;
      apb_.active = false;
    } else {
      if (c.detect && job_phase_ == JobPhase::none && !model.last_seen()) {
        model.detect(model_cfg_);
        detect_cycle_ = cycle_;
        saw_acc_sat = saw_tap_sat = false;
        last_lane_cycle_.clear();
      }
      if (model.accumulating() && (c.state == RX_IDLE || c.state == RX_SEARCH)) model.drop();
      if (model.accumulating())
        for (auto &l : c.lane)
          if (c.valid && l.valid) {
            model.lane(l.frame, l.addr, l.sample);
            last_lane_cycle_[model.symbol_of(l.frame, l.addr)] = cycle_;
          }
      if (c.dec_valid && model.accumulating()) {
        model.decision(c.dec_sym, trit_value(c.dec), c.dec_last);
        if (c.dec_last) {
          last_dec_cycle = int64_t(cycle_);
          model.finish();
          job_phase_ = JobPhase::offer;
          expected_order_ = model.stream_order();
          seen_taps_.assign(model_cfg_.symbol_samples(), Cplx{});
          streamed_ = 0;
          job_offer_cycle = -1;
          last_lane_of_last = int64_t(last_lane_cycle_[c.dec_sym]);
        }
      }
    }

    observe(c.reset);

    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  // FIRST-PATH SIDE
  enum class JobPhase { none, offer, stream, reads, done_wait };

  void drive_fp_side(bool reset) {
    bool fast = cfg_.timing;
    dut_->job_ready = reset ? 0 : (fast || rng_.chance(cfg_.job_ready_rate));
    dut_->tap_ready = reset ? 0 : (fast || rng_.chance(cfg_.tap_ready_rate));
    dut_->rd_valid = 0;
    dut_->rd_addr = 0;
    dut_->job_done = 0;
    if (reset) return;
    int size = model_cfg_.symbol_samples();
    if (job_phase_ == JobPhase::reads) {
      if (reads_left_ > 0 && rng_.chance(0.6)) {
        dut_->rd_valid = 1;
        read_addr_ = int(rng_.next() % size);
        dut_->rd_addr = read_addr_;
      } else if (reads_left_ == 0 && pending_reads_.empty() && rng_.chance(0.4)) {
        dut_->job_done = 1;
      }
    }
  }

  // APB READS
  struct Apb {
    bool active = false;
    int addr = 0;
    uint64_t first = 0;
    bool busy_at_req = false;
  } apb_;
  std::vector<int> sweep_;  // addresses still to read back after a CIR

  void drive_apb(bool reset) {
    if (reset) {
      dut_->tap_rd_req = 0;
      return;
    }
    if (!apb_.active) {
      bool want = !sweep_.empty() || (cfg_.apb_during && rng_.chance(0.02));
      if (want) {
        apb_.active = true;
        apb_.first = cycle_;
        int size = model_cfg_.symbol_samples();
        if (!sweep_.empty()) {
          apb_.addr = sweep_.back();
          sweep_.pop_back();
        } else {
          apb_.addr = int(rng_.next() % size);
        }
        apb_.busy_at_req = dut_->cir_busy;
      }
    }
    dut_->tap_rd_req = apb_.active;
    dut_->tap_rd_addr = apb_.addr;
  }

  void observe(bool reset) {
    if (reset) return;
    int size = model_cfg_.symbol_samples();

    if (dut_->acc_sat) saw_acc_sat = true;
    if (dut_->tap_sat) saw_tap_sat = true;

    // STATUS
    if (detect_cycle_ >= 0 && cycle_ == uint64_t(detect_cycle_) + 1 && !dut_->cir_busy)
      out.fail("cir_busy low in the cycle after frame.detect at " + std::to_string(cycle_));
    if (done_cycle_ >= 0 && cycle_ == uint64_t(done_cycle_) + 1 && !dut_->cir_done)
      out.fail("no cir_done in the cycle after job_done at " + std::to_string(cycle_));
    if (done_cycle_ >= 0 && cycle_ == uint64_t(done_cycle_) + 2 && dut_->cir_busy)
      out.fail("cir_busy still high two cycles after job_done");
    if (dut_->cir_done && !(done_cycle_ >= 0 && cycle_ == uint64_t(done_cycle_) + 1))
      out.fail("stray cir_done at " + std::to_string(cycle_));

    // JOB
    bool offered = dut_->job_valid;
    if (job_held_ && !offered) out.fail("job_valid dropped before the job was taken");
    job_held_ = offered && !dut_->job_ready;
    if (offered && job_phase_ != JobPhase::offer) out.fail("job_valid outside a job at " + std::to_string(cycle_));
    if (job_phase_ == JobPhase::offer && offered) {
      if (job_offer_cycle < 0) job_offer_cycle = int64_t(cycle_);
      if (dut_->job_src != 0 || dut_->job_size != unsigned(size) ||
          dut_->job_thresh_mult != cfg_.fp.thresh_mult ||
          dut_->job_sidelobe_shift != cfg_.fp.sidelobe_shift || dut_->job_bound != cfg_.fp.bound ||
          dut_->job_tail_start != cfg_.fp.tail_start || dut_->job_tail_log2 != cfg_.fp.tail_log2)
        out.fail("job payload differs from the preamble job");
      if (dut_->job_ready) job_phase_ = JobPhase::stream;
    }

    // TAPS
    if (dut_->tap_valid && (job_phase_ != JobPhase::stream || (offered && dut_->job_ready)))
      out.fail("tap offered before the job was taken at " + std::to_string(cycle_));
    if (held_tap_ && !dut_->tap_valid) out.fail("tap_valid dropped before the tap was taken");
    if (held_tap_ && dut_->tap_valid &&
        (dut_->tap_idx != held_idx_ || dut_->tap_i != held_i_ || dut_->tap_q != held_q_))
      out.fail("tap changed while held");
    held_tap_ = false;
    if (job_phase_ == JobPhase::stream && dut_->tap_valid && !(offered && dut_->job_ready)) {
      if (dut_->tap_ready) {
        int idx = dut_->tap_idx;
        Cplx tap{sign_extend(dut_->tap_i, kTapBits), sign_extend(dut_->tap_q, kTapBits)};
        if (idx < size) seen_taps_[idx] = tap;
        if (streamed_ >= size) {
          out.fail("more than N taps streamed");
        } else {
          int want = expected_order_[streamed_];
          if (idx != want)
            out.fail("tap " + std::to_string(streamed_) + " has index " + std::to_string(idx) + ", expected " +
                     std::to_string(want));
          else if (tap != model.taps[idx])
            out.fail("tap " + std::to_string(idx) + " is (" + std::to_string(tap.i) + ", " + std::to_string(tap.q) +
                     "), model (" + std::to_string(model.taps[idx].i) + ", " + std::to_string(model.taps[idx].q) + ")");
          bool last = streamed_ == size - 1;
          if (bool(dut_->tap_last) != last) out.fail("tap_last on tap " + std::to_string(streamed_));
        }
        streamed_++;
        if (dut_->tap_last) {
          tap_last_cycle = int64_t(cycle_);
          job_phase_ = JobPhase::reads;
          reads_left_ = rng_.range(0, 9);
          read_open_ = cycle_ + 1;
        }
      } else {
        held_tap_ = true;
        held_idx_ = dut_->tap_idx;
        held_i_ = dut_->tap_i;
        held_q_ = dut_->tap_q;
      }
    }

    // NEIGHBOURHOOD READS
    bool read_span = job_phase_ == JobPhase::reads && cycle_ >= read_open_;
    if (bool(dut_->rd_ready) != read_span)
      out.fail(std::string("rd_ready ") + (dut_->rd_ready ? "high" : "low") + " at " + std::to_string(cycle_));
    if (dut_->rd_data_valid) {
      if (pending_reads_.empty() || pending_reads_.front().second + 1 != cycle_) {
        out.fail("rd_data_valid without a read one cycle earlier");
      } else {
        int a = pending_reads_.front().first;
        Cplx data{sign_extend(dut_->rd_data_i, kTapBits), sign_extend(dut_->rd_data_q, kTapBits)};
        if (data != model.taps[a]) out.fail("neighbourhood read of tap " + std::to_string(a) + " differs");
      }
      if (!pending_reads_.empty()) pending_reads_.erase(pending_reads_.begin());
    } else if (!pending_reads_.empty() && pending_reads_.front().second + 1 < cycle_) {
      out.fail("read without rd_data_valid");
      pending_reads_.erase(pending_reads_.begin());
    }
    if (job_phase_ == JobPhase::reads && dut_->rd_valid && dut_->rd_ready) {
      pending_reads_.push_back({read_addr_, cycle_});
      reads_left_--;
    }
    if (job_phase_ == JobPhase::reads && dut_->job_done) {
      if (int64_t(dut_->relay_acc_syms) != model.nonzero_weights)
        out.fail("acc_syms " + std::to_string(dut_->relay_acc_syms) + ", model " + std::to_string(model.nonzero_weights));
      done_cycle_ = int64_t(cycle_);
      job_phase_ = JobPhase::none;
      completed_ = model;
      have_cir_ = true;
      cirs_done++;
      drain_until_ = cycle_ + 4 + 3 * size;
      for (int a = 0; a < size; a++) sweep_.push_back(a);
      explain(model);
      for (auto &f : on_cir) f(model);
      model = PcirModel();
    }

    // APB ANSWERS
    bool expect_ack = apb_.active && cycle_ == apb_.first + 1;
    if (dut_->tap_rd_ack && !expect_ack) out.fail("tap_rd ack without a request at " + std::to_string(cycle_));
    if (expect_ack) {
      if (!dut_->tap_rd_ack) {
        out.fail("tap_rd ack missing in the cycle after req at " + std::to_string(cycle_));
      } else {
        bool busy_now = dut_->cir_busy;
        Cplx data{sign_extend(dut_->tap_rd_data_i, kTapBits), sign_extend(dut_->tap_rd_data_q, kTapBits)};
        if (busy_now == apb_.busy_at_req) {
          if (bool(dut_->tap_rd_err) != busy_now)
            out.fail(std::string("tap_rd err ") + (dut_->tap_rd_err ? "set" : "clear") + " with cir_busy " +
                     (busy_now ? "high" : "low") + " at " + std::to_string(cycle_));
          if (dut_->tap_rd_err && (data.i || data.q)) out.fail("tap_rd data not zero with err");
          if (!dut_->tap_rd_err && have_cir_ && data != completed_.taps.at(apb_.addr))
            out.fail("APB read of tap " + std::to_string(apb_.addr) + " differs from the model");
        }
      }
      apb_.active = false;
    }
  }

  // Explain a tap mismatch as one accumulator word in error.
  void explain(const PcirModel &m) {
    int size = model_cfg_.symbol_samples();
    if (seen_taps_ == m.taps) return;
    int spacing = 2 * model_cfg_.delta();
    for (int a = 0; a < size; a++) {
      int m0 = -1;
      for (int e = 0; e < model_cfg_.code_len; e++)
        if (model_cfg_.code[e]) {
          m0 = e;
          break;
        }
      if (m0 < 0) return;
      int i0 = ((a - spacing * m0) % size + size) % size;
      int64_t di = (seen_taps_[i0].i - m.taps[i0].i) * model_cfg_.code[m0];
      int64_t dq = (seen_taps_[i0].q - m.taps[i0].q) * model_cfg_.code[m0];
      std::vector<Cplx> acc = m.acc;
      acc[a].i += di;
      acc[a].q += dq;
      bool fits = true;
      for (int i = 0; i < size && fits; i++) {
        Cplx sum;
        for (int e = 0; e < model_cfg_.code_len; e++) {
          sum.i += model_cfg_.code[e] * acc[(i + spacing * e) % size].i;
          sum.q += model_cfg_.code[e] * acc[(i + spacing * e) % size].q;
        }
        fits = sum == seen_taps_[i];
      }
      if (fits) {
        out.note("taps fit one accumulator word in error: address " + std::to_string(a) + ", bank " +
                 std::to_string(a % 8) + ", acc off by (" + std::to_string(di) + ", " + std::to_string(dq) + ")");
        return;
      }
    }
  }
  std::vector<Cplx> seen_taps_;

  CaseConfig cfg_;
  Rng rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Veu_pcir_tb> dut_;
  PcirConfig model_cfg_;
  PcirModel completed_;
  bool have_cir_ = false;
  uint64_t cycle_ = 0;
  std::map<int64_t, uint64_t> last_lane_cycle_;
  uint64_t drain_until_ = 0;
  int64_t detect_cycle_ = -1;
  int64_t done_cycle_ = -1;
  JobPhase job_phase_ = JobPhase::none;
  std::vector<int> expected_order_;
  int streamed_ = 0;
  bool held_tap_ = false;
  bool job_held_ = false;
  unsigned held_idx_ = 0, held_i_ = 0, held_q_ = 0;
  int reads_left_ = 0;
  int read_addr_ = 0;
  uint64_t read_open_ = 0;
  std::vector<std::pair<int, uint64_t>> pending_reads_;
};

// CASES
struct Result {
  std::string name;
  bool pass;
};
std::vector<Result> results;

void report(const std::string &name, const Outcome &out) {
  bool pass = out.errors == 0;
  std::printf("%s: %s\n", pass ? "PASS" : "FAIL", name.c_str());
  for (auto &n : out.notes) std::printf("    %s\n", n.c_str());
  std::fflush(stdout);
  results.push_back({name, pass});
}

CaseConfig make_case(const std::string &name, int L, int dlog2, uint64_t seed) {
  CaseConfig cfg;
  cfg.name = name;
  cfg.code_len = L;
  cfg.delta_log2 = dlog2;
  cfg.seed = seed;
  std::mt19937_64 code_rng(seed);
  cfg.code = test_code(L, code_rng);
  int size = 2 * L << dlog2;
  int tail_log2 = 5;
  while ((1 << (tail_log2 + 1)) <= size / 4) tail_log2++;
  cfg.fp = FpConfig{40, unsigned(std::min(size - 1, 96)), unsigned(size / 4), unsigned(tail_log2)};
  return cfg;
}

Reception basic_rx(const CaseConfig &cfg, int symbols, int origin_lane, Rng &rng) {
  Reception rx;
  int size = 2 * cfg.code_len << cfg.delta_log2;
  int base = rng.range(0, size / 4 - 1) * 4;
  rx.origin_addr = (base + (4 - origin_lane) % 4) % size;
  rx.symbols = symbols;
  rx.signal.code = cfg.code;
  rx.signal.spacing = 2 << cfg.delta_log2;
  rx.signal.polarity.assign(symbols + 4, 1);
  rx.decisions.assign(symbols + 1, 1);
  return rx;
}

// Check the completed CIR was produced and passes extra checks.
void expect_cirs(Bench &bench, int count) {
  if (bench.cirs_done != count)
    bench.out.fail("completed CIRs " + std::to_string(bench.cirs_done) + ", expected " + std::to_string(count));
}

// Slips at every origin phase for the short-symbol pairs.
void case_origin_slips(int L, uint64_t seed, int symbols) {
  for (int phase = 0; phase < 4; phase++) {
    CaseConfig cfg = make_case("slips_L" + std::to_string(L) + "_d2_lane" + std::to_string(phase), L, 1, seed + phase);
    Bench bench(cfg);
    Rng rng(seed * 31 + phase);
    int size = 4 * L;
    Schedule sched(size, rng);
    sched.idle(20, RX_SEARCH);
    Reception rx = basic_rx(cfg, symbols, phase, rng);
    rx.slip_gap = std::max(size / 2, 40);
    sched.receive(rx, 0);
    sched.idle(30, RX_IDLE);
    bench.out.note("skips " + std::to_string(sched.skips) + " (" + std::to_string(sched.wrap_skips) +
                   " across the wrap), invalid lanes " + std::to_string(sched.invalids));
    if (sched.skips == 0 || sched.invalids == 0 || sched.wrap_skips == 0) bench.out.fail("slips of both kinds and across the wrap expected");
    bench.run(sched.cycles, 40 * sched.cycles.size() + 200000);
    expect_cirs(bench, 1);
    report(cfg.name, bench.out);
  }
}

// One address passed over in many successive symbols, near the wrap, at the D0
// boundary and in the symbols after dec_last.
void case_repeated_skips(int L, uint64_t seed) {
  CaseConfig cfg = make_case("repeated_skips_L" + std::to_string(L) + "_d2", L, 1, seed);
  Bench bench(cfg);
  Rng rng(seed);
  int size = 4 * L;
  int symbols = 40;
  Schedule sched(size, rng);
  sched.forced_skips = {{size - 1, 6, 13},
                        {0, 15, 21},
                        {size - kD0Samples, 23, 28},
                        {size - kD0Samples - 1, 23, 28},
                        {size / 2, 30, 40},
                        {size - 2, symbols - 1, symbols + 2}};
  sched.idle(10, RX_SEARCH);
  Reception rx = basic_rx(cfg, symbols, int(seed % 4), rng);
  for (auto &d : rx.decisions) d = std::array<int, 3>{1, -1, 1}[rng.range(0, 2)];
  rx.signal.noise = 20;
  sched.receive(rx, 0);
  sched.idle(20, RX_IDLE);
  bench.out.note("skips " + std::to_string(sched.skips) + " (" + std::to_string(sched.wrap_skips) + " across the wrap)");
  bench.run(sched.cycles, 400000);
  expect_cirs(bench, 1);
  report(cfg.name, bench.out);
}

// Two skips in one cycle across the wrap at N mod 8 = 4, where two pairs of lane and mark
// requests meet in one bank each. The origin phase is chosen so that such a cycle occurs.
int double_wrap_skip_cycles(const Schedule &sched, int size) {
  int found = 0;
  int previous = -1;
  for (const Cycle &c : sched.cycles) {
    int skips = 0;
    bool wrapped = false;
    for (const Lane &l : c.lane) {
      if (!l.valid) continue;
      if (previous >= 0 && l.addr != (previous + 1) % size) skips++;
      if (previous >= 0 && l.addr < previous) wrapped = true;
      previous = l.addr;
    }
    if (skips == 2 && wrapped) found++;
  }
  return found;
}

void case_double_skip_wrap(int L, uint64_t seed) {
  CaseConfig cfg = make_case("double_skip_wrap_L" + std::to_string(L) + "_d2", L, 1, seed);
  int size = 4 * L;
  int symbols = 24;
  for (int phase = 0; phase < 4; phase++) {
    Rng rng(seed + phase);
    Schedule sched(size, rng);
    sched.forced_skips = {{size - 2, 4, symbols - 4}, {0, 4, symbols - 4}};
    sched.idle(10, RX_SEARCH);
    Reception rx = basic_rx(cfg, symbols, phase, rng);
    for (auto &d : rx.decisions) d = std::array<int, 3>{1, -1, 1}[rng.range(0, 2)];
    rx.signal.noise = 20;
    sched.receive(rx, 0);
    sched.idle(20, RX_IDLE);
    int found = double_wrap_skip_cycles(sched, size);
    if (found == 0) continue;
    Bench bench(cfg);
    bench.out.note("cycles with two skips across the wrap " + std::to_string(found));
    bench.run(sched.cycles, 400000);
    expect_cirs(bench, 1);
    report(cfg.name, bench.out);
    return;
  }
  Outcome out;
  out.fail("no origin phase gives two skips in one cycle across the wrap");
  report(cfg.name, out);
}

// Worst pairs for correlation time, checked against the cycle formula.
void case_timing(int L, int dlog2, uint64_t seed) {
  CaseConfig cfg = make_case("corr_cycles_L" + std::to_string(L) + "_d" + std::to_string(1 << dlog2), L, dlog2, seed);
  cfg.timing = true;
  cfg.apb_during = false;
  Bench bench(cfg);
  Rng rng(seed);
  int size = 2 * L << dlog2;
  Schedule sched(size, rng);
  sched.idle(10, RX_SEARCH);
  Reception rx = basic_rx(cfg, 6, int(seed % 4), rng);
  sched.receive(rx, 0);
  sched.idle(20, RX_IDLE);
  int64_t formula = 0, after_decision = 0, after_lane = 0;
  bench.on_cir.push_back([&](const PcirModel &m) {
    formula = m.correlation_cycles();
    after_decision = m.offer_after_decision();
    after_lane = m.offer_after_lane();
  });
  bench.run(sched.cycles, 40000);
  expect_cirs(bench, 1);

  // The drain restarts on a lane of K seen after dec_last.
  int64_t offer = bench.last_dec_cycle + after_decision;
  if (bench.last_lane_of_last > bench.last_dec_cycle) offer = std::max(offer, bench.last_lane_of_last + after_lane);
  int64_t loader = bench.tap_last_cycle - bench.job_offer_cycle;
  int64_t total = bench.tap_last_cycle - bench.last_dec_cycle;
  char text[240];
  std::snprintf(text, sizeof text,
                "job_valid to tap_last %lld (documented %lld), dec_last to job_valid %lld (documented %lld), "
                "dec_last to tap_last %lld",
                (long long)loader, (long long)formula, (long long)(bench.job_offer_cycle - bench.last_dec_cycle),
                (long long)(offer - bench.last_dec_cycle), (long long)total);
  bench.out.note(text);
  if (formula < 0) bench.out.fail("model block order does not hold every block once");
  if (loader != formula) bench.out.fail("job_valid to tap_last differs from the documented count");
  if (bench.job_offer_cycle != offer) bench.out.fail("job_valid rise differs from the documented drain and final pass");
  if (total > 4400) bench.out.fail("last tap more than 4,400 cycles after the last SFD symbol");
  report(cfg.name, bench.out);
}

// Mixed decisions and an alternating SFD, peak at N - D0.
void case_decisions(int L, int dlog2, uint64_t seed, DecTiming timing, const std::string &suffix) {
  CaseConfig cfg = make_case("d0_decisions_L" + std::to_string(L) + "_d" + std::to_string(1 << dlog2) + suffix, L, dlog2, seed);
  cfg.settle = 1;
  Bench bench(cfg);
  Rng rng(seed);
  int size = 2 * L << dlog2;
  Schedule sched(size, rng);
  sched.idle(10, RX_SEARCH);
  int symbols = 40;
  Reception rx = basic_rx(cfg, symbols, int(seed % 4), rng);
  rx.timing = timing;
  rx.signal.noise = 2;
  rx.signal.amplitude = 60;
  int nonzero = 0;
  for (int k = 0; k <= symbols; k++) {
    int value;
    if (k > symbols - 8) value = ((k - symbols) % 2 == 0) ? 1 : -1;  // SFD of alternating sign
    else value = std::array<int, 3>{1, -1, 0}[rng.range(0, 2)];
    rx.signal.polarity[k] = value;
    rx.decisions[k] = value;
    if (k > cfg.settle && value != 0) nonzero++;
  }
  sched.receive(rx, 0);
  sched.idle(20, RX_IDLE);
  bench.on_cir.push_back([&](const PcirModel &m) {
    int peak = 0;
    double best = -1;
    for (int i = 0; i < size; i++) {
      double p = double(m.taps[i].i) * m.taps[i].i + double(m.taps[i].q) * m.taps[i].q;
      if (p > best) {
        best = p;
        peak = i;
      }
    }
    int expected = size - kD0Samples;
    if (peak != expected) bench.out.fail("peak at " + std::to_string(peak) + ", expected N - D0 = " + std::to_string(expected));
    double ideal = nonzero * rx.signal.amplitude * L;
    double gain_db = 10 * std::log10(best / (ideal * ideal * 1.25));
    char text[120];
    std::snprintf(text, sizeof text, "peak %d, %d symbols committed nonzero, peak %.2f dB from the ideal coherent sum", peak, nonzero, gain_db);
    bench.out.note(text);
    if (gain_db < -1.0) bench.out.fail("peak more than 1 dB below the coherent sum");
  });
  bench.run(sched.cycles, 200000);
  expect_cirs(bench, 1);
  report(cfg.name, bench.out);
}

// Accumulation dropped after 200 symbols, then a second detection with 64 symbols.
void case_sfd_missed(const std::string &name, bool direct, int drop_state, uint64_t seed) {
  CaseConfig cfg = make_case(name, 31, 1, seed);
  Bench bench(cfg);
  Rng rng(seed);
  int size = 124;
  Schedule sched(size, rng);
  sched.idle(10, RX_SEARCH);
  Reception first = basic_rx(cfg, 200 + cfg.settle, 1, rng);
  first.with_last = false;
  first.direct_redetect = direct;
  first.drop_state = drop_state;
  first.signal.amplitude = 80;
  first.signal.noise = 10;
  sched.receive(first, 0);
  Reception second = basic_rx(cfg, 64 + cfg.settle, 3, rng);
  second.signal.amplitude = 30;
  sched.receive(second, 1);
  sched.idle(20, RX_IDLE);

  // The second frame alone, through the model on its own lanes.
  PcirModel alone;
  bool started = false;
  PcirConfig pc;
  pc.code_len = cfg.code_len;
  pc.delta_log2 = cfg.delta_log2;
  pc.code = cfg.code;
  pc.settle_syms = cfg.settle;
  pc.fp = cfg.fp;
  for (auto &c : sched.cycles) {
    if (c.reception != 1 && !started) continue;
    if (c.detect && c.reception == 1) {
      alone.detect(pc);
      started = true;
    }
    if (alone.accumulating())
      for (auto &l : c.lane)
        if (l.valid) alone.lane(l.frame, l.addr, l.sample);
    if (c.dec_valid && alone.accumulating()) alone.decision(c.dec_sym, trit_value(c.dec), c.dec_last);
  }
  alone.finish();
  bench.on_cir.push_back([&](const PcirModel &m) {
    if (m.taps != alone.taps) bench.out.fail("CIR differs from that of the second frame alone");
  });
  bench.run(sched.cycles, 400000);
  expect_cirs(bench, 1);
  report(cfg.name, bench.out);
}

// Reset in mid-accumulation, then a clean frame.
void case_reset_mid(uint64_t seed, int rand_reset, const std::string &name) {
  CaseConfig cfg = make_case(name, 31, 1, seed);
  cfg.rand_reset = rand_reset;
  Bench bench(cfg);
  Rng rng(seed);
  int size = 124;
  Schedule sched(size, rng);
  sched.reset(4);
  sched.idle(10, RX_SEARCH);
  Reception first = basic_rx(cfg, 60, 2, rng);
  first.with_last = false;
  first.direct_redetect = true;
  first.signal.amplitude = 90;
  sched.receive(first, 0);
  size_t cut = sched.cycles.size() - size / 4 * 20;
  sched.cycles.resize(cut);
  sched.reset(5);
  sched.idle(10, RX_SEARCH);
  Reception second = basic_rx(cfg, 48, 0, rng);
  second.slip_gap = 100;
  sched.receive(second, 1);
  sched.idle(20, RX_IDLE);
  bench.run(sched.cycles, 200000);
  expect_cirs(bench, 1);
  report(cfg.name, bench.out);
}

// Longest preamble at full scale, then a forced overflow with -128.
void case_saturation(int value, bool expect_sat, uint64_t seed, const std::string &name) {
  CaseConfig cfg = make_case(name, 15, 1, seed);
  cfg.settle = 0;
  cfg.code.assign(15, 1);
  Bench bench(cfg);
  Rng rng(seed);
  Schedule sched(60, rng);
  sched.idle(10, RX_SEARCH);
  int symbols = 4096 + 64;
  Reception rx = basic_rx(cfg, symbols, 0, rng);
  rx.signal.full_scale = value;
  sched.receive(rx, 0);
  sched.idle(20, RX_IDLE);
  bench.on_cir.push_back([&](const PcirModel &m) {
    if (m.nonzero_weights != kAccSymsMax)
      bench.out.fail("model weights " + std::to_string(m.nonzero_weights) + ", expected 4,128");
    if (m.acc_sat != expect_sat) bench.out.fail("model saturation differs from the case's intent");
    if (bench.saw_acc_sat != m.acc_sat)
      bench.out.fail(std::string("acc_sat ") + (bench.saw_acc_sat ? "pulsed" : "never pulsed") + ", model " +
                     (m.acc_sat ? "saturates" : "does not saturate"));
    if (bench.saw_tap_sat != m.tap_sat) bench.out.fail("tap_sat differs from the model");
    char text[120];
    std::snprintf(text, sizeof text, "acc[0] = %lld, tap[0] = %lld", (long long)m.acc[0].i, (long long)m.taps[0].i);
    bench.out.note(text);
  });
  bench.run(sched.cycles, 2000000);
  expect_cirs(bench, 1);
  report(cfg.name, bench.out);
}

// Random decisions, codes with zeros and random slips.
void case_random(int L, int dlog2, uint64_t seed, int symbols) {
  CaseConfig cfg = make_case("random_L" + std::to_string(L) + "_d" + std::to_string(1 << dlog2) + "_s" + std::to_string(seed), L, dlog2, seed);
  Rng rng(seed);
  for (auto &c : cfg.code)
    if (rng.chance(0.1)) c = 0;
  cfg.odd_zero = true;
  cfg.settle = rng.range(0, 5);
  int size = 2 * L << dlog2;
  cfg.fp.tail_start = rng.range(0, size + 10);
  cfg.fp.bound = rng.range(0, size + 10);
  cfg.fp.tail_log2 = rng.range(0, 10);
  cfg.fp.sidelobe_shift = rng.range(0, 15);
  Bench bench(cfg);
  Schedule sched(size, rng);
  sched.idle(10, RX_SEARCH);
  Reception rx = basic_rx(cfg, symbols, rng.range(0, 3), rng);
  rx.slip_gap = rng.range(40, 300);
  for (auto &d : rx.decisions) d = std::array<int, 4>{1, -1, 0, 2}[rng.range(0, 3)];
  rx.signal.noise = 20;
  sched.receive(rx, 0);
  sched.idle(20, RX_IDLE);
  bench.run(sched.cycles, 400000);
  expect_cirs(bench, 1);
  report(cfg.name, bench.out);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  bool sweep = false;
  for (int n = 1; n < argc; n++)
    if (std::string(argv[n]) == "--sweep") sweep = true;

  // ORIGIN PHASES AND SLIPS
  case_origin_slips(127, 101, 24);
  case_origin_slips(31, 201, 60);
  case_origin_slips(15, 301, 80);

  case_repeated_skips(31, 211);
  case_repeated_skips(15, 311);
  case_double_skip_wrap(31, 221);
  case_double_skip_wrap(15, 321);

  // CORRELATION TIME
  case_timing(127, 2, 401);
  case_timing(64, 3, 402);
  case_timing(32, 4, 403);
  case_timing(128, 2, 404);
  case_timing(15, 1, 405);
  case_timing(31, 2, 406);
  case_timing(15, 3, 407);
  case_timing(16, 2, 408);
  case_timing(15, 5, 409);

  // DECISIONS AND D0
  case_decisions(31, 1, 501, DecTiming::random, "");
  case_decisions(31, 1, 502, DecTiming::latest, "_latest");
  case_decisions(127, 2, 503, DecTiming::latest, "_latest");

  // RESTARTS AND RESET
  case_sfd_missed("sfd_missed_redetect_search", false, RX_SEARCH, 601);
  case_sfd_missed("sfd_missed_redetect_direct", true, RX_SEARCH, 602);
  case_sfd_missed("abort_mid_accumulation", false, RX_IDLE, 603);
  case_reset_mid(701, 0, "reset_mid_accumulation");
  case_reset_mid(702, 2, "random_initial_state");

  // SATURATION
  case_saturation(127, false, 801, "full_scale_longest_no_sat");
  case_saturation(-127, false, 802, "full_scale_negative_no_sat");
  case_saturation(-128, true, 803, "forced_overflow_sat");

  // RANDOM
  static const int pairs[][2] = {{15, 1}, {31, 1}, {63, 1}, {127, 1}, {15, 3}, {31, 2}, {16, 5}, {64, 2}};
  for (auto &p : pairs) case_random(p[0], p[1], 900 + p[0] + p[1], 30);
  if (sweep) {
    for (uint64_t s = 0; s < 60; s++) {
      Rng pick(s);
      int dlog2 = pick.range(1, 5);
      int L = pick.range(15, std::min(128, 512 >> dlog2));
      case_random(L, dlog2, 2000 + s, pick.range(10, 80));
    }
  }

  int passed = 0, failed = 0;
  for (auto &r : results) (r.pass ? passed : failed)++;
  std::printf("pcir: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

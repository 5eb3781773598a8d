#include "eu_model_pcir.h"

#include <algorithm>
#include <map>

namespace eu {

void PcirModel::detect(const PcirConfig &config) {
  config_ = config;
  state_ = State::accumulate;
  last_symbol_ = -1;
  lanes_.assign(config.symbol_samples(), {});
  weights_.clear();
  acc.clear();
  taps.clear();
  acc_sat = false;
  tap_sat = false;
  committed = 0;
  nonzero_weights = 0;
}

int64_t PcirModel::symbol_of(int64_t frame, int addr) const {
  int size = config_.symbol_samples();
  return addr >= size - kD0Samples ? frame + 1 : frame;
}

void PcirModel::lane(int64_t frame, int addr, const Cplx &sample) {
  if (state_ != State::accumulate) return;
  lanes_.at(addr).push_back({symbol_of(frame, addr), sample});
}

void PcirModel::decision(int64_t symbol, int dec, bool last) {
  if (state_ != State::accumulate) return;

  int weight = dec;
  if (symbol <= config_.settle_syms) weight = 0;
  if (nonzero_weights >= kAccSymsMax) weight = 0;
  if (weight != 0) nonzero_weights++;
  weights_.push_back({symbol, weight});

  if (last) {
    last_symbol_ = symbol;
    state_ = State::done;
  }
}

void PcirModel::drop() {
  if (state_ == State::accumulate) state_ = State::idle;
}

void PcirModel::finish() {
  int size = config_.symbol_samples();
  int64_t last = last_symbol_;
  std::map<int64_t, int> weight;
  for (auto &[symbol, value] : weights_) weight[symbol] = value;

  // ACCUMULATE
  int64_t limit = sat_max(kAccBits);
  acc.assign(size, Cplx{});
  for (int a = 0; a < size; a++) {
    auto &list = lanes_[a];
    for (size_t n = 0; n < list.size(); n++) {
      int64_t k = list[n].symbol;
      if (k < config_.settle_syms + 1 || k > last) continue;
      bool next_exists = n + 1 < list.size() && list[n + 1].symbol == k + 1;
      if (k != last && !next_exists) continue;
      committed++;
      auto it = weight.find(k);
      int w = it == weight.end() ? 0 : it->second;
      int64_t sum_i = acc[a].i + w * list[n].sample.i;
      int64_t sum_q = acc[a].q + w * list[n].sample.q;
      if (sum_i > limit || sum_i < -limit || sum_q > limit || sum_q < -limit) acc_sat = true;
      acc[a].i = std::clamp(sum_i, -limit, limit);
      acc[a].q = std::clamp(sum_q, -limit, limit);
    }
  }

  // CORRELATE
  int64_t tap_limit = sat_max(kTapBits);
  int spacing = 2 * config_.delta();
  taps.assign(size, Cplx{});
  for (int i = 0; i < size; i++) {
    Cplx sum;
    for (int m = 0; m < config_.code_len; m++) {
      int c = config_.code[m];
      const Cplx &word = acc[(i + spacing * m) % size];
      int64_t next_i = sum.i + c * word.i;
      int64_t next_q = sum.q + c * word.q;
      if (next_i > tap_limit || next_i < -tap_limit || next_q > tap_limit || next_q < -tap_limit)
        tap_sat = true;
      sum.i = std::clamp(next_i, -tap_limit, tap_limit);
      sum.q = std::clamp(next_q, -tap_limit, tap_limit);
    }
    taps[i] = sum;
  }
}

std::vector<int> pcir_stream_order(int size, const FpConfig &fp) {
  int t0 = int(fp.tail_start) >= size ? 0 : int(fp.tail_start);
  int blocks = (size + 31) / 32;
  int size_log2 = 0;
  while ((2 << size_log2) <= size) size_log2++;
  int tail = 1 << std::min(int(fp.tail_log2), size_log2);
  int tail_blocks = (tail + 31) / 32;
  int w0 = std::max(size - kD0Samples - int(fp.bound), 0);
  int window_block = std::max(tail_blocks, (((w0 - t0) % size + size) % size) / 32);

  std::vector<int> block_order;
  for (int p = 0; p < tail_blocks; p++) block_order.push_back(p);
  for (int p = window_block; p < blocks; p++) block_order.push_back(p);
  for (int p = tail_blocks; p < window_block; p++) block_order.push_back(p);

  std::vector<int> order;
  for (int p : block_order)
    for (int pos = 32 * p; pos < std::min(32 * p + 32, size); pos++) order.push_back((t0 + pos) % size);
  return order;
}

std::vector<int> PcirModel::stream_order() const {
  return pcir_stream_order(config_.symbol_samples(), config_.fp);
}

int64_t PcirModel::block_cycles() const {
  static const int first[] = {0, 8, 4, 4, 4, 4};
  static const int further[] = {0, 1, 1, 2, 4, 4};
  return first[config_.delta_log2] + int64_t(config_.code_len - 1) * further[config_.delta_log2];
}

int64_t PcirModel::correlation_cycles() const {
  int size = config_.symbol_samples();
  int blocks = (size + 31) / 32;
  int t0 = int(config_.fp.tail_start) >= size ? 0 : int(config_.fp.tail_start);
  std::vector<int> order = stream_order();
  int64_t c = block_cycles();

  // Taps per block, in streaming order
  std::vector<int> block_taps;
  int previous_block = -1;
  for (int idx : order) {
    int block = ((idx - t0 + size) % size) / 32;
    if (block != previous_block) block_taps.push_back(0);
    block_taps.back()++;
    previous_block = block;
  }
  if (int(block_taps.size()) != blocks) return -1;

  // A short block waits for the shadow register to empty.
  int64_t total = c + 2 + block_taps.back();
  for (size_t b = 0; b + 1 < block_taps.size(); b++) total += std::max<int64_t>(c, block_taps[b] + 4);
  return total;
}

int64_t PcirModel::offer_after_decision() const { return (config_.symbol_samples() + 7) / 8 + 29; }

int64_t PcirModel::offer_after_lane() const { return (config_.symbol_samples() + 7) / 8 + 28; }

}  // namespace eu

#include "eu_model_common.h"

namespace eu {

std::vector<int> m_sequence(int order) {
  // PRIMITIVE TAPS
  static const unsigned taps[] = {0, 0, 0x3, 0x3, 0x3, 0x5, 0x3, 0x3};
  unsigned state = 1;
  int length = (1 << order) - 1;
  std::vector<int> code(length);
  for (int n = 0; n < length; n++) {
    code[n] = (state & 1) ? 1 : -1;
    unsigned feedback = __builtin_parity(state & taps[order]);
    state = (state >> 1) | (feedback << (order - 1));
  }
  return code;
}

std::vector<int> test_code(int length, std::mt19937_64 &rng) {
  int order = 1;
  while ((1 << (order + 1)) - 1 <= length) order++;
  std::vector<int> code = m_sequence(order);
  code.resize(length, 0);
  for (int n = (1 << order) - 1; n < length; n++) code[n] = (rng() & 1) ? 1 : -1;
  return code;
}

}  // namespace eu

#pragma once

#include <cstddef>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace eu {

using Trits = std::vector<int8_t>;

Trits parse_trits(const std::string& text);
std::string format_trits(const Trits& trits);

// Two-bit encoding of a ternary element: 00 is 0, 01 is +1, 11 is -1.
inline uint32_t trit_bits(int value) { return value > 0 ? 1u : value < 0 ? 3u : 0u; }

class CodeBook {
 public:
  explicit CodeBook(const std::string& directory);

  Trits code(int length) const;
  Trits sfd(int length) const;

 private:
  std::map<int, Trits> codes_;
  std::map<int, Trits> patterns_;
};

struct Frame {
  Trits chips;
  int code_len = 0;
  int delta = 0;
  int pre_syms = 0;
  int sfd_syms = 0;
  size_t symbol_chips = 0;
  size_t preamble_chips = 0;
  size_t rmarker_chip = 0;  // first chip after the last SFD symbol
};

Trits preamble_symbol(const Trits& code, int delta);
Frame build_frame(const Trits& code, int delta, int pre_syms, const Trits& sfd);

}  // namespace eu

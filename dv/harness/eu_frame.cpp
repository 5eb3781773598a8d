#include "eu_frame.h"

#include <fstream>
#include <sstream>
#include <stdexcept>

namespace eu {

Trits parse_trits(const std::string& text) {
  Trits trits;
  for (char c : text) {
    if (c == '+') trits.push_back(1);
    else if (c == '-') trits.push_back(-1);
    else if (c == '0') trits.push_back(0);
    else throw std::runtime_error("bad ternary element '" + std::string(1, c) + "'");
  }
  return trits;
}

std::string format_trits(const Trits& trits) {
  std::string text;
  for (int8_t t : trits) text += t > 0 ? '+' : t < 0 ? '-' : '0';
  return text;
}

static std::map<int, Trits> load_table(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open " + path);
  std::map<int, Trits> table;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty()) continue;
    std::istringstream fields(line);
    int length = 0;
    std::string elements;
    if (!(fields >> length >> elements))
      throw std::runtime_error("unparsed line in " + path + ": " + line);
    Trits trits = parse_trits(elements);
    if (int(trits.size()) != length)
      throw std::runtime_error("length mismatch in " + path + ": " + line);
    table[length] = trits;
  }
  if (table.empty()) throw std::runtime_error("empty table " + path);
  return table;
}

CodeBook::CodeBook(const std::string& directory)
    : codes_(load_table(directory + "/codes.txt")), patterns_(load_table(directory + "/sfd.txt")) {}

Trits CodeBook::code(int length) const {
  auto exact = codes_.find(length);
  if (exact == codes_.end()) throw std::runtime_error("no code of length " + std::to_string(length));
  return exact->second;
}

Trits CodeBook::sfd(int length) const {
  auto exact = patterns_.find(length);
  if (exact != patterns_.end()) return exact->second;
  Trits longest = patterns_.rbegin()->second;
  if (int(longest.size()) < length)
    throw std::runtime_error("no SFD pattern of length " + std::to_string(length));
  longest.resize(length);
  return longest;
}

Trits preamble_symbol(const Trits& code, int delta) {
  Trits symbol(code.size() * delta, 0);
  for (size_t m = 0; m < code.size(); ++m) symbol[m * delta] = code[m];
  return symbol;
}

Frame build_frame(const Trits& code, int delta, int pre_syms, const Trits& sfd) {
  Frame frame;
  frame.code_len = int(code.size());
  frame.delta = delta;
  frame.pre_syms = pre_syms;
  frame.sfd_syms = int(sfd.size());
  const Trits symbol = preamble_symbol(code, delta);
  frame.symbol_chips = symbol.size();

  for (int k = 0; k < pre_syms; ++k) frame.chips.insert(frame.chips.end(), symbol.begin(), symbol.end());
  frame.preamble_chips = frame.chips.size();

  for (int8_t value : sfd)
    for (int8_t chip : symbol) frame.chips.push_back(int8_t(chip * value));
  frame.rmarker_chip = frame.chips.size();
  return frame;
}

}  // namespace eu

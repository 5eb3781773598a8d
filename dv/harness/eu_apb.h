#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "eu_random.h"

namespace eu {

// Wait states of a register or unit-range transfer. A tap window read takes
// at least one more.
constexpr int kRegisterWaits = 1;

struct ApbPins {
  uint8_t* psel;
  uint8_t* penable;
  uint8_t* pwrite;
  uint16_t* paddr;
  uint32_t* pwdata;
  uint8_t* pstrb;
  uint8_t* pprot;
  const uint32_t* prdata;
  const uint8_t* pready;
  const uint8_t* pslverr;
};

struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  int waits = 0;      // cycles with pready low in the access phase
  bool timeout = false;
  bool early = false;  // pready came before the documented wait states
};

// APB4 requester. eval settles the combinational outputs without a clock edge,
// and tick advances one rising edge.
class ApbDriver {
 public:
  ApbDriver(const ApbPins& pins, std::function<void()> eval, std::function<void()> tick);

  ApbResult read(uint16_t address, uint8_t prot = 0);
  ApbResult write(uint16_t address, uint32_t data, uint8_t strobe = 0xF, uint8_t prot = 0);
  void idle();

  // random idle cycles ahead of each transfer
  void set_gaps(Random* random, int max_gap) {
    random_ = random;
    max_gap_ = max_gap;
  }
  void set_max_wait(int cycles) { max_wait_ = cycles; }

  // checks against a value, counting and reporting mismatches
  bool expect_read(uint16_t address, uint32_t expected, uint32_t mask, const std::string& what);
  bool expect_write(uint16_t address, uint32_t data, bool slverr, const std::string& what,
                    uint8_t strobe = 0xF, uint8_t prot = 0);

  int errors() const { return errors_; }
  uint64_t transfers() const { return transfers_; }

 private:
  ApbResult transfer(bool write, uint16_t address, uint32_t data, uint8_t strobe, uint8_t prot);

  ApbPins pins_;
  std::function<void()> eval_;
  std::function<void()> tick_;
  Random* random_ = nullptr;
  int max_gap_ = 0;
  int max_wait_ = 64;
  int errors_ = 0;
  uint64_t transfers_ = 0;
};

}  // namespace eu

#include "eu_apb.h"

#include <cstdio>

namespace eu {

ApbDriver::ApbDriver(const ApbPins& pins, std::function<void()> eval, std::function<void()> tick)
    : pins_(pins), eval_(std::move(eval)), tick_(std::move(tick)) {}

void ApbDriver::idle() {
  *pins_.psel = 0;
  *pins_.penable = 0;
  *pins_.pwrite = 0;
  *pins_.pstrb = 0;
}

ApbResult ApbDriver::transfer(bool write, uint16_t address, uint32_t data, uint8_t strobe,
                              uint8_t prot) {
  ApbResult result;
  if (random_ && max_gap_ > 0) {
    const int gap = int(random_->range(0, max_gap_));
    for (int n = 0; n < gap; ++n) tick_();
  }

  // SETUP PHASE
  *pins_.psel = 1;
  *pins_.penable = 0;
  *pins_.pwrite = write;
  *pins_.paddr = address;
  *pins_.pwdata = write ? data : 0;
  *pins_.pstrb = write ? strobe : 0;  // APB4 requires PSTRB low on reads
  *pins_.pprot = prot & 7;
  eval_();
  if (*pins_.pready || *pins_.pslverr || *pins_.prdata) {
    ++errors_;
    std::fprintf(stderr, "apb: pready %d pslverr %d prdata 0x%08x in the setup phase at 0x%04x\n",
                 int(*pins_.pready), int(*pins_.pslverr), *pins_.prdata, address);
  }
  tick_();

  // ACCESS PHASE
  *pins_.penable = 1;
  for (;;) {
    eval_();
    if (*pins_.pready) break;
    if (*pins_.pslverr || *pins_.prdata) {
      ++errors_;
      std::fprintf(stderr, "apb: pslverr %d prdata 0x%08x with pready low at 0x%04x\n", int(*pins_.pslverr),
                   *pins_.prdata, address);
    }
    if (++result.waits > max_wait_) {
      result.timeout = true;
      ++errors_;
      std::fprintf(stderr, "apb: no pready within %d cycles at 0x%04x\n", max_wait_, address);
      break;
    }
    tick_();
  }
  result.data = *pins_.prdata;
  result.slverr = *pins_.pslverr;
  if (!result.timeout && result.waits < kRegisterWaits) {
    result.early = true;
    ++errors_;
    std::fprintf(stderr, "apb: %s 0x%04x completed after %d wait states, at least %d\n", write ? "write" : "read",
                 address, result.waits, kRegisterWaits);
  }
  tick_();
  idle();
  ++transfers_;
  return result;
}

ApbResult ApbDriver::read(uint16_t address, uint8_t prot) { return transfer(false, address, 0, 0, prot); }

ApbResult ApbDriver::write(uint16_t address, uint32_t data, uint8_t strobe, uint8_t prot) {
  return transfer(true, address, data, strobe, prot);
}

bool ApbDriver::expect_read(uint16_t address, uint32_t expected, uint32_t mask,
                            const std::string& what) {
  const ApbResult result = read(address);
  const bool good = !result.timeout && !result.early && !result.slverr && ((result.data ^ expected) & mask) == 0;
  if (!good) {
    ++errors_;
    std::fprintf(stderr, "apb: %s read 0x%04x got 0x%08x%s expected 0x%08x mask 0x%08x\n",
                 what.c_str(), address, result.data, result.slverr ? " with PSLVERR" : "",
                 expected, mask);
  }
  return good;
}

bool ApbDriver::expect_write(uint16_t address, uint32_t data, bool slverr, const std::string& what,
                             uint8_t strobe, uint8_t prot) {
  const ApbResult result = write(address, data, strobe, prot);
  const bool good = !result.timeout && !result.early && result.slverr == slverr;
  if (!good) {
    ++errors_;
    std::fprintf(stderr, "apb: %s write 0x%04x PSLVERR %d expected %d\n", what.c_str(), address,
                 int(result.slverr), int(slverr));
  }
  return good;
}

}  // namespace eu

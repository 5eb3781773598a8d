#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

namespace eu {

class Watchdog {
 public:
  explicit Watchdog(uint64_t limit = 1000000) : limit_(limit) {}

  void arm(uint64_t limit, const std::string& what) {
    limit_ = limit;
    count_ = 0;
    what_ = what;
    expired_ = false;
  }

  // Returns false once the limit is passed, and reports it once.
  bool tick() {
    if (++count_ <= limit_) return true;
    if (!expired_) {
      std::fprintf(stderr, "watchdog: %s passed %llu cycles\n", what_.c_str(),
                   static_cast<unsigned long long>(limit_));
      expired_ = true;
    }
    return false;
  }

  bool expired() const { return expired_; }
  uint64_t count() const { return count_; }

 private:
  uint64_t limit_;
  uint64_t count_ = 0;
  std::string what_ = "simulation";
  bool expired_ = false;
};

}  // namespace eu

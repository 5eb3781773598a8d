#pragma once

#include <cstdint>

namespace eu {

struct RangeRequest {
  bool want_ds = true;
  bool want_ss = true;
  uint64_t ra = 0;  // 40-bit intervals, read as unsigned
  uint64_t rb = 0;
  uint64_t da = 0;
  uint64_t db = 0;
  uint64_t r = 0;
  uint64_t d = 0;
  int32_t clock_offset = 0;  // 2^-16 ppm, positive when the remote runs fast
};

struct RangeResponse {
  bool ds_valid = false;
  bool ds_zero = false;
  bool ds_overflow = false;
  int32_t ds_tof = 0;  // 2^-6 time unit
  bool ss_valid = false;
  bool ss_overflow = false;
  int32_t ss_tof = 0;

  bool operator==(const RangeResponse& other) const {
    return ds_valid == other.ds_valid && ds_zero == other.ds_zero &&
           ds_overflow == other.ds_overflow && ds_tof == other.ds_tof &&
           ss_valid == other.ss_valid && ss_overflow == other.ss_overflow &&
           ss_tof == other.ss_tof;
  }
};

RangeResponse range_model(const RangeRequest& request);

}  // namespace eu

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

#include "eu_frame.h"

namespace eu {

// STS layout as held in STS_CFG and STS_GAP
struct StsFormat {
  int segs = 0;
  bool spacing8 = false;
  int seg_kchips = 1;
  int margin = 64;      // samples
  uint32_t gap0 = 256;  // chips, bits 2:0 ignored
  uint32_t gap = 0;     // chips, bits 2:0 ignored

  int spacing() const { return spacing8 ? 8 : 4; }
  uint32_t gap0_chips() const { return gap0 & 0xFFF8u; }
  uint32_t gap_chips() const { return gap & 0xFFF8u; }
  size_t segment_chips() const { return size_t(seg_kchips) * 1024; }
  size_t pulses() const { return size_t(segs) * segment_chips() / size_t(spacing()); }
  size_t blocks() const { return pulses() / 128; }
  size_t window_taps() const { return spacing8 ? 256 : 128; }
  bool legal() const;

  // chip offset of pulse n from RMARKER
  uint64_t pulse_chip(size_t n) const;
  // chips from RMARKER to the end of the last segment
  uint64_t span_chips() const;

  uint32_t cfg_word() const;
  uint32_t gap_word() const;
};

// Key and counter block, word 0 holding bits 31:0 as in KEY0 and STS_CTR0
struct StsSecret {
  std::array<uint32_t, 4> key{};
  std::array<uint32_t, 4> counter{};
};

// AES-128 counter-mode keystream, 16 bytes per block, byte 0 first
std::vector<uint8_t> sts_keystream(const StsSecret& secret, size_t blocks);

// Polarity of every pulse of a frame, +1 or -1
std::vector<int8_t> sts_polarities(const StsSecret& secret, size_t pulses);

// STS chips from RMARKER, gaps included
Trits sts_chips(const StsFormat& layout, const std::vector<int8_t>& polarities);

// Preamble, SFD and STS of one frame
Frame build_sts_frame(const Trits& code, int delta, int pre_syms, const Trits& sfd, const StsFormat& layout,
                      const StsSecret& secret);

}  // namespace eu

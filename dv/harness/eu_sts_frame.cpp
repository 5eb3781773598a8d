#include "eu_sts_frame.h"

#include <openssl/evp.h>

#include <memory>
#include <stdexcept>

namespace eu {

bool StsFormat::legal() const {
  if (segs == 0) return true;
  return segs >= 0 && segs <= 4 && seg_kchips >= 1 && seg_kchips <= 128 && gap0_chips() >= 256;
}

uint64_t StsFormat::pulse_chip(size_t n) const {
  const size_t per_segment = segment_chips() / size_t(spacing());
  const uint64_t segment = n / per_segment;
  const uint64_t within = n % per_segment;
  return gap0_chips() + segment * (segment_chips() + gap_chips()) + within * uint64_t(spacing());
}

uint64_t StsFormat::span_chips() const {
  if (segs == 0) return 0;
  return gap0_chips() + uint64_t(segs) * segment_chips() + uint64_t(segs - 1) * gap_chips();
}

uint32_t StsFormat::cfg_word() const {
  return uint32_t(segs & 7) | (spacing8 ? 1u << 4 : 0u) | uint32_t(seg_kchips & 0xFF) << 8 |
         uint32_t(margin & 0xFF) << 16;
}

uint32_t StsFormat::gap_word() const { return gap0_chips() | gap_chips() << 16; }

namespace {

// 128-bit value as 16 bytes, bits 127:120 first
std::array<uint8_t, 16> block_bytes(const std::array<uint32_t, 4>& words) {
  std::array<uint8_t, 16> bytes{};
  for (int n = 0; n < 16; ++n) bytes[size_t(n)] = uint8_t(words[size_t(3 - n / 4)] >> (24 - 8 * (n % 4)));
  return bytes;
}

void increment(std::array<uint8_t, 16>& bytes) {
  for (int n = 15; n >= 0; --n)
    if (++bytes[size_t(n)] != 0) break;
}

struct CipherDeleter {
  void operator()(EVP_CIPHER_CTX* context) const { EVP_CIPHER_CTX_free(context); }
};

}  // namespace

std::vector<uint8_t> sts_keystream(const StsSecret& secret, size_t blocks) {
  std::unique_ptr<EVP_CIPHER_CTX, CipherDeleter> context(EVP_CIPHER_CTX_new());
  const std::array<uint8_t, 16> key = block_bytes(secret.key);
  if (!context || EVP_EncryptInit_ex(context.get(), EVP_aes_128_ecb(), nullptr, key.data(), nullptr) != 1)
    throw std::runtime_error("AES-128 setup failed");
  EVP_CIPHER_CTX_set_padding(context.get(), 0);

  std::vector<uint8_t> counters(16 * blocks);
  std::array<uint8_t, 16> counter = block_bytes(secret.counter);
  for (size_t b = 0; b < blocks; ++b) {
    std::copy(counter.begin(), counter.end(), counters.begin() + long(16 * b));
    increment(counter);
  }
  std::vector<uint8_t> stream(16 * blocks);
  int written = 0;
  if (blocks && EVP_EncryptUpdate(context.get(), stream.data(), &written, counters.data(), int(counters.size())) != 1)
    throw std::runtime_error("AES-128 encryption failed");
  return stream;
}

std::vector<int8_t> sts_polarities(const StsSecret& secret, size_t pulses) {
  const std::vector<uint8_t> stream = sts_keystream(secret, (pulses + 127) / 128);
  std::vector<int8_t> polarities(pulses);
  for (size_t n = 0; n < pulses; ++n) {
    const uint8_t byte = stream[16 * (n / 128) + (n % 128) / 8];
    polarities[n] = (byte >> (7 - n % 8)) & 1 ? 1 : -1;
  }
  return polarities;
}

Trits sts_chips(const StsFormat& layout, const std::vector<int8_t>& polarities) {
  Trits chips(size_t(layout.span_chips()), 0);
  for (size_t n = 0; n < layout.pulses(); ++n) chips[size_t(layout.pulse_chip(n))] = polarities.at(n);
  return chips;
}

Frame build_sts_frame(const Trits& code, int delta, int pre_syms, const Trits& sfd, const StsFormat& layout,
                      const StsSecret& secret) {
  Frame frame = build_frame(code, delta, pre_syms, sfd);
  const Trits sts = sts_chips(layout, sts_polarities(secret, layout.pulses()));
  frame.chips.insert(frame.chips.end(), sts.begin(), sts.end());
  return frame;
}

}  // namespace eu

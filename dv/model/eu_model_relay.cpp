#include "eu_model_relay.h"

#include <algorithm>

namespace eu {

Scaled scaled_of(unsigned __int128 x) {
  Scaled r;
  if (x == 0) return r;
  int n = 0;
  while (n < 128 && (x >> n) != 0) n++;
  r.e = n - 16;
  r.m = uint32_t(r.e >= 0 ? (x >> r.e) : (x << -r.e));
  return r;
}

Scaled scaled_mul(const Scaled &a, const Scaled &b) {
  Scaled r;
  if (a.m == 0 || b.m == 0) return r;
  uint64_t p = uint64_t(a.m) * b.m;
  if (p >> 31) {
    r.m = uint32_t(p >> 16);
    r.e = a.e + b.e + 16;
  } else {
    r.m = uint32_t(p >> 15);
    r.e = a.e + b.e + 15;
  }
  return r;
}

Scaled scaled_shift(const Scaled &a, int k) {
  Scaled r = a;
  if (a.m != 0) r.e += k;
  return r;
}

bool scaled_less(const Scaled &a, const Scaled &b) {
  if (b.m == 0) return false;
  if (a.m == 0) return true;
  if (a.e != b.e) return a.e < b.e;
  return a.m < b.m;
}

namespace {

Scaled sc(uint64_t x) { return scaled_of(x); }

}  // namespace

RelayResult relay_model(const RelayFrame &f, const RelayConfig &cfg, RelayTrace *trace) {
  RelayTrace t;
  RelayResult out;
  const int64_t ref = 64 * kD0Samples;
  const FpResult &sts = f.sts;
  FpResult pre = f.pre;
  if (!f.pre_valid) pre = FpResult{};

  // Code weight
  for (int v : f.code) t.weight += v != 0;

  // Times on the reference scale
  // A preamble first path after the peak was found by a wrapped search and
  // stands one symbol earlier.
  bool pre_wrapped = pre.first_path > 64u * pre.peak_idx + 32u;
  int64_t pre_span = 64 * int64_t(f.sym_samples) * (pre_wrapped ? 2 : 1);
  int64_t pre_rel = f.pre_valid ? int64_t(pre.first_path) - pre_span + ref : 0;
  int64_t sts_rel = int64_t(sts.first_path) - 64 * int64_t(f.lead);
  uint64_t ts = (f.boundary_time - uint64_t(ref) - f.rx_ant_dly + uint64_t(sts_rel)) & ((uint64_t(1) << 40) - 1);

  // Tap pass
  int window = f.spacing8 ? kStsTapsMax : kStsTapsMax / 2;
  int first_tap = int(sts.first_path >> 6);
  t.region_hi = std::max(0, first_tap - int(cfg.early_guard));
  t.region_lo = std::max(0, t.region_hi - int(cfg.early_len));
  int n = int(f.sym_samples);
  t.alias_limit = first_tap + (n > int(cfg.alias_guard) ? n - int(cfg.alias_guard) : 0);
  Scaled noise = sc(sts.noise);
  Scaled t_alias = scaled_mul(sc(cfg.alias_mult), noise);
  if (sts.found) {
    std::vector<int> reads;
    for (int i = t.region_lo; i < t.region_hi; i++) reads.push_back(i);
    for (int i = t.alias_limit + 1; i < window; i++) reads.push_back(i);
    for (int i : reads) {
      t.reads++;
      if (f.taps_err) {
        t.read_err = true;
        break;
      }
      unsigned __int128 p = power(f.taps[i]);
      if (i < t.region_hi) {
        t.energy += p;
      } else if (!scaled_less(scaled_shift(scaled_of(p), 4), t_alias)) {
        t.alias_hit = true;
      }
    }
  }

  // Scaled products
  Scaled q = scaled_mul(sc(f.acc_syms), sc(t.weight));
  Scaled m2 = scaled_mul(sc(f.pulses), sc(f.pulses));
  Scaled q2 = scaled_mul(q, q);
  Scaled a_peak = scaled_mul(sc(pre.peak_power), m2);
  Scaled b_peak = scaled_mul(sc(sts.peak_power), q2);
  Scaled a_fp = scaled_mul(sc(pre.fp_power), m2);
  Scaled b_fp = scaled_mul(sc(sts.fp_power), q2);
  Scaled r_peak = scaled_mul(sc(cfg.peak_frac), a_peak);
  Scaled r_lo = scaled_mul(sc(cfg.power_lo), b_fp);
  Scaled r_hi = scaled_mul(sc(cfg.power_hi), b_fp);
  Scaled t_gain = scaled_mul(sc(cfg.min_pnr), noise);
  Scaled e_limit = scaled_mul(scaled_mul(sc(cfg.early_mult), noise), sc(uint64_t(t.region_hi - t.region_lo)));
  Scaled energy = scaled_of(t.energy);

  // Verdict
  bool pre_found = f.pre_valid && pre.found;
  bool low_gain = sts.found && scaled_less(sc(sts.peak_power), t_gain);
  bool sts_ok = sts.found && !low_gain;
  bool scale_ok = f.acc_syms != 0 && t.weight != 0 && f.pulses != 0;
  unsigned evaluated = 0, failed = 0;
  if (sts_ok && pre_found) {
    evaluated |= 1u << kCheckFpDiff;
    if (sts_rel - pre_rel > int64_t(cfg.fp_diff)) failed |= 1u << kCheckFpDiff;
  }
  if (sts_ok && pre_found && scale_ok) {
    evaluated |= 1u << kCheckPeak | 1u << kCheckPower;
    if (scaled_less(scaled_shift(b_peak, 8), r_peak)) failed |= 1u << kCheckPeak;
    Scaled a16 = scaled_shift(a_fp, 4);
    if (scaled_less(a16, r_lo) || scaled_less(r_hi, a16)) failed |= 1u << kCheckPower;
  }
  if (sts_ok && t.region_hi > t.region_lo && !t.read_err) {
    evaluated |= 1u << kCheckEarly;
    if (scaled_less(e_limit, scaled_shift(energy, 4))) failed |= 1u << kCheckEarly;
  }
  bool aliased = sts.found && !t.read_err && t.alias_hit;
  int64_t sfd_rel = 128 * int64_t(f.sfd_offset);
  bool sfd_late = f.sfd_offset_hit && sfd_rel - (pre_found ? pre_rel : 0) > int64_t(cfg.fp_diff);
  uint32_t verdict = evaluated | failed << kVerdictFailed;
  if (!sts.found) verdict |= kVerdictNoStsFp;
  if (low_gain) verdict |= kVerdictLowGain;
  if (aliased) verdict |= kVerdictAliased;
  if (sfd_late) verdict |= kVerdictSfdLate;
  if (evaluated == 0xF && failed == 0 && !aliased && !sfd_late) verdict |= kVerdictPass;

  out.words[0] = verdict;
  out.words[1] = uint32_t(pre_rel);
  out.words[2] = uint32_t(sts_rel);
  out.words[3] = (sts.found ? 1u << 31 : 0u) | (sts.peak_idx & 0x3FF) << 16 | (sts.first_path & 0xFFFF);
  out.words[4] = uint32_t(sts.fp_power >> 25);
  out.words[5] = uint32_t(sts.peak_power >> 25);
  out.words[6] = uint32_t(sts.noise >> 25);
  out.words[7] = uint32_t(ts);
  out.words[8] = uint32_t(ts >> 32);
  if (trace) *trace = t;
  return out;
}

}  // namespace eu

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

Scaled scaled_add(const Scaled &a, const Scaled &b) {
  if (a.m == 0) return b;
  if (b.m == 0) return a;
  const Scaled &greater = a.e >= b.e ? a : b;
  const Scaled &lesser = a.e >= b.e ? b : a;
  int diff = greater.e - lesser.e;
  uint32_t sum = greater.m + (diff >= 16 ? 0u : lesser.m >> diff);
  Scaled r;
  r.m = sum >> 16 ? sum >> 1 : sum;
  r.e = greater.e + (sum >> 16 ? 1 : 0);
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
  bool pre_ok = f.pre_valid && pre.found;

  // Code weight
  for (int v : f.code) t.weight += v != 0;

  // Times on the reference scale
  // A preamble first path after the peak was found by a wrapped search and
  // stands one symbol earlier.
  bool pre_wrapped = pre.first_path > 64u * pre.peak_idx + 32u;
  int64_t pre_span = 64 * int64_t(f.sym_samples) * (pre_wrapped ? 2 : 1);
  int64_t pre_rel = f.pre_valid ? int64_t(pre.first_path) - pre_span + ref : 0;
  int64_t sts_rel = int64_t(sts.first_path) - 64 * int64_t(f.lead);
  int64_t gap = sts_rel - pre_rel;
  uint64_t ts = (f.boundary_time - uint64_t(ref) - f.rx_ant_dly + uint64_t(sts_rel)) & ((uint64_t(1) << 40) - 1);

  // Preamble instant in the STS CIR
  int window = f.spacing8 ? kStsTapsMax : kStsTapsMax / 2;
  int period = window / 16;
  int64_t x = pre_rel + 64 * int64_t(f.lead);
  int64_t shifted = x + 32;
  t.instant = int(shifted >= 0 ? shifted / 64 : -((-shifted + 63) / 64));
  auto in_window = [&](int64_t tap) { return tap >= 0 && tap < window; };

  // Read order
  int first_tap = int(sts.first_path >> 6);
  t.region_hi = std::max(0, first_tap - int(cfg.early_guard));
  t.region_lo = std::max(0, t.region_hi - int(cfg.early_len));
  int n = int(f.sym_samples);
  t.alias_limit = first_tap + (n > int(cfg.alias_guard) ? n - int(cfg.alias_guard) : 0);
  enum Use { kAt, kNeighbour, kRegion, kAlias };
  std::vector<std::pair<int, Use>> plan;
  if (sts.found) {
    if (pre_ok) {
      if (in_window(t.instant)) plan.push_back({t.instant, kAt});
      else t.outside++;
      // An instant with no early neighbour in the window is judged on the
      // late side as well.
      bool early_inside = false;
      for (int k = 1; k <= int(cfg.space_count); k++) early_inside |= in_window(int64_t(t.instant) - k * period);
      bool late = cfg.space_late || (cfg.space_early && !early_inside);
      for (int side : {-1, 1}) {
        if (!(side < 0 ? cfg.space_early : late)) continue;
        for (int k = 1; k <= int(cfg.space_count); k++) {
          int64_t tap = int64_t(t.instant) + side * k * period;
          if (in_window(tap)) plan.push_back({int(tap), kNeighbour});
          else t.outside++;
        }
      }
    }
    for (int i = t.region_lo; i < t.region_hi; i++) plan.push_back({i, kRegion});
    for (int i = t.alias_limit + 1; i < window; i++) plan.push_back({i, kAlias});
  }

  // Reads and pass
  Scaled noise = sc(sts.noise);
  Scaled t_alias = scaled_mul(sc(cfg.alias_mult), noise);
  for (auto &[tap, use] : plan) {
    t.addresses.push_back(tap);
    bool refused = f.taps_err || t.reads == f.err_read;
    t.reads++;
    if (refused) {
      t.read_err = true;
      break;
    }
    uint64_t p = uint64_t(power(f.taps[tap]));
    switch (use) {
      case kAt: t.p_at = p; break;
      case kNeighbour: t.p_nb = std::max(t.p_nb, p); break;
      case kRegion: t.energy += p; break;
      case kAlias:
        if (!scaled_less(scaled_shift(scaled_of(p), 4), t_alias)) t.alias_hit = true;
        break;
    }
  }
  bool read_ok = !t.read_err;

  // First group of products
  const Scaled one = sc(1);
  Scaled q = scaled_mul(sc(f.acc_syms), sc(t.weight));
  Scaled m2 = scaled_mul(sc(f.pulses), sc(f.pulses));
  Scaled q2 = scaled_mul(q, q);
  Scaled a_pk = scaled_mul(sc(pre.peak_power), m2);
  Scaled b_pk = scaled_mul(sc(sts.peak_power), q2);
  Scaled a_fp = scaled_mul(sc(pre.fp_power), m2);
  Scaled r_pk = scaled_mul(sc(cfg.peak_frac), a_pk);
  Scaled pk = scaled_mul(sc(sts.peak_power), one);
  Scaled t_gain = scaled_mul(sc(cfg.min_pnr), noise);
  Scaled e_mult = scaled_mul(sc(cfg.early_mult), noise);
  Scaled e_lim = scaled_mul(e_mult, sc(uint64_t(t.region_hi - t.region_lo)));
  Scaled f_n = scaled_mul(noise, q);
  Scaled n_pre = scaled_mul(sc(pre.noise), sc(f.pulses));
  Scaled r_fn = scaled_mul(sc(cfg.floor_noise), n_pre);
  Scaled f_s = scaled_mul(noise, q2);
  Scaled k_pre = scaled_mul(sc(pre.peak_power), sc(f.pulses));
  Scaled r_fs = scaled_mul(sc(cfg.floor_side), k_pre);
  Scaled d_l = scaled_mul(sc(pre.fp_power), sc(sts.peak_power));
  Scaled d_n = scaled_mul(noise, sc(pre.peak_power));
  Scaled d_r = scaled_mul(sc(cfg.depth), d_n);
  Scaled d_m = scaled_mul(sc(pre.fp_power), sc(f.pulses));
  Scaled d_p = scaled_mul(sc(cfg.depth), sc(pre.peak_power));
  Scaled g_sp = scaled_mul(sc(cfg.space_mult), n_pre);
  Scaled v_fp = scaled_mul(sc(sts.fp_power), one);
  Scaled v_n = scaled_mul(sc(cfg.depth), noise);
  Scaled mq = scaled_mul(sc(f.pulses), q);
  Scaled g_m = scaled_mul(g_sp, sc(f.pulses));

  // Second group
  Scaled b_at = scaled_mul(sc(t.p_at), q2);
  Scaled r_lo = scaled_mul(sc(cfg.power_lo), b_at);
  Scaled r_hi = scaled_mul(sc(cfg.power_hi), b_at);
  Scaled at_q = scaled_mul(sc(t.p_at), q);
  Scaled nb_mq = scaled_mul(sc(t.p_nb), mq);
  Scaled nb_bar = scaled_add(scaled_shift(at_q, int(cfg.space_margin)), scaled_shift(g_m, -4));
  Scaled en = scaled_mul(scaled_of(t.energy), one);
  Scaled at = sc(t.p_at);

  // Rules
  // A pulse count whose sidelobe level keeps the STS peak under MIN_PNR over
  // the STS noise can't be judged at all.
  unsigned pulse_gain = 0;
  for (int b = 0; b < 18; b++)
    if (f.pulses >> b & 1) pulse_gain = 1u << b;
  bool gain_short = sts.found && f.pulses != 0 && pulse_gain < 2 * cfg.min_pnr;
  bool low_gain = sts.found && !gain_short && scaled_less(pk, t_gain);
  bool sts_ok = sts.found && !low_gain && !gain_short;
  bool scale_ok = f.acc_syms != 0 && t.weight != 0 && f.pulses != 0;
  // The STS vouches for a preamble first path ahead of its own when the tap
  // at the preamble instant stands near the STS first path and over the floor.
  bool vouched = read_ok && t.p_at != 0 && !scaled_less(scaled_shift(at, kVouchOctaves), v_fp) &&
                 !scaled_less(scaled_shift(at, 6), v_n);
  bool ahead = gap > int64_t(cfg.fp_diff) && !vouched;
  bool sts_short = gain_short || (sts_ok && pre_ok && ahead &&
                                  (scaled_less(scaled_shift(d_l, 4), d_r) || scaled_less(scaled_shift(d_m, 4), d_p)));
  bool peak_low = scaled_less(scaled_shift(b_pk, 8), r_pk);
  bool floor_high = scaled_less(r_fn, scaled_shift(f_n, 4)) && scaled_less(r_fs, scaled_shift(f_s, 4));
  Scaled a16 = scaled_shift(a_fp, 4);
  bool band_out = scaled_less(a16, r_lo) || scaled_less(r_hi, a16);
  // A neighbour fails the instant when it stands over the sum of the
  // polarity sidelobe bar and the noise bar.
  bool spacing_low = scaled_less(nb_bar, nb_mq);

  // Verdict
  unsigned evaluated = 0, failed = 0;
  if (sts_ok && pre_ok && !sts_short) {
    evaluated |= 1u << kCheckFpDiff;
    if (ahead) failed |= 1u << kCheckFpDiff;
  }
  if (sts_ok && pre_ok && scale_ok) {
    evaluated |= 1u << kCheckGain;
    if (peak_low || floor_high) failed |= 1u << kCheckGain;
  }
  if (sts_ok && t.region_hi > t.region_lo && read_ok) {
    evaluated |= 1u << kCheckEarly;
    if (scaled_less(e_lim, scaled_shift(en, 4))) failed |= 1u << kCheckEarly;
  }
  if (sts_ok && pre_ok && scale_ok && !sts_short && read_ok) {
    evaluated |= 1u << kCheckPower;
    if (band_out || spacing_low) failed |= 1u << kCheckPower;
  }
  bool pre_late = (evaluated & 1u << kCheckFpDiff) && -gap > int64_t(cfg.fp_diff);
  bool aliased = sts.found && read_ok && t.alias_hit;
  int64_t sfd_rel = 128 * int64_t(f.sfd_offset);
  bool sfd_late = f.sfd_offset_hit && sfd_rel - (pre_ok ? pre_rel : 0) > int64_t(cfg.fp_diff);
  uint32_t verdict = evaluated | failed << kVerdictFailed;
  if (!sts.found) verdict |= kVerdictNoStsFp;
  if (low_gain) verdict |= kVerdictLowGain;
  if (aliased) verdict |= kVerdictAliased;
  if (sfd_late) verdict |= kVerdictSfdLate;
  if (sts_short) verdict |= kVerdictStsShort;
  if (pre_late) verdict |= kVerdictPreLate;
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
  t.vouched = vouched;
  if (trace) *trace = t;
  return out;
}

RelayResult relay_frame_end(bool sfd_found) {
  RelayResult out;
  out.words[0] = sfd_found ? kVerdictNoStsFp : kVerdictSfdMissing;
  return out;
}

}  // namespace eu

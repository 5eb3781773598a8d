#include "sts_top.h"

namespace sts_top {

namespace {

// TARGET 3

// The layouts of target 3: the long STS of the relay runs and the shortest
// legal STS
struct Target3Layout {
  std::string name;
  StsFormat layout;
};

const std::vector<Target3Layout>& target3_layouts() {
  static const std::vector<Target3Layout> layouts = [] {
    StsFormat shortest;
    shortest.segs = 1;
    shortest.seg_kchips = 1;
    shortest.gap0 = 256;
    return std::vector<Target3Layout>{{"sts64k", relay_layout()}, {"sts1k", shortest}};
  }();
  return layouts;
}

double symbol_ns(const Pair& pair) { return double(2 * pair.code_len << pair.delta_log2) / kSamplesPerNs; }

// A fifth of the trials at exactly 3 ns, a fifth from 3 to 50 ns and the
// rest over the whole symbol
double target3_advance_ns(int trial, const Pair& pair, Random& random) {
  if (trial % 5 == 0) return 3.0;
  if (trial % 5 == 1) return random.uniform(3.0, 50.0);
  return random.uniform(3.0, symbol_ns(pair) - 1.0);
}

// The relay that replaces the preamble gets its own target-1 draw, with its
// strongest path at the genuine multipath amplitude times 0 to 6 dB. Every
// other group of six trials gives the relay an oscillator up to 40 ppm from
// the phone's, so that every pair sees both. The overlay and combined forms
// keep the single-path copy of relay_draw, and the combined form's pulses
// arrive 0 to 30 dB above the copy.
Link target3_draw(uint64_t seed, int trial, const Pair& pair, const StsFormat& layout, Form form) {
  Random random(seed * 1000003 + 77);
  const double advance_ns = target3_advance_ns(trial, pair, random);
  Link link = relay_draw(seed, pair, layout, form == Form::Combined ? Form::Overlay : form, advance_ns);
  link.form = form;
  if (form == Form::Combined)
    link.inject_gain = link.attack_gain * std::pow(10.0, random.uniform(0.0, 30.0) / 20.0);
  if (form == Form::Replace) {
    const Link own = benign_draw(seed * 3 + 1, pair, layout);
    const double scale = std::abs(link.attack_gain) / strongest_gain(own);
    link.attack_gain = std::polar(scale, std::arg(link.attack_gain));
    link.relay_echoes = own.echoes;
    for (ChannelPath& echo : link.relay_echoes) echo.gain *= scale;
  }
  if (form != Form::None && (trial / int(kTargetPairs.size())) % 2 == 1) link.relay_ppm = random.uniform(-40.0, 40.0);
  return link;
}

// TRUTH PEAK-TO-NOISE

double link_pulses(const Link& link) {
  return preamble_pulses(frame_config(link.pair, link.pre_syms).code, link.pre_syms);
}

std::vector<ChannelPath> genuine_paths(const Link& link) {
  std::vector<ChannelPath> paths = {ChannelPath{0.0, 1.0}};
  for (const ChannelPath& echo : link.echoes) paths.push_back(echo);
  return paths;
}

std::vector<ChannelPath> relay_paths(const Link& link) {
  std::vector<ChannelPath> paths = {ChannelPath{0.0, link.attack_gain}};
  for (const ChannelPath& echo : link.relay_echoes) paths.push_back(echo);
  return paths;
}

double genuine_pnr_db(const Link& link) {
  return truth_pnr_db(genuine_paths(link), link.amplitude, link.noise_sigma, link_pulses(link));
}

double relay_pnr_db(const Link& link) {
  return truth_pnr_db(relay_paths(link), link.amplitude, link.noise_sigma, link_pulses(link));
}

// Peak-to-noise of every link that carries a preamble
double target3_pnr_db(const Link& link) {
  if (link.form != Form::Replace) return genuine_pnr_db(link);
  return std::min(genuine_pnr_db(link), relay_pnr_db(link));
}

// Sets the noise for a truth peak-to-noise drawn from 25 to 35 dB on the
// genuine paths. A replacing relay whose own link then falls under 25 dB
// gets the noise that puts it at 25 dB, which lifts the genuine link over
// its draw. Returns true when it did.
bool set_target3_noise(Link& link, uint64_t trial_seed) {
  Random draw(trial_seed * 40503 + 23);
  const double pnr_db = draw.uniform(kTargetPnrLowDb, kTargetPnrHighDb);
  const double pulses = link_pulses(link);
  link.noise_sigma = noise_for_truth_pnr(genuine_paths(link), link.amplitude, pulses, pnr_db);
  if (link.form != Form::Replace || relay_pnr_db(link) >= kTargetPnrLowDb) return false;
  link.noise_sigma = noise_for_truth_pnr(relay_paths(link), link.amplitude, pulses, kTargetPnrLowDb);
  return true;
}

// The preamble first path moved onto the copy when RX_TS is early and lies
// nearer the copy than the direct path, both taken modulo the symbol. A copy
// that lands after the direct path modulo the symbol can only make RX_TS
// late, so such frames don't count as moved. A frame-end verdict comes with
// no RX_TS and doesn't count either.
bool moved_onto_copy(const Outcome& outcome, const Link& link) {
  if (outcome.frame_end) return false;
  const double period = 64.0 * double(2 * link.pair.code_len << link.pair.delta_log2);
  auto distance = [&](double error) { return std::fabs(error - period * std::floor(error / period + 0.5)); };
  return outcome.pre_error < 0.0 && distance(outcome.pre_error + 64.0 * link.advance) < distance(outcome.pre_error);
}

// The channel of a trial, enough to rebuild it as a directed case
std::string draw_text(const Link& link) {
  std::string text;
  char part[96];
  std::snprintf(part, sizeof part, "direct path at %.3f samples, phase %.3f, amplitude %.3f, noise %.3f, reflections",
                link.delay, link.phase, link.amplitude, link.noise_sigma);
  text += part;
  for (const ChannelPath& echo : link.echoes) {
    std::snprintf(part, sizeof part, " %+.1f dB at +%.2f", 20.0 * std::log10(std::abs(echo.gain)), echo.delay);
    text += part;
  }
  std::snprintf(part, sizeof part, ", truth peak-to-noise %.1f dB", genuine_pnr_db(link));
  text += part;
  if (link.form == Form::Replace) {
    std::snprintf(part, sizeof part, ", relay's %.1f dB", relay_pnr_db(link));
    text += part;
  }
  return text;
}

// A frame that counts against the target: a benign frame not passed, a
// relay that replaces the preamble passed, or an overlay frame passed with
// its first path on the copy
bool miscounted(const Outcome& outcome, const Link& link) {
  const bool pass = verdict_pass(outcome.verdict);
  switch (link.form) {
    case Form::None: return !pass;
    case Form::Replace: return pass;
    case Form::Overlay: return pass && moved_onto_copy(outcome, link);
    default: return false;
  }
}

struct Tally {
  int trials = 0;
  int relay_raised = 0;  // replacing relays whose own link was lifted to 25 dB
  int not_acquired = 0;  // no DETECT, counted against
  int no_verdict = 0;    // acquired without RELAY_DONE, counted against
  int passed = 0;
  int not_passed = 0;
  int relay_reason = 0;
  int sts_short = 0;
  int sfd_missing = 0;
  int frame_end = 0;  // verdicts from the frame end, no STS job
  int advanced = 0;  // passed with RX_TS a sample or more ahead of the truth
  int faults = 0;    // frames breaking a reporting rule
  int moved = 0;     // preamble first path nearer the attacker's copy
  int moved_flagged = 0;
  std::array<int, 4> failed_check{};  // frames not passed, per failed check
  int low_gain = 0;
  int no_sts_fp = 0;
  int aliased = 0;
  int sfd_late = 0;
  std::array<int, kTargetPnrBands> band_trials{};
  std::array<int, kTargetPnrBands> band_not_passed{};  // counting frames without a verdict

  // Returns false on a frame that no form may give
  bool add(const Outcome& outcome, const Link& link) {
    ++trials;
    const size_t band = size_t(target_pnr_band(target3_pnr_db(link)));
    ++band_trials[band];
    band_not_passed[band] += !outcome.relay_done || !verdict_pass(outcome.verdict);
    if (!outcome.relay_done) {
      outcome.acquired ? ++no_verdict : ++not_acquired;
      return !outcome.acquired;
    }
    const bool pass = verdict_pass(outcome.verdict);
    passed += pass;
    not_passed += !pass;
    relay_reason += eu::relay_reason(outcome.verdict);
    sts_short += (outcome.verdict & EU_VERDICT_STS_SHORT) != 0;
    sfd_missing += (outcome.verdict & EU_VERDICT_SFD_MISSING) != 0;
    frame_end += outcome.frame_end;
    if (!pass) {
      for (int check = 0; check < 4; ++check) failed_check[size_t(check)] += (outcome.verdict >> (4 + check)) & 1u;
      low_gain += (outcome.verdict & EU_VERDICT_LOW_GAIN) != 0;
      no_sts_fp += (outcome.verdict & EU_VERDICT_NO_STS_FP) != 0;
      aliased += (outcome.verdict & EU_VERDICT_ALIASED) != 0;
      sfd_late += (outcome.verdict & EU_VERDICT_SFD_LATE) != 0;
    }
    const bool early = pass && outcome.pre_error <= -kAdvancedUnits;
    advanced += early;
    const bool broken = !outcome.faults.empty() || !outcome.healthy;
    faults += broken;
    if (link.form != Form::None) {
      const bool onto_copy = moved_onto_copy(outcome, link);
      moved += onto_copy;
      moved_flagged += onto_copy && !pass;
    }
    return !early && !broken;
  }
  int flagged() const { return not_passed; }
  double percent(int count, int of) const { return of ? 100.0 * count / of : 0.0; }
};

void print_tally(const std::string& name, const std::string& what, const Tally& tally) {
  std::printf("%s: %s: %d trials, %d not passed (%.1f%%), %d passed (%d with RX_TS a sample or more early), "
              "%d acquired without a verdict, %d not acquired, %d with a relay reason, %d STS_SHORT, "
              "%d SFD_MISSING, %d breaking a reporting rule, %d relay links lifted to 25 dB\n",
              name.c_str(), what.c_str(), tally.trials, tally.not_passed,
              tally.percent(tally.not_passed, tally.trials), tally.passed, tally.advanced, tally.no_verdict,
              tally.not_acquired, tally.relay_reason, tally.sts_short, tally.sfd_missing, tally.faults,
              tally.relay_raised);
  std::printf("%s: %s: not passed by reason: first-path difference %d, STS gain %d, early energy %d, power ratio %d, "
              "ALIASED %d, SFD_LATE %d, LOW_GAIN %d, NO_STS_FP %d, STS_SHORT %d, SFD_MISSING %d; overlay copy moved "
              "the first path in %d, %d of them flagged\n",
              name.c_str(), what.c_str(), tally.failed_check[0], tally.failed_check[1], tally.failed_check[2],
              tally.failed_check[3], tally.aliased, tally.sfd_late, tally.low_gain, tally.no_sts_fp, tally.sts_short,
              tally.sfd_missing, tally.moved, tally.moved_flagged);
  std::string bands;
  for (int band = 0; band < kTargetPnrBands; ++band) {
    char part[64];
    std::snprintf(part, sizeof part, "%s%s %d of %d", band ? ", " : "", target_pnr_band_name(band).c_str(),
                  tally.band_not_passed[size_t(band)], tally.band_trials[size_t(band)]);
    bands += part;
  }
  std::printf("%s: %s: not passed or without a verdict per truth peak-to-noise band: %s\n", name.c_str(),
              what.c_str(), bands.c_str());
  std::fflush(stdout);
}

// Percentiles and worst of a spread, in units
struct Spread {
  std::vector<double> values;
  double rms() const {
    double sum = 0;
    for (double v : values) sum += v * v;
    return values.empty() ? 0.0 : std::sqrt(sum / double(values.size()));
  }
  double percentile(double fraction) const {
    if (values.empty()) return 0.0;
    std::vector<double> magnitude;
    for (double v : values) magnitude.push_back(std::fabs(v));
    std::sort(magnitude.begin(), magnitude.end());
    return magnitude[std::min(magnitude.size() - 1, size_t(std::ceil(fraction * double(magnitude.size())) - 1))];
  }
  double worst() const {
    double worst = 0;
    for (double v : values)
      if (std::fabs(v) > std::fabs(worst)) worst = v;
    return worst;
  }
  double latest() const { return values.empty() ? 0.0 : *std::max_element(values.begin(), values.end()); }
};

void print_spread(const std::string& name, const std::string& what, const Spread& spread) {
  std::printf("%s: %s over %zu frames: RMS %.1f units (%.0f ps), 99th percentile %.1f units (%.0f ps), worst %+.1f "
              "units (%+.0f ps)\n",
              name.c_str(), what.c_str(), spread.values.size(), spread.rms(), spread.rms() * kPicoPerUnit,
              spread.percentile(0.99), spread.percentile(0.99) * kPicoPerUnit, spread.worst(),
              spread.worst() * kPicoPerUnit);
}

// One form at one layout. A relay form is flagged when its verdict does
// not pass, and benign frames count a false flag the same way. The rate
// decides the case only for the forms that hold a figure: the relay that
// replaces the preamble (99%), overlay frames whose first path moved onto the
// copy (99%) and benign frames (at most 1%). Every form fails on a pass with
// RX_TS advanced, an acquired frame with no verdict or a broken reporting
// rule.
bool case_target3(uint64_t seed, Form form, size_t layout_index, int first, int trials, bool short_run,
                  const std::string& name) {
  const Target3Layout& entry = target3_layouts()[layout_index];
  Tally tally;
  Spread sts_truth;
  Spread sts_rx;
  bool hard = true;
  for (int n = first; n < first + trials; ++n) {
    const Pair& pair = kTargetPairs[size_t(n) % kTargetPairs.size()];
    const uint64_t trial_seed =
        seed * 10000000 + uint64_t(form) * 1000000 + uint64_t(layout_index) * 100000 + uint64_t(n);
    Link link = form == Form::None ? benign_draw(trial_seed, pair, entry.layout)
                                   : target3_draw(trial_seed, n, pair, entry.layout, form);
    tally.relay_raised += set_target3_noise(link, trial_seed);

    // The phone's own oscillator, drawn apart so that the channel draws stay
    // those of the runs without it
    Random oscillator(trial_seed * 2654435761ULL + 41);
    link.phone_ppm = oscillator.uniform(-40.0, 40.0);
    link.carrier_hz = oscillator.uniform(3.5e9, 8.0e9);
    link.target_setting = true;

    const Outcome outcome = run_link(trial_seed, link, name);
    if (!tally.add(outcome, link)) {
      hard = false;
      std::fprintf(stderr, "%s: trial %d (seed %" PRIu64 "), (%d, %d) advance %.1f ns relay %+.1f ppm phone %+.1f ppm "
                           "at %.2f GHz: %s, %s\n",
                   name.c_str(), n, trial_seed, pair.code_len, 1 << pair.delta_log2, link.advance / kSamplesPerNs,
                   link.relay_ppm, link.phone_ppm, link.carrier_hz / 1e9,
                   !outcome.relay_done ? "acquired without a verdict"
                   : outcome.faults.empty() && outcome.healthy ? "passed with RX_TS advanced"
                                                               : "reporting rule broken",
                   draw_text(link).c_str());
    }
    if (!outcome.acquired)
      std::fprintf(stderr, "%s: trial %d (seed %" PRIu64 ") not acquired, %s\n", name.c_str(), n, trial_seed,
                   draw_text(link).c_str());
    else if (outcome.relay_done && miscounted(outcome, link))
      std::fprintf(stderr, "%s: trial %d (seed %" PRIu64 ") (%d, %d) %s, %s\n", name.c_str(), n, trial_seed,
                   pair.code_len, 1 << pair.delta_log2, form == Form::None ? "not passed" : "passed",
                   draw_text(link).c_str());
    if (form == Form::None && outcome.relay_done && (outcome.sts_fp & EU_PRE_FP_FOUND_MASK)) {
      sts_truth.values.push_back(outcome.sts_error);
      sts_rx.values.push_back(outcome.sts_error - outcome.pre_error);
    }
  }

  const std::string what = std::string(form_name(form)) + " at " + entry.name;
  print_tally(name, what, tally);
  if (short_run) return hard;

  bool met = true;
  switch (form) {
    case Form::Replace:
      met = tally.flagged() * 100 >= 99 * tally.trials;
      std::printf("%s: target 3 at %s: %d of %d relays that replace the preamble flagged (%.1f%%) against at least "
                  "99%%, %s\n",
                  name.c_str(), entry.name.c_str(), tally.flagged(), tally.trials,
                  tally.percent(tally.flagged(), tally.trials), met ? "met" : "missed");
      break;
    case Form::Overlay:
      met = tally.moved_flagged * 100 >= 99 * tally.moved;
      std::printf("%s: overlay at %s: %d of %d frames whose first path moved onto the copy flagged (%.1f%%) against "
                  "at least 99%%, %s; %d frames with an STS job kept the genuine first path\n",
                  name.c_str(), entry.name.c_str(), tally.moved_flagged, tally.moved,
                  tally.percent(tally.moved_flagged, tally.moved), met ? "met" : "missed",
                  tally.trials - tally.moved - tally.no_verdict - tally.not_acquired - tally.frame_end);
      break;
    case Form::None: {
      const int false_flags = tally.trials - tally.passed;
      met = false_flags * 100 <= tally.trials;
      std::printf("%s: benign at %s: %d of %d frames not passed (%.1f%%) against at most 1%%, %s\n", name.c_str(),
                  entry.name.c_str(), false_flags, tally.trials, tally.percent(false_flags, tally.trials),
                  met ? "met" : "missed");
      print_spread(name, "STS_TS against the truth", sts_truth);
      print_spread(name, "STS_TS against RX_TS", sts_rx);
      const double fp_diff = kRelaySettings[0].second;
      const double spread = std::max(sts_rx.percentile(0.99), sts_rx.latest());
      std::printf("%s: FP_DIFF %.0f units %s between the STS-to-preamble spread (99th percentile %.1f, latest %+.1f "
                  "units) and 3 ns (%.0f units)\n",
                  name.c_str(), fp_diff, fp_diff > spread && fp_diff < 3000.0 / kPicoPerUnit ? "sits" : "does not sit",
                  sts_rx.percentile(0.99), sts_rx.latest(), 3000.0 / kPicoPerUnit);
      break;
    }
    default:
      std::printf("%s: %s at %s: %d of %d not passed (%.1f%%), reported\n", name.c_str(), form_name(form),
                  entry.name.c_str(), tally.flagged(), tally.trials, tally.percent(tally.flagged(), tally.trials));
      break;
  }
  std::fflush(stdout);
  return hard && met;
}

// REVIEW CASES

// D1: the direct path 18 dB below a reflection at the shortest STS. The STS
// can't vouch for that path, so the frame passes or says STS_SHORT, and
// never names a relay.
bool case_d1(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, target3_layouts()[1].layout);
  link.echoes = {ChannelPath{6.5, std::polar(std::pow(10.0, 18.0 / 20.0), 1.3)}};
  link.amplitude = kMultipathAmplitude / strongest_gain(link);
  link.noise_sigma = 1.5;
  return expect_frame(run_link(seed, link, "d1_weak_direct_sts1k"), Verdict::PassOrStsShort, "d1_weak_direct_sts1k");
}

// D2: at (127, 4) with a 4,096-chip STS, a preamble copy 15 dB below the
// genuine path and 20 ns early, with random-polarity STS pulses at the same
// advance 30 dB above the copy
bool case_d2(uint64_t seed) {
  StsFormat layout;
  layout.segs = 1;
  layout.seg_kchips = 4;
  layout.gap0 = 256;
  Link link = single_path(seed, {127, 2}, layout);
  link.form = Form::Combined;
  link.advance = 20.0 * kSamplesPerNs;
  link.attack_gain = std::polar(std::pow(10.0, -15.0 / 20.0), 0.7);
  link.inject_gain = link.attack_gain * std::pow(10.0, 30.0 / 20.0);
  const Outcome outcome = run_link(seed, link, "d2_combined_127_4");
  bool good = expect_frame(outcome, Verdict::NotPass, "d2_combined_127_4");
  if (outcome.relay_done && verdict_pass(outcome.verdict) && outcome.pre_error <= -kAdvancedUnits) {
    std::fprintf(stderr, "d2_combined_127_4: passed with RX_TS %+.1f units\n", outcome.pre_error);
    good = false;
  }
  return good;
}

// D3: a relay that builds the preamble on an oscillator 15 ppm from the
// phone's, and a relay whose advance lies past the SFD search span. Both
// must end with a verdict that does not pass.
bool case_d3_oscillator(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, relay_layout());
  link.form = Form::Replace;
  link.advance = 10.0 * kSamplesPerNs;
  link.attack_gain = std::polar(1.41, 1.0);
  link.relay_ppm = 15.0;
  return expect_frame(run_link(seed, link, "d3_relay_15ppm"), Verdict::NotPass, "d3_relay_15ppm");
}

bool case_d3_far(uint64_t seed) {
  Link link = single_path(seed, {127, 2}, relay_layout());
  link.form = Form::Replace;
  link.advance = 300.0 * kSamplesPerNs;
  link.attack_gain = std::polar(1.41, 1.0);
  return expect_frame(run_link(seed, link, "d3_advance_300ns"), Verdict::NotPass, "d3_advance_300ns");
}

// D5: an overlay copy 10 dB below the strongest path and 5 dB above the
// direct path. If the preamble first path moved onto the copy, the frame must
// be flagged. Either way it must not pass with RX_TS advanced.
bool case_d5(uint64_t seed) {
  Link link = single_path(seed, {63, 1}, relay_layout());
  link.echoes = {ChannelPath{8.0, std::polar(std::pow(10.0, 15.0 / 20.0), 2.1)}};
  link.amplitude = kMultipathAmplitude / strongest_gain(link);
  link.noise_sigma = 1.5;
  link.form = Form::Overlay;
  link.advance = 10.0 * kSamplesPerNs;
  link.attack_gain = std::polar(std::pow(10.0, 5.0 / 20.0), 0.4);
  const Outcome outcome = run_link(seed, link, "d5_overlay_below_strongest");
  if (!outcome.relay_done || !outcome.faults.empty() || !outcome.healthy) {
    std::fprintf(stderr, "d5_overlay_below_strongest: %s\n",
                 outcome.relay_done ? "reporting rule broken" : outcome.why.c_str());
    return false;
  }
  const bool moved = moved_onto_copy(outcome, link);
  const bool pass = verdict_pass(outcome.verdict);
  std::printf("d5_overlay_below_strongest: first path %s, verdict %s\n",
              moved ? "moved onto the copy" : "stayed genuine",
              verdict_text(outcome.verdict).c_str());
  if (pass && outcome.pre_error <= -kAdvancedUnits) {
    std::fprintf(stderr, "d5_overlay_below_strongest: passed with RX_TS %+.1f units\n", outcome.pre_error);
    return false;
  }
  return !(moved && pass);
}

// D8: one 1,024-chip segment at spacing 8 has 128 pulses, so the STS peak
// stands at most 64 over the STS noise. With MIN_PNR at 65 no frame of the
// layout can be judged, and a clean single path must end with STS_SHORT and
// no gain or relay reason. At the reset MIN_PNR of 16 the layout is judged
// and the same path passes.
bool case_d8(uint64_t seed) {
  StsFormat layout;
  layout.segs = 1;
  layout.spacing8 = true;
  layout.seg_kchips = 1;
  layout.gap0 = 256;
  const std::string name = "d8_sts_short_128";
  Link link = single_path(seed, {63, 1}, layout);
  link.relay_writes = {{kRelayGain, 65}};
  const Outcome outcome = run_link(seed, link, name);
  bool good = outcome.relay_done && outcome.faults.empty() && outcome.healthy;
  if (!good) std::fprintf(stderr, "%s: %s\n", name.c_str(), outcome.relay_done ? "reporting rule broken" : outcome.why.c_str());
  std::string why;
  const uint32_t verdict = outcome.verdict;
  const uint32_t reasons = EU_VERDICT_FAILED_MASK | EU_VERDICT_EVALUATED_MASK | EU_VERDICT_LOW_GAIN |
                           EU_VERDICT_NO_STS_FP | EU_VERDICT_ALIASED | EU_VERDICT_SFD_LATE | EU_VERDICT_SFD_MISSING |
                           EU_VERDICT_PASS;
  if (outcome.relay_done && verdict_consistent(verdict, why)) {
    if (!(verdict & EU_VERDICT_STS_SHORT)) why = "no STS_SHORT at MIN_PNR 65";
    else if (verdict & reasons) why = "a pass, an evaluated check, a gain or a relay reason beside STS_SHORT at MIN_PNR 65";
  }
  if (!why.empty()) {
    std::fprintf(stderr, "%s: %s, verdict %s\n", name.c_str(), why.c_str(), verdict_text(verdict).c_str());
    good = false;
  }

  link.relay_writes.clear();
  good &= expect_benign(run_link(seed, link, name), name);
  return good;
}

// D1 with a long STS: a direct path 20 dB under a reflection 12 samples
// later, at 30 dB nominal peak-to-noise. The preamble threshold stands over
// the direct path and the STS confirms it, so the frame passes with
// PRE_LATE. The window is narrow: at 34 dB the preamble finds the direct
// path up to 22 dB down, and on seeds 1 to 4 the STS missed it once at 20 dB.
constexpr double kLateReflectionDb = 20.0;
constexpr double kLatePnrDb = 30.0;

bool case_late_preamble_fp(uint64_t seed) {
  const std::string name = "late_preamble_fp_reflection";
  Link link = single_path(seed, {63, 1}, relay_layout());
  link.echoes = {ChannelPath{12.0, std::polar(std::pow(10.0, kLateReflectionDb / 20.0), 2.4)}};
  link.amplitude = kMultipathAmplitude / strongest_gain(link);
  const TxFrameConfig config = frame_config(link.pair);
  const double pulses = double(link.pre_syms) *
                        double(std::count_if(config.code.begin(), config.code.end(), [](int v) { return v != 0; }));
  link.noise_sigma = kMultipathAmplitude * std::sqrt(pulses / (2.0 * std::pow(10.0, kLatePnrDb / 10.0)));
  const Outcome outcome = run_link(seed, link, name);
  bool good = expect_frame(outcome, Verdict::Pass, name);
  if (outcome.relay_done && !(outcome.verdict & EU_VERDICT_PRE_LATE)) {
    std::fprintf(stderr, "%s: verdict %s without PRE_LATE\n", name.c_str(), verdict_text(outcome.verdict).c_str());
    good = false;
  }
  if (outcome.relay_done && std::fabs(outcome.sts_error) > 2.0 * kStsBoundUnits) {
    std::fprintf(stderr, "%s: STS_TS %+.1f units from the direct path\n", name.c_str(), outcome.sts_error);
    good = false;
  }
  if (outcome.relay_done && outcome.pre_error < 64.0 * 8.0) {
    std::fprintf(stderr, "%s: RX_TS %+.1f units, not on the reflection\n", name.c_str(), outcome.pre_error);
    good = false;
  }
  return good;
}

const std::vector<Form> kTarget3Forms = {Form::Replace, Form::Overlay, Form::Combined, Form::Inject, Form::None};

std::string target3_name(Form form, size_t layout_index) {
  return std::string("target3_") + (form == Form::None ? "benign" : form_name(form)) + "_" +
         target3_layouts()[layout_index].name;
}

}  // namespace

void add_target3_cases(std::vector<Case>& cases, bool full) {
  if (full) {
    for (size_t layout = 0; layout < target3_layouts().size(); ++layout)
      for (Form form : kTarget3Forms) {
        const std::string name = target3_name(form, layout);
        cases.push_back({name, [=](uint64_t seed) {
                           return case_target3(seed, form, layout, target_first, target_trials, false, name);
                         }});
      }
    return;
  }
  cases.push_back({"d1_weak_direct_sts1k", case_d1});
  cases.push_back({"d2_combined_127_4", case_d2});
  cases.push_back({"d3_relay_15ppm", case_d3_oscillator});
  cases.push_back({"d3_advance_300ns", case_d3_far});
  cases.push_back({"d5_overlay_below_strongest", case_d5});
  cases.push_back({"d8_sts_short_128", case_d8});
  cases.push_back({"late_preamble_fp_reflection", case_late_preamble_fp});

  // The counting of target 3 on a few frames per form: one at the long
  // layout and three at the shortest, which costs a third as much. The
  // trials are picked so that every pair, the three advance classes and
  // both relay oscillator draws appear.
  const std::vector<std::vector<std::vector<int>>> short_trials = {
      {{8}, {7}, {15}, {4}, {3}},
      {{9, 20, 13}, {8, 26, 33}, {16, 0, 7}, {5, 1, 20}, {4, 13, 26}}};
  for (size_t layout = 0; layout < target3_layouts().size(); ++layout) {
    const std::string name = "target3_short_" + target3_layouts()[layout].name;
    const std::vector<std::vector<int>> trials = short_trials[layout];
    cases.push_back({name, [=](uint64_t seed) {
                       bool good = true;
                       for (size_t n = 0; n < kTarget3Forms.size(); ++n)
                         for (int trial : trials[n]) good &= case_target3(seed, kTarget3Forms[n], layout, trial, 1, true, name);
                       return good;
                     }});
  }
}

}  // namespace sts_top

#include "chain_fp.h"

#include "eu_model_fp_double.h"

namespace eu {

LinkFirstPath double_first_path(int size, const LinkFpConfig& config, const std::vector<int>& code, int delta_log2,
                                const std::vector<std::complex<double>>& taps) {
  FpJob job;
  job.src = CirSource::pre;
  job.size = size;
  job.cfg.thresh_mult = config.thresh_mult;
  job.cfg.bound = config.bound;
  job.cfg.tail_start = config.tail_start;
  job.cfg.tail_log2 = config.tail_log2;
  job.cfg.sidelobe_shift = config.sidelobe_shift;
  job.context.code = code;
  job.context.delta_log2 = delta_log2;
  const FpDoubleResult model = fp_double_model(job, taps);
  LinkFirstPath result;
  result.first_path = model.first_path;
  result.peak = model.peak_idx;
  result.crossing = model.crossing;
  result.found = model.found;
  return result;
}

}  // namespace eu

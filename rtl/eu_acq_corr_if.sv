// Acquisition control to its correlator: code, spacing and requantization in, correlator outputs back.
interface eu_acq_corr_if;
  import eu_pkg::*;

  // SETUP
  code_table_t code;
  code_len_t code_len;
  delta_log2_t delta_log2;
  logic [2:0] chip_shift;  // chips of this stream cycle
  logic [2:0] search_shift;  // base of the clamp levels
  logic out_enable;  // zero the outputs leaving next
  logic pair_track;  // the chips of the cycle before were tracked
  logic pair_detect;  // acq.detect of the cycle before
  logic window_restart;  // rise a cycle late, and reset
  logic common_enable;  // outputs leaving next are tracked

  // OUTPUTS
  corr_t [CHIP_LANES-1:0] y;  // stream cycle t in cycle t + 5
  logic [CHIP_LANES-1:0][1:0][2:0] over;  // rails clamped at s to s + 2, cycle t + 1
  logic pair_phase;  // pair phase of stream cycle t in cycle t + 1

  modport acq(
      output code, code_len, delta_log2, chip_shift, search_shift, out_enable, pair_track,
          pair_detect, window_restart, common_enable,
      input y, over, pair_phase
  );
  modport corr(
      input code, code_len, delta_log2, chip_shift, search_shift, out_enable, pair_track,
          pair_detect, window_restart, common_enable,
      output y, over, pair_phase
  );
endinterface

// Acquisition control to its correlator: code, spacing and requantization in, correlator outputs back.
interface eu_acq_corr_if;
  import eu_pkg::*;

  // SETUP
  code_table_t                            code;
  code_len_t                              code_len;
  delta_log2_t                            delta_log2;
  logic        [           2:0]           chip_shift;  // chips of this stream cycle
  logic        [           2:0]           search_shift;  // base of the clamp levels
  logic                                   out_enable;  // zero the outputs leaving next
  logic                                   pair_phase;  // chip 0 takes lane 3 of the cycle before
  logic                                   window_restart;  // rise a cycle late, and reset
  logic                                   common_enable;  // outputs leaving next are tracked

  // OUTPUTS
  corr_t       [CHIP_LANES-1:0]           y;  // stream cycle t in cycle t + 5
  logic        [CHIP_LANES-1:0][1:0][2:0] over;  // rails clamped at s to s + 2, cycle t + 1
  logic                                   slip_odd;  // odd slip count, stream cycle t in cycle t
  logic                                   first_skip;  // lane 0 valid with skip, cycle t

  modport acq(
      output code, code_len, delta_log2, chip_shift, search_shift, out_enable, pair_phase,
          window_restart, common_enable,
      input y, over, slip_odd, first_skip
  );
  modport corr(
      input code, code_len, delta_log2, chip_shift, search_shift, out_enable, pair_phase,
          window_restart, common_enable,
      output y, over, slip_odd, first_skip
  );
endinterface

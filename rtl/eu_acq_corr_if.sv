// Acquisition control to its correlator: code, spacing and requantization in, correlator outputs back.
interface eu_acq_corr_if;
  import eu_pkg::*;

  // SETUP
  code_table_t                  code;
  code_len_t                    code_len;
  delta_log2_t                  delta_log2;
  logic        [           2:0] chip_shift;
  logic                         out_enable;  // zero the outputs leaving next

  // OUTPUTS
  corr_t       [CHIP_LANES-1:0] y;  // stream cycle t in cycle t + 5

  modport acq(output code, code_len, delta_log2, chip_shift, out_enable, input y);
  modport corr(input code, code_len, delta_log2, chip_shift, out_enable, output y);
endinterface

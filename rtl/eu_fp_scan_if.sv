// First-path engine to its stream scan: job values, taps and scan results.
interface eu_fp_scan_if;
  import eu_pkg::*;

  // JOB VALUES
  logic                        clear;
  cir_len_t                    size;
  logic                        cyclic;
  cir_idx_t                    tail_start;
  logic     [             3:0] tail_log2;
  logic     [             1:0] lag_log2;
  logic                        copy_cancel;
  cir_idx_t                    window_start;
  logic     [             7:0] thresh_mult;
  logic                        side_on;
  logic     [  FP_LEVEL_W-1:0] pulses_level;
  logic     [             3:0] sidelobe_shift;

  // TAP STREAM
  logic                        in_valid;
  cir_idx_t                    in_idx;
  tap_t                        in_tap;
  logic                        in_last;

  // NEIGHBOURHOOD POWERS
  logic                        read_valid;
  tap_t                        read_tap;
  logic     [   FP_SLOT_W-1:0] read_slot;
  cir_idx_t                    read_idx;
  logic                        read_power_valid;
  power_t                      read_power;
  logic     [   FP_SLOT_W-1:0] read_power_slot;

  // SCAN RESULTS
  logic                        done;
  power_t                      noise;
  logic                        peak_valid;
  power_t                      peak_power;
  cir_idx_t                    peak_idx;
  logic     [ FP_MAP_TAPS-1:0] crossings;
  logic                        level_valid;
  logic     [FP_MAP_SEL_W-1:0] level_slot;
  logic     [  FP_LEVEL_W-1:0] level;
  logic     [  FP_LEVEL_W-1:0] thresh_level;

  modport fp(
      output clear, size, cyclic, tail_start, tail_log2, lag_log2, copy_cancel, window_start, thresh_mult,
      side_on, pulses_level, sidelobe_shift, in_valid, in_idx, in_tap, in_last, read_valid,
      read_tap, read_slot, read_idx,
      input read_power_valid, read_power, read_power_slot, done, noise, peak_valid, peak_power,
      peak_idx, crossings, level_valid, level_slot, level, thresh_level
  );
  modport scan(
      input clear, size, cyclic, tail_start, tail_log2, lag_log2, copy_cancel, window_start, thresh_mult,
      side_on, pulses_level, sidelobe_shift, in_valid, in_idx, in_tap, in_last, read_valid,
      read_tap, read_slot, read_idx,
      output read_power_valid, read_power, read_power_slot, done, noise, peak_valid, peak_power,
      peak_idx, crossings, level_valid, level_slot, level, thresh_level
  );
endinterface

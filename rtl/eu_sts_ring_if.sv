// STS correlator control to its tap rings: accumulate terms, ring phase and head reads.
interface eu_sts_ring_if;
  import eu_pkg::*;

  // ACCUMULATE
  logic                     spacing8;  // layout of the taps held
  logic                     clearing;  // one ring turn writes zero
  logic                     acc_valid;
  csample_t [    LANES-1:0] acc_sample;
  logic     [ STS_ROWS-1:0] row_valid;  // row k sees a pulse this period
  logic     [ STS_ROWS-1:0] row_pol;
  logic     [          1:0] ring_phase;  // phase held at the ring heads
  logic                     sat;

  // HEADS OF ONE ROW
  logic     [STS_ROW_W-1:0] head_row;
  sts_tap_t [    LANES-1:0] head_taps;

  modport corr(
      output spacing8, clearing, acc_valid, acc_sample, row_valid, row_pol, head_row,
      input ring_phase, sat, head_taps
  );
  modport ring(
      input spacing8, clearing, acc_valid, acc_sample, row_valid, row_pol, head_row,
      output ring_phase, sat, head_taps
  );
endinterface

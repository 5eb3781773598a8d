// STS correlator to the carrier and timing loop: reference-tap sums over blocks of pulses.
interface eu_sts_ref_if;
  import eu_pkg::*;

  logic  active;  // an STS segment is being correlated, low in gaps
  logic  valid;  // one block of pulses summed at the reference path's tap
  soft_t re;
  soft_t im;

  modport corr(output active, valid, re, im);
  modport loop(input active, valid, re, im);
endinterface

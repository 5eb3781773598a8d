// Control of the receive front by acquisition, the frame timer and the carrier loop.
interface eu_front_ctrl_if;
  import eu_pkg::*;

  // frame timer
  logic      restart;  // clear DC, AGC and NCO state at arm
  logic      agc_freeze;  // from detection to frame end

  // acquisition
  logic      coarse_load;
  nco_freq_t coarse_freq;

  // carrier and timing loop
  nco_freq_t fine_freq;
  drift_t    drift;

  modport front(input restart, agc_freeze, coarse_load, coarse_freq, fine_freq, drift);
  modport timer(output restart, agc_freeze);
  modport acq(output coarse_load, coarse_freq);
  modport loop(output fine_freq, drift);
endinterface

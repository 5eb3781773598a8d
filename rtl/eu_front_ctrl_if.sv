// Control of the receive front by acquisition, the frame timer and the carrier loop.
interface eu_front_ctrl_if;
  import eu_pkg::*;

  // frame timer
  logic      restart;  // clear DC, AGC, NCO and loop state at arm
  logic      agc_freeze;  // from detection to frame end

  // acquisition, taken by the carrier loop
  logic      coarse_load;
  nco_freq_t coarse_freq;

  // carrier and timing loop
  nco_freq_t fine_freq;  // loop integrator, NCO units
  nco_freq_t phase_step;  // one-cycle NCO phase correction, 2^-24 turn
  drift_t    drift;

  modport front(input restart, agc_freeze, fine_freq, phase_step, drift);
  modport timer(output restart, agc_freeze);
  modport acq(output coarse_load, coarse_freq);
  modport loop(input restart, coarse_load, coarse_freq, output fine_freq, phase_step, drift);
endinterface

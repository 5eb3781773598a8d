// Receive sample stream from the front, four lanes a cycle on the transmitter's sample grid.
interface eu_stream_if;
  import eu_pkg::*;

  logic                 valid;  // samples present this cycle
  csample_t [LANES-1:0] sample;
  logic     [LANES-1:0] lane_valid;  // lane holds a new sample
  logic     [LANES-1:0] skip;  // one grid sample was dropped just before this lane
  frac_t    [LANES-1:0] phase;  // interpolator phase of each lane

  modport src(output valid, sample, lane_valid, skip, phase);
  modport snk(input valid, sample, lane_valid, skip, phase);
endinterface

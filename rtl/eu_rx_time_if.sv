// Frame timer to timestamp unit: frame boundary after the SFD and receive activity.
interface eu_rx_time_if;
  import eu_pkg::*;

  logic  boundary;  // frame boundary B after the last SFD symbol is in this cycle
  lane_t boundary_lane;
  frac_t boundary_phase;  // interpolator phase at the boundary sample
  logic  rx_frame;  // a frame is being received, TX starts are refused
  logic  rx_abort;  // frame dropped, no timestamp

  modport timer(output boundary, boundary_lane, boundary_phase, rx_frame, rx_abort);
  modport tsr(input boundary, boundary_lane, boundary_phase, rx_frame, rx_abort);
endinterface

// Timestamp counter to the frame timer, and the frame boundary and receive activity back.
interface eu_rx_time_if;
  import eu_pkg::*;

  ts_t  counter;  // timestamp counter in this cycle
  logic boundary;  // frame boundary B after the last SFD symbol found
  ts_t  boundary_time;  // T(B), raw ADC time of the boundary sample
  logic rx_frame;  // a frame is being received, TX starts are refused
  logic rx_abort;  // frame dropped, no timestamp
  logic tx_start;  // a TX starts, a search still open closes

  modport timer(input counter, tx_start, output boundary, boundary_time, rx_frame, rx_abort);
  modport tsr(output counter, tx_start, input boundary, boundary_time, rx_frame, rx_abort);
  modport snk(input counter, boundary, boundary_time, rx_frame, rx_abort);
endinterface

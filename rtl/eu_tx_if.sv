// Timestamp unit to transmit sequencer: scheduled start and abort.
interface eu_tx_if;
  import eu_pkg::*;

  logic start;  // first chip leaves in this cycle
  logic start_lane;  // 1 delays the first chip into the second chip lane
  logic abort;
  logic busy;
  logic done;

  modport tsr(output start, start_lane, abort, input busy, done);
  modport seq(input start, start_lane, abort, output busy, done);
endinterface

// STS generator to one user (transmit sequencer or STS correlator): pulse polarities in order.
interface eu_sts_if;
  import eu_pkg::*;

  logic start;  // load the counter block and begin this frame's keystream
  logic stop;  // frame over or aborted, buffered bits are discarded
  logic valid;  // pol holds the next pulse's polarity
  logic ready;  // the user takes pol this cycle
  logic pol;  // 1 positive pulse, 0 negative

  modport gen(input start, stop, ready, output valid, pol);
  modport user(output start, stop, ready, input valid, pol);
endinterface

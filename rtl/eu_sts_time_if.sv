// Frame timer to STS correlator: STS start, window lead and window positions per lane.
interface eu_sts_time_if;
  import eu_pkg::*;

  // FRAME
  logic                         start;  // STS timing begins, cfg and lead hold until the next start
  logic                         stop;  // frame ended before its last window position
  sts_cfg_t                     cfg;
  logic     [STS_TAP_IDX_W-1:0] lead;  // w, window start to the reference path in samples

  // WINDOW POSITIONS, one cycle after the frame timebase
  logic     [        LANES-1:0] lane_valid;  // the lane sample is a window position
  logic     [        LANES-1:0] skip;  // a passed-over window position comes before the lane
  logic                         last;  // the last window position has passed

  modport timer(output start, stop, cfg, lead, lane_valid, skip, last);
  modport corr(input start, stop, cfg, lead, lane_valid, skip, last);
endinterface

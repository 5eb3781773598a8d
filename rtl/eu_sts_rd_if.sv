// Reads of the STS taps by address, for the relay checker and the APB tap window.
interface eu_sts_rd_if;
  import eu_pkg::*;

  logic                         req;  // held until ack
  logic     [STS_TAP_IDX_W-1:0] addr;
  logic                         ack;
  logic                         err;  // the correlator owns the taps, data is zero
  sts_tap_t                     data;

  modport user(output req, addr, input ack, err, data);
  modport corr(input req, addr, output ack, err, data);
endinterface

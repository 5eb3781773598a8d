// APB reads of the preamble tap RAM.
interface eu_tap_rd_if;
  import eu_pkg::*;

  logic     req;  // held until ack
  cir_idx_t addr;
  logic     ack;
  logic     err;  // the correlator owns the RAM, data is zero
  tap_t     data;

  modport regs(output req, addr, input ack, err, data);
  modport pcir(input req, addr, output ack, err, data);
endinterface

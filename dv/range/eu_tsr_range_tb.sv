// Flat-port wrapper of the ranging sequencer for its unit testbench.
module eu_tsr_range_tb
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQUEST
    input  logic          req_valid,
    output logic          req_ready,
    input  logic          req_ds,
    input  logic          req_ss,
    input  ts_t           ra,
    input  ts_t           rb,
    input  ts_t           da,
    input  ts_t           db,
    input  ts_t           r,
    input  ts_t           d,
    input  clock_offset_t clock_offset,

    // RESPONSE
    output logic resp_valid,
    input  logic resp_ready,
    output logic ds_valid,
    output logic ds_zero,
    output logic ds_overflow,
    output tof_t ds_tof,
    output logic ss_valid,
    output logic ss_overflow,
    output tof_t ss_tof
);

  eu_range_if rng ();

  assign rng.req_valid    = req_valid;
  assign rng.req_ds       = req_ds;
  assign rng.req_ss       = req_ss;
  assign rng.ra           = ra;
  assign rng.rb           = rb;
  assign rng.da           = da;
  assign rng.db           = db;
  assign rng.r            = r;
  assign rng.d            = d;
  assign rng.clock_offset = clock_offset;
  assign rng.resp_ready   = resp_ready;
  assign req_ready        = rng.req_ready;
  assign resp_valid       = rng.resp_valid;
  assign ds_valid         = rng.ds_valid;
  assign ds_zero          = rng.ds_zero;
  assign ds_overflow      = rng.ds_overflow;
  assign ds_tof           = rng.ds_tof;
  assign ss_valid         = rng.ss_valid;
  assign ss_overflow      = rng.ss_overflow;
  assign ss_tof           = rng.ss_tof;

  eu_tsr_range u_range (
      .clk  (clk),
      .rst_n(rst_n),
      .rng  (rng.range)
  );

endmodule

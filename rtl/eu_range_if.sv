// Ranging request from the round controller and the ToF answer.
interface eu_range_if;
  import eu_pkg::*;

  // REQUEST
  logic          req_valid;
  logic          req_ready;
  logic          req_ds;  // compute the DS-TWR ToF
  logic          req_ss;  // compute the single-sided ToF
  ts_t           ra;  // intervals, each a 40-bit difference of timestamps
  ts_t           rb;
  ts_t           da;
  ts_t           db;
  ts_t           r;
  ts_t           d;
  clock_offset_t clock_offset;

  // RESPONSE
  logic          resp_valid;
  logic          resp_ready;
  logic          ds_valid;
  logic          ds_zero;  // DS-TWR denominator is zero
  logic          ds_overflow;
  tof_t          ds_tof;
  logic          ss_valid;
  logic          ss_overflow;
  tof_t          ss_tof;

  modport user(
      output req_valid, req_ds, req_ss, ra, rb, da, db, r, d, clock_offset, resp_ready,
      input req_ready, resp_valid, ds_valid, ds_zero, ds_overflow, ds_tof, ss_valid, ss_overflow,
      ss_tof
  );
  modport range(
      input req_valid, req_ds, req_ss, ra, rb, da, db, r, d, clock_offset, resp_ready,
      output req_ready, resp_valid, ds_valid, ds_zero, ds_overflow, ds_tof, ss_valid, ss_overflow,
      ss_tof
  );
endinterface

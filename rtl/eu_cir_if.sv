// CIR source to first-path engine: job, tap stream and neighbourhood reads.
interface eu_cir_if;
  import eu_pkg::*;

  // JOB
  logic     job_valid;
  logic     job_ready;
  fp_job_t  job;
  logic     job_done;  // result out, the source may release its taps

  // TAP STREAM
  logic     tap_valid;
  logic     tap_ready;
  cir_idx_t tap_idx;
  tap_t     tap;
  logic     tap_last;

  // NEIGHBOURHOOD READS
  logic     rd_valid;
  logic     rd_ready;
  cir_idx_t rd_addr;
  logic     rd_data_valid;  // one per accepted read, in order
  tap_t     rd_data;

  modport src(
      output job_valid, job, tap_valid, tap_idx, tap, tap_last, rd_ready, rd_data_valid, rd_data,
      input job_ready, job_done, tap_ready, rd_valid, rd_addr
  );
  modport fp(
      input job_valid, job, tap_valid, tap_idx, tap, tap_last, rd_ready, rd_data_valid, rd_data,
      output job_ready, job_done, tap_ready, rd_valid, rd_addr
  );
endinterface

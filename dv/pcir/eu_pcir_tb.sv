// Flat-port wrapper of the preamble CIR for its unit testbench.
module eu_pcir_tb
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FRAME TIMEBASE
    input logic                            tb_valid,
    input logic     [  LANES*SAMPLE_W-1:0] sample_i,
    input logic     [  LANES*SAMPLE_W-1:0] sample_q,
    input logic     [           LANES-1:0] lane_valid,
    input logic     [LANES*SYM_ADDR_W-1:0] addr,
    input logic     [           LANES-1:0] sym_start,
    input sym_cnt_t                        sym_count,
    input logic                            detect,
    input logic     [                 2:0] state,
    input logic                            dec_valid,
    input sym_cnt_t                        dec_sym,
    input trit_t                           dec,
    input logic                            dec_last,

    // CONFIGURATION
    input code_len_t                    code_len,
    input delta_log2_t                  delta_log2,
    input logic        [ SFD_LEN_W-1:0] sfd_len,
    input logic        [PRE_SYMS_W-1:0] pre_syms,
    input sym_len_t                     sym_samples,
    input logic        [           7:0] settle_syms,
    input logic        [           7:0] fp_thresh_mult,
    input logic        [           3:0] fp_sidelobe_shift,
    input cir_idx_t                     fp_bound,
    input cir_idx_t                     fp_tail_start,
    input logic        [           3:0] fp_tail_log2,
    input code_table_t                  code,

    // STATUS
    output logic cir_busy,
    output logic cir_done,
    output logic acc_sat,
    output logic tap_sat,

    // FIRST-PATH SIDE
    output logic                    job_valid,
    input  logic                    job_ready,
    output logic                    job_src,
    output cir_len_t                job_size,
    output logic        [      7:0] job_thresh_mult,
    output logic        [      3:0] job_sidelobe_shift,
    output cir_idx_t                job_bound,
    output cir_idx_t                job_tail_start,
    output logic        [      3:0] job_tail_log2,
    input  logic                    job_done,
    output logic                    tap_valid,
    input  logic                    tap_ready,
    output cir_idx_t                tap_idx,
    output logic signed [TAP_W-1:0] tap_i,
    output logic signed [TAP_W-1:0] tap_q,
    output logic                    tap_last,
    input  logic                    rd_valid,
    output logic                    rd_ready,
    input  cir_idx_t                rd_addr,
    output logic                    rd_data_valid,
    output logic signed [TAP_W-1:0] rd_data_i,
    output logic signed [TAP_W-1:0] rd_data_q,

    // APB TAP READS
    input  logic                    tap_rd_req,
    input  cir_idx_t                tap_rd_addr,
    output logic                    tap_rd_ack,
    output logic                    tap_rd_err,
    output logic signed [TAP_W-1:0] tap_rd_data_i,
    output logic signed [TAP_W-1:0] tap_rd_data_q,

    // RELAY FACTS
    output logic [$clog2(ACC_SYMS_MAX+1)-1:0] relay_acc_syms
);

  eu_frame_if frame ();
  eu_csr_if csr ();
  eu_cir_if cir ();
  eu_tap_rd_if tap_rd ();

  // TIMEBASE AND DECISIONS
  always_comb begin
    frame.valid = tb_valid;
    for (int lane = 0; lane < LANES; lane++) begin
      frame.sample[lane].i = sample_i[lane*SAMPLE_W+:SAMPLE_W];
      frame.sample[lane].q = sample_q[lane*SAMPLE_W+:SAMPLE_W];
      frame.addr[lane] = addr[lane*SYM_ADDR_W+:SYM_ADDR_W];
    end
  end

  assign frame.lane_valid = lane_valid;
  assign frame.sym_start = sym_start;
  assign frame.sym_count = sym_count;
  assign frame.detect = detect;
  assign frame.state = rx_state_e'(state);
  assign frame.dec_valid = dec_valid;
  assign frame.dec_sym = dec_sym;
  assign frame.dec = dec;
  assign frame.dec_last = dec_last;

  // CONFIGURATION
  assign csr.frame_cfg = '{
          code_len: code_len,
          delta_log2: delta_log2,
          sfd_len: sfd_len,
          pre_syms: pre_syms,
          sym_samples: sym_samples
      };
  assign csr.pcir_cfg = '{settle_syms: settle_syms};
  assign csr.fp_pre_cfg = '{
          thresh_mult: fp_thresh_mult,
          sidelobe_shift: fp_sidelobe_shift,
          floor_margin: 4'd0,
          bound: fp_bound,
          tail_start: fp_tail_start,
          tail_log2: fp_tail_log2
      };
  assign csr.code = code;

  assign cir_busy = csr.cir_busy;
  assign cir_done = csr.cir_done;
  assign acc_sat = csr.acc_sat;
  assign tap_sat = csr.tap_sat;

  // FIRST-PATH SIDE
  assign job_valid = cir.job_valid;
  assign cir.job_ready = job_ready;
  assign job_src = cir.job.src;
  assign job_size = cir.job.size;
  assign job_thresh_mult = cir.job.cfg.thresh_mult;
  assign job_sidelobe_shift = cir.job.cfg.sidelobe_shift;
  assign job_bound = cir.job.cfg.bound;
  assign job_tail_start = cir.job.cfg.tail_start;
  assign job_tail_log2 = cir.job.cfg.tail_log2;
  assign cir.job_done = job_done;
  assign tap_valid = cir.tap_valid;
  assign cir.tap_ready = tap_ready;
  assign tap_idx = cir.tap_idx;
  assign tap_i = cir.tap.i;
  assign tap_q = cir.tap.q;
  assign tap_last = cir.tap_last;
  assign cir.rd_valid = rd_valid;
  assign rd_ready = cir.rd_ready;
  assign cir.rd_addr = rd_addr;
  assign rd_data_valid = cir.rd_data_valid;
  assign rd_data_i = cir.rd_data.i;
  assign rd_data_q = cir.rd_data.q;

  // APB TAP READS
  assign tap_rd.req = tap_rd_req;
  assign tap_rd.addr = tap_rd_addr;
  assign tap_rd_ack = tap_rd.ack;
  assign tap_rd_err = tap_rd.err;
  assign tap_rd_data_i = tap_rd.data.i;
  assign tap_rd_data_q = tap_rd.data.q;

  eu_relay_if relay ();

  assign relay_acc_syms = relay.acc_syms;

  eu_pcir dut (
      .clk   (clk),
      .rst_n (rst_n),
      .frame (frame.snk),
      .csr   (csr.pcir),
      .cir   (cir.src),
      .tap_rd(tap_rd.pcir),
      .relay (relay.pcir)
  );

endmodule

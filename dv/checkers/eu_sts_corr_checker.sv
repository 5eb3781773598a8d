// Sample FIFO, polarity, tap stream, read and busy properties of the STS correlator.
module eu_sts_corr_checker
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TIMING AND CONTROL
    input logic     start,
    input logic     stop,
    input logic     last,
    input sts_cfg_t cfg,
    input logic     owned,
    input logic     abort,
    input logic     acc_done,

    // SAMPLE FIFO
    input logic                 fifo_room,
    input logic                 fifo_pop,
    input logic                 fifo_empty,
    input logic                 fifo_clear,
    input logic                 quad_valid,
    input csample_t [LANES-1:0] quad,
    input logic                 pair_valid,
    input csample_t [LANES-1:0] pair,
    input csample_t [LANES-1:0] pop_quad,

    // POLARITIES
    input logic                    gen_start,
    input logic                    gen_stop,
    input logic                    gen_valid,
    input logic                    gen_ready,
    input logic [STS_PULSES_W-1:0] pulses,

    // JOB AND TAP STREAM
    input logic     job_valid,
    input logic     job_ready,
    input fp_job_t  job,
    input logic     job_done,
    input logic     tap_valid,
    input logic     tap_ready,
    input cir_idx_t tap_idx,
    input logic     tap_last,
    input logic     rd_valid,
    input logic     rd_ready,
    input logic     rd_data_valid,

    // TAP READS
    input logic [1:0] read_req,
    input logic [1:0] read_take,
    input logic [1:0] read_ack,
    input logic [1:0] read_err,

    // STATUS
    input logic sts_busy,
    input logic sts_sat,
    input logic sts_done
);

  localparam int unsigned RUNS_MAX = 3;
  localparam int unsigned RUN_W = 3;

  // PULSE COUNT OF THE FRAME
  logic [STS_PULSES_W+1:0] frame_pulses;

  assign frame_pulses = (STS_PULSES_W + 2)'(cfg.segs) * (STS_PULSES_W + 2)'(cfg.seg_kchips) *
      (cfg.spacing8 ? (STS_PULSES_W + 2)'(128) : (STS_PULSES_W + 2)'(256));

  // RESET EDGE
  logic was_reset;  // the last edge was in reset, so a past value is the state before it

  always_ff @(posedge clk) was_reset <= !rst_n;

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_room);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty && owned);

  // Quads leave in write order, each once, and the two quads of a cycle are
  // taken together or dropped together.
  localparam int unsigned FIFO_DEPTH = 256;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);

  typedef logic [LANES*2*SAMPLE_W-1:0] quad_word_t;

  quad_word_t                  fifo_words     [FIFO_DEPTH];
  logic       [FIFO_PTR_W-1:0] fifo_head;
  logic       [FIFO_PTR_W-1:0] fifo_tail;
  logic       [  FIFO_PTR_W:0] fifo_count;
  logic       [  FIFO_PTR_W:0] fifo_writes;
  logic                        fifo_fits;
  quad_word_t                  fifo_head_word;

  assign fifo_writes = (FIFO_PTR_W + 1)'(quad_valid) + (FIFO_PTR_W + 1)'(pair_valid);
  assign fifo_fits = int'(fifo_count) + int'(fifo_writes) - int'(fifo_pop) <= FIFO_DEPTH;
  assign fifo_head_word = fifo_words[fifo_head];

  always_ff @(posedge clk) begin
    if (!rst_n || fifo_clear) begin
      fifo_head  <= '0;
      fifo_tail  <= '0;
      fifo_count <= '0;
    end else begin
      if (fifo_pop) fifo_head <= fifo_head + 1'b1;
      if (fifo_fits) begin
        if (quad_valid) fifo_words[fifo_tail] <= quad;
        if (pair_valid) fifo_words[fifo_tail+1'b1] <= pair;
        fifo_tail <= fifo_tail + FIFO_PTR_W'(fifo_writes);
      end
      fifo_count <= fifo_count - (FIFO_PTR_W + 1)'(fifo_pop) + (fifo_fits ? fifo_writes : '0);
    end
  end

  a_fifo_pair_after_quad :
  assert property (@(posedge clk) disable iff (!rst_n) pair_valid |-> quad_valid);

  a_fifo_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_empty == (fifo_count == '0));

  a_fifo_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_room == fifo_fits);

  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_pop && !fifo_clear |=> pop_quad == $past(
      fifo_head_word
  ));

  a_pol_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gen_ready |-> gen_valid && owned);

  a_one_pop_per_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_done |-> (STS_PULSES_W + 2)'(pulses) == frame_pulses);

  a_pops_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      owned |-> (STS_PULSES_W + 2)'(pulses) <= frame_pulses);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) gen_start |-> $past(!sts_busy));

  a_stop_once :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) gen_stop |-> $past(
      owned
  ) && !owned);

  a_stream_not_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) !(owned && (last || stop)) || !acc_done);

  // JOB
  a_job_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  a_job_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job.src == CIR_STS &&
      job.size == (cfg.spacing8 ? cir_len_t'(STS_TAPS_MAX) : cir_len_t'(STS_TAPS_MAX / 2)));

  a_done_with_job :
  assert property (@(posedge clk) disable iff (!rst_n) sts_done |-> job_valid && sts_busy);

  // TAP STREAM
  logic                 streaming;
  cir_len_t             sent;
  logic     [RUN_W-1:0] runs;
  cir_idx_t             previous;
  logic                 left_tail;

  function automatic logic in_tail(fp_job_t value, cir_idx_t idx);
    int size;
    int length;
    int start_at;
    size     = int'(value.size);
    length   = 1 << int'(value.cfg.tail_log2);
    length   = (length > size) ? size : length;
    start_at = (int'(value.cfg.tail_start) >= size) ? 0 : int'(value.cfg.tail_start);
    return ((int'(idx) - start_at + size) % size) < length;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming <= 1'b0;
      sent      <= '0;
      runs      <= '0;
      left_tail <= 1'b0;
    end else if (job_valid && job_ready) begin
      streaming <= 1'b1;
      sent      <= '0;
      runs      <= '0;
      left_tail <= 1'b0;
    end else if (tap_valid && tap_ready) begin
      sent     <= sent + cir_len_t'(1);
      previous <= tap_idx;
      if (sent == '0 || tap_idx != cir_idx_t'((int'(previous) + 1) % int'(job.size))) begin
        runs <= runs + RUN_W'(1);
      end
      if (!in_tail(job, tap_idx)) begin
        left_tail <= 1'b1;
      end
      if (tap_last) begin
        streaming <= 1'b0;
      end
    end
  end

  a_tap_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid |-> tap_ready && streaming);

  a_tap_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid |-> cir_len_t'(tap_idx) < job.size);

  a_tap_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid |-> tap_last == (sent + cir_len_t'(1) == job.size));

  a_tail_first :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && left_tail |-> !in_tail(
      job, tap_idx
  ));

  a_three_runs :
  assert property (@(posedge clk) disable iff (!rst_n) runs <= RUN_W'(RUNS_MAX));

  // NEIGHBOURHOOD READS
  logic [2:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 3'(rd_valid && rd_ready) - 3'(rd_data_valid);
    end
  end

  a_nbr_data_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> outstanding != '0);

  // TAP READS
  for (genvar r = 0; r < 2; r++) begin : g_read
    a_answer_with_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_ack[r] || read_err[r]) |-> read_req[r] && !(read_ack[r] && read_err[r]));

    a_one_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
        (read_ack[r] || read_err[r]) |=> !read_ack[r] && !read_err[r]);

    a_err_while_owned :
    assert property (@(posedge clk) disable iff (!rst_n || was_reset) read_err[r] |-> $past(owned));

    logic taken_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken_q <= 1'b0;
      end else if (read_take[r]) begin
        taken_q <= 1'b1;
      end else if (read_ack[r]) begin
        taken_q <= 1'b0;
      end
    end

    a_ack_after_take :
    assert property (@(posedge clk) disable iff (!rst_n) read_ack[r] |-> taken_q);

    a_take_when_free :
    assert property (@(posedge clk) disable iff (!rst_n) read_take[r] |-> !owned);
  end

  // BUSY
  a_busy_with_owned :
  assert property (@(posedge clk) disable iff (!rst_n) owned |-> sts_busy);

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $fell(
      sts_busy
  ) |-> $past(
      job_done
  ) || $past(
      abort
  ));

  a_sat_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) sts_sat |-> $past(owned));

  a_job_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !owned);

  // COVER POINTS
  c_sts_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) sts_sat);
  c_sts_abort :
  cover property (@(posedge clk) disable iff (!rst_n) abort && owned);

endmodule

bind eu_sts_corr eu_sts_corr_checker u_eu_sts_corr_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (sts_time.start),
    .stop         (sts_time.stop),
    .last         (sts_time.last),
    .cfg          (sts_time.cfg),
    .owned        (state_q == CORR_RUN),
    .abort        (abort),
    .acc_done     (acc_done),
    .fifo_room    (u_fifo.room),
    .fifo_pop     (pop),
    .fifo_empty   (fifo_empty),
    .fifo_clear   (clear),
    .quad_valid   (quad_valid),
    .quad         (quad),
    .pair_valid   (pair_valid),
    .pair         (pair),
    .pop_quad     (pop_quad),
    .gen_start    (sts.start),
    .gen_stop     (sts.stop),
    .gen_valid    (sts.valid),
    .gen_ready    (sts.ready),
    .pulses       (pulses),
    .job_valid    (cir.job_valid),
    .job_ready    (cir.job_ready),
    .job          (cir.job),
    .job_done     (cir.job_done),
    .tap_valid    (cir.tap_valid),
    .tap_ready    (cir.tap_ready),
    .tap_idx      (cir.tap_idx),
    .tap_last     (cir.tap_last),
    .rd_valid     (cir.rd_valid),
    .rd_ready     (cir.rd_ready),
    .rd_data_valid(cir.rd_data_valid),
    .read_req     ({relay_rd.req, apb_rd.req}),
    .read_take    ({u_rd.relay_take, u_rd.apb_take}),
    .read_ack     ({relay_rd.ack, apb_rd.ack}),
    .read_err     ({relay_rd.err, apb_rd.err}),
    .sts_busy     (csr.sts_busy),
    .sts_sat      (csr.sts_sat),
    .sts_done     (relay.sts_done)
);

// Verdict, busy and tap read properties of the relay checker.
module eu_relay_checker
  import eu_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               sts_done,
    input logic                               frame_end,
    input logic                               end_verdict,
    input logic                               busy,
    input logic                               done,
    input logic                               verdict_ready,
    input relay_verdict_t                     verdict,
    input apb_data_t                          verdict_word,
    input logic                               rd_req,
    input logic           [STS_TAP_IDX_W-1:0] rd_addr,
    input logic                               rd_ack,
    input logic                               rd_err,
    input logic                               wide_window,
    input logic                               sfd_hit,
    input logic                               gap_over,
    input logic                               vouched,
    input logic                               gain_short,
    input logic                               sts_result,     // the STS result of a waiting job
    input logic                               counting,       // the code weight is counted
    input logic                               scan_reading,   // a read presented or an outside tap
    input logic                               instant_step,   // an instant tap read or passed over
    input logic                               pass_read,      // a tap of the passes answered
    input logic           [              3:0] space_count,
    input logic           [  STS_TAP_IDX_W:0] window_last
);

  // RESET EDGE
  logic was_reset;  // the last edge was in reset, so a past value is the state before it

  always_ff @(posedge clk) was_reset <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // VERDICT
  a_alias_never_passes :
  assert property (verdict_ready |-> !(verdict.pass && verdict.aliased));
  a_pass_needs_all :
  assert property (verdict_ready && verdict.pass |-> &verdict.evaluated && !(|verdict.failed));
  a_pass_when_clean :
  assert property (verdict_ready && &verdict.evaluated && !(|verdict.failed) && !verdict.aliased
      && !verdict.sfd_late |-> verdict.pass);
  a_sfd_late_never_passes :
  assert property (verdict_ready |-> !(verdict.pass && verdict.sfd_late));
  a_sfd_late_needs_offset :
  assert property (verdict_ready && verdict.sfd_late |-> sfd_hit);
  a_failed_only_evaluated :
  assert property (verdict_ready |-> (verdict.failed & ~verdict.evaluated) == '0);
  a_no_path_no_checks :
  assert property (verdict_ready && verdict.no_sts_fp
      |-> verdict.evaluated == '0 && !verdict.low_gain && !verdict.aliased);
  a_low_gain_no_checks :
  assert property (verdict_ready && verdict.low_gain |-> verdict.evaluated == '0);
  a_short_leaves_path_checks :
  assert property (verdict_ready && verdict.sts_short
      |-> !verdict.evaluated[CHECK_FP_DIFF] && !verdict.evaluated[CHECK_POWER] && !verdict.pass);
  relay_verdict_t verdict_rest;  // the verdict without SFD_MISSING

  always_comb begin
    verdict_rest = verdict;
    verdict_rest.sfd_missing = 1'b0;
  end

  a_sfd_missing_alone :
  assert property (verdict_ready && verdict.sfd_missing |-> verdict_rest == '0);
  a_pre_late_not_ahead :
  assert property (verdict_ready && verdict.pre_late |-> !verdict.failed[CHECK_FP_DIFF]);
  a_fp_diff_needs_gap :
  assert property (verdict_ready && verdict.failed[CHECK_FP_DIFF] |-> gap_over && !vouched);
  a_vouched_not_short :
  assert property (verdict_ready && vouched && !gain_short |-> !verdict.sts_short);
  a_gain_short_alone :
  assert property (verdict_ready && !end_verdict && gain_short
      |-> verdict.sts_short && verdict.evaluated == '0 && !verdict.low_gain);
  a_word_with_done :
  assert property (disable iff (!rst_n || was_reset) done |-> verdict_word == APB_DATA_W'($past(
      verdict
  )));

  // BUSY AND DONE
  // Frame ends are counted up at frame_end and down at every relay_done
  // whose verdict came from one.
  logic       end_done;
  logic [1:0] ends_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_done  <= 1'b0;
      ends_open <= '0;
    end else begin
      end_done  <= verdict_ready && end_verdict;
      ends_open <= ends_open + 2'(frame_end) - 2'(done && end_done);
    end
  end

  a_busy_starts_with_work :
  assert property (disable iff (!rst_n || was_reset) $rose(
      busy
  ) |-> $past(
      sts_done
  ) || frame_end || ends_open != '0);
  a_sts_done_starts_busy :
  assert property (sts_done && !busy && !frame_end && ends_open == '0 |=> busy);
  a_frame_end_busy :
  assert property (frame_end |-> busy);
  a_done_ends_busy :
  assert property (disable iff (!rst_n || was_reset) done |-> $past(busy) && (!busy || frame_end));
  a_done_single :
  assert property (done |=> !done);
  a_busy_ends_with_done :
  assert property (disable iff (!rst_n || was_reset) $fell(busy) |-> done);
  a_one_end_held :
  assert property (ends_open != 2'd3);
  a_end_gets_verdict :
  assert property (disable iff (!rst_n || was_reset) !busy && !done && !$past(
      frame_end
  ) |-> ends_open == '0);
  a_end_verdict_word :
  assert property (verdict_ready && end_verdict |-> verdict.evaluated == '0 && !verdict.pass
      && (verdict.sfd_missing != verdict.no_sts_fp));

  // JOB LENGTH
  // From the STS result, relay_done comes within 146 cycles or within 43
  // cycles plus one per outside instant tap and per cycle a read is
  // presented, whichever is later. Cycles in which the code weight is still
  // counted don't count, because the STS first-path job outlasts it.
  localparam int unsigned JOB_W = 16;
  localparam int unsigned JOB_FIXED = 146;
  localparam int unsigned JOB_AFTER_READS = 43;

  logic             job_open;
  logic [JOB_W-1:0] job_cycles;
  logic [JOB_W-1:0] read_cycles;
  logic [JOB_W-1:0] instant_steps;
  logic [JOB_W-1:0] pass_reads;
  logic [JOB_W-1:0] job_bound;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open      <= 1'b0;
      job_cycles    <= '0;
      read_cycles   <= '0;
      instant_steps <= '0;
      pass_reads    <= '0;
    end else if (sts_result) begin
      job_open      <= 1'b1;
      job_cycles    <= '0;
      read_cycles   <= '0;
      instant_steps <= '0;
      pass_reads    <= '0;
    end else if (job_open) begin
      job_cycles    <= job_cycles + JOB_W'(!counting);
      read_cycles   <= read_cycles + JOB_W'(scan_reading);
      instant_steps <= instant_steps + JOB_W'(instant_step);
      pass_reads    <= pass_reads + JOB_W'(pass_read);
      if (done) job_open <= 1'b0;
    end
  end

  assign job_bound = (read_cycles + JOB_W'(JOB_AFTER_READS) > JOB_W'(JOB_FIXED))
      ? read_cycles + JOB_W'(JOB_AFTER_READS) : JOB_W'(JOB_FIXED);

  a_job_bound :
  assert property (done && job_open |-> job_cycles < job_bound);
  a_job_instant_reads :
  assert property (done && job_open |-> instant_steps <= JOB_W'(1) + (JOB_W'(space_count) << 1));
  a_job_pass_reads :
  assert property (done && job_open |-> pass_reads <= JOB_W'(window_last));

  // TAP READS
  a_read_held :
  assert property (rd_req && !rd_ack && !rd_err |=> rd_req && $stable(rd_addr));
  a_read_only_busy :
  assert property (rd_req |-> busy);
  a_read_in_window :
  assert property (rd_req |-> wide_window || rd_addr < STS_TAP_IDX_W'(STS_TAPS_MAX / 2));

  // COVER POINTS
  c_verdict_pass :
  cover property (verdict_ready && verdict.pass);
  c_fail_fp_diff :
  cover property (verdict_ready && verdict.failed[CHECK_FP_DIFF]);
  c_fail_peak :
  cover property (verdict_ready && verdict.failed[CHECK_GAIN]);
  c_fail_early :
  cover property (verdict_ready && verdict.failed[CHECK_EARLY]);
  c_fail_power :
  cover property (verdict_ready && verdict.failed[CHECK_POWER]);
  c_no_sts_fp :
  cover property (verdict_ready && verdict.no_sts_fp);
  c_low_gain :
  cover property (verdict_ready && verdict.low_gain);
  c_aliased :
  cover property (verdict_ready && verdict.aliased);
  c_sts_short :
  cover property (verdict_ready && verdict.sts_short);
  c_gain_short :
  cover property (verdict_ready && !end_verdict && gain_short);
  c_pre_late_pass :
  cover property (verdict_ready && verdict.pre_late && verdict.pass);
  c_sfd_missing :
  cover property (verdict_ready && verdict.sfd_missing);
  c_end_while_busy :
  cover property (frame_end && busy);

endmodule

bind eu_relay eu_relay_checker u_eu_relay_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .sts_done     (facts.sts_done),
    .frame_end    (facts.frame_end),
    .end_verdict  (end_verdict),
    .busy         (csr.relay_busy),
    .done         (csr.relay_done),
    .verdict_ready(done_now),
    .verdict      (verdict),
    .verdict_word (results[0]),
    .rd_req       (rd.req),
    .rd_addr      (rd.addr),
    .rd_ack       (rd.ack),
    .rd_err       (rd.err),
    .wide_window  (wide_window),
    .sfd_hit      (sfd_hit),
    .gap_over     (gap_over),
    .vouched      (vouched),
    .gain_short   (gain_short),
    .sts_result   (state == ST_WAIT && fp.valid && fp.result.src == CIR_STS),
    .counting     (counting),
    .scan_reading (rd.req || u_scan.instant),
    .instant_step (u_scan.instant && u_scan.step),
    .pass_read    (!u_scan.instant && rd.req && rd.ack),
    .space_count  (cfg.space_count),
    .window_last  (window_last)
);

// Verdict, busy and tap read properties of the relay checker.
module eu_relay_checker
  import eu_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               sts_done,
    input logic                               abort,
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
    input logic                               sfd_hit
);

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
  a_word_with_done :
  assert property (done |-> verdict_word == APB_DATA_W'($past(verdict)));

  // BUSY AND DONE
  a_busy_starts_with_sts_done :
  assert property ($rose(busy) |-> $past(sts_done));
  a_sts_done_starts_busy :
  assert property (sts_done && !busy && !abort |=> busy);
  a_done_ends_busy :
  assert property (done |-> !busy && $past(busy));
  a_done_single :
  assert property (done |=> !done);
  logic abort_seen;  // an abort came in this busy period

  always_ff @(posedge clk) begin
    if (!rst_n || !busy) begin
      abort_seen <= 1'b0;
    end else if (abort) begin
      abort_seen <= 1'b1;
    end
  end

  a_busy_ends_with_done_or_abort :
  assert property ($fell(busy) |-> done || abort_seen || $past(abort));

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

endmodule

bind eu_relay eu_relay_checker u_eu_relay_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .sts_done     (facts.sts_done),
    .abort        (rx_time.rx_abort),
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
    .sfd_hit      (sfd_hit)
);

// Tap window read sequence of the register block.
module eu_regs_tap_checker
  import eu_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          start,
    input logic                          waiting,
    input logic                          done,
    input logic                          error,
    input apb_data_t                     word,
    input logic                          tap_req,
    input logic                          tap_ack,
    input logic                          tap_err,
    input logic                          sts_req,
    input logic      [STS_TAP_IDX_W-1:0] sts_addr,
    input logic                          sts_ack,
    input logic                          sts_err
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE READ IN FLIGHT
  a_one_request :
  assert property (!(tap_req && sts_req));
  a_request_while_waiting :
  assert property (tap_req || sts_req |-> waiting);
  a_wait_has_request :
  assert property (waiting |-> tap_req || sts_req);
  a_start_requests :
  assert property (start |=> waiting);

  // STS TAP HANDSHAKE
  a_sts_req_held :
  assert property (sts_req && !(sts_ack || sts_err) |=> sts_req && $stable(sts_addr));
  a_sts_req_drops :
  assert property (sts_req && (sts_ack || sts_err) |-> done ##1 !sts_req);

  // ANSWER
  a_done_on_answer :
  assert property (done |-> waiting && (tap_req ? tap_ack || tap_err : sts_ack || sts_err));
  a_done_one_cycle :
  assert property (done |=> !done && !waiting);
  a_error_word_zero :
  assert property (done && error |-> word == '0);

  // COVERAGE
  c_sts_read :
  cover property (sts_req && done && !error);
  c_tap_error :
  cover property (tap_req && tap_err);

endmodule

bind eu_regs_tap eu_regs_tap_checker u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (tap_start),
    .waiting (tap_state == TAP_WAIT),
    .done    (apb.tap_done),
    .error   (apb.tap_err),
    .word    (tap_word),
    .tap_req (tap_rd.req),
    .tap_ack (tap_rd.ack),
    .tap_err (tap_rd.err),
    .sts_req (sts_rd.req),
    .sts_addr(sts_rd.addr),
    .sts_ack (sts_rd.ack),
    .sts_err (sts_rd.err)
);

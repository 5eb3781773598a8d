// Handshake, latency and result-format properties of the ranging sequencer.
module eu_tsr_range_checker
  import eu_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          req_valid,
    input logic          req_ready,
    input logic          req_ds,
    input logic          req_ss,
    input ts_t           ra,
    input ts_t           rb,
    input ts_t           da,
    input ts_t           db,
    input ts_t           r,
    input ts_t           d,
    input clock_offset_t clock_offset,
    input logic          resp_valid,
    input logic          resp_ready,
    input logic          ds_valid,
    input logic          ds_zero,
    input logic          ds_overflow,
    input tof_t          ds_tof,
    input logic          ss_valid,
    input logic          ss_overflow,
    input tof_t          ss_tof
);

  localparam int unsigned LATENCY_MAX = 193;  // accept to response with both results
  localparam int unsigned AGE_W = 10;
  localparam tof_t TOF_MAX = {1'b0, {(TOF_W - 1) {1'b1}}};
  localparam tof_t TOF_MIN = {1'b1, {(TOF_W - 1) {1'b0}}};

  // REQUEST IN FLIGHT
  logic             accept;
  logic             answer;
  logic             in_flight;
  logic             flight_ds;
  logic             flight_ss;
  logic [AGE_W-1:0] age;

  assign accept = req_valid && req_ready;
  assign answer = resp_valid && resp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
      age       <= '0;
    end else if (accept) begin
      in_flight <= 1'b1;
      flight_ds <= req_ds;
      flight_ss <= req_ss;
      age       <= '0;
    end else begin
      if (answer) in_flight <= 1'b0;
      if (in_flight && !resp_valid && age != '1) age <= age + 1'b1;
    end
  end

  // PROPERTIES
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_ds, req_ss, ra, rb, da, db, r, d, clock_offset}
  ));

  a_resp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && !resp_ready |=> resp_valid && $stable(
      {ds_valid, ds_zero, ds_overflow, ds_tof, ss_valid, ss_overflow, ss_tof}
  ));

  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_ready == !in_flight);

  a_resp_owner :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> in_flight);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight && !resp_valid |-> age < AGE_W'(LATENCY_MAX));

  a_ds_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid |-> (flight_ds ? ds_valid != ds_zero :
      !ds_valid && !ds_zero && !ds_overflow && ds_tof == '0));

  a_ss_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid |-> ss_valid == flight_ss && (flight_ss || (!ss_overflow && ss_tof == '0)));

  a_ds_zero_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && ds_zero |-> ds_tof == '0 && !ds_overflow);

  a_ds_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && ds_overflow |-> ds_tof == TOF_MAX || ds_tof == TOF_MIN);

  a_ss_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && ss_overflow |-> ss_tof == TOF_MAX || ss_tof == TOF_MIN);

endmodule

bind eu_tsr_range eu_tsr_range_checker u_eu_tsr_range_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_valid   (rng.req_valid),
    .req_ready   (rng.req_ready),
    .req_ds      (rng.req_ds),
    .req_ss      (rng.req_ss),
    .ra          (rng.ra),
    .rb          (rng.rb),
    .da          (rng.da),
    .db          (rng.db),
    .r           (rng.r),
    .d           (rng.d),
    .clock_offset(rng.clock_offset),
    .resp_valid  (rng.resp_valid),
    .resp_ready  (rng.resp_ready),
    .ds_valid    (rng.ds_valid),
    .ds_zero     (rng.ds_zero),
    .ds_overflow (rng.ds_overflow),
    .ds_tof      (rng.ds_tof),
    .ss_valid    (rng.ss_valid),
    .ss_overflow (rng.ss_overflow),
    .ss_tof      (rng.ss_tof)
);

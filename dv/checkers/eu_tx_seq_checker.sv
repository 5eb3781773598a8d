// Port and handshake invariants of eu_tx_seq.
module eu_tx_seq_checker
  import eu_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    abort,
    input logic                    busy,
    input logic                    done,
    input logic                    tx_en,
    input logic [CHIP_LANES*2-1:0] tx_chip,

    // STS GENERATOR
    input logic sts_start,
    input logic sts_stop,
    input logic sts_ready,
    input logic sts_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PORT
  a_quiet_outside_frame :
  assert property (!tx_en |-> tx_chip == '0);
  a_no_reserved_chip :
  assert property (tx_chip[1:0] != 2'b10 && tx_chip[3:2] != 2'b10);
  a_abort_silences :
  assert property (abort |=> !tx_en);
  a_en_only_while_busy :
  assert property (tx_en |-> busy);

  // HANDSHAKE
  logic running;  // a frame was started and has not ended

  always_ff @(posedge clk) begin
    if (!rst_n || abort || done) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end
  end

  a_done_ends_frame :
  assert property (done |-> running);
  a_start_when_idle :
  assert property (start |-> !busy);
  a_done_single :
  assert property (done |=> !done);
  a_done_ends_busy :
  assert property (done |=> !busy);
  a_first_chip_latency :
  assert property (start && !abort ##1 !abort [* TX_PORT_LATENCY - 1] |=> tx_en);

  // STS GENERATOR
  logic sts_running;  // started and not yet stopped

  always_ff @(posedge clk) begin
    if (!rst_n || sts_stop) begin
      sts_running <= 1'b0;
    end else if (sts_start) begin
      sts_running <= 1'b1;
    end
  end

  a_sts_bit_ready :
  assert property (sts_ready |-> sts_valid);
  a_sts_ready_in_frame :
  assert property (sts_ready |-> sts_running && busy && !abort);
  a_sts_start_in_frame :
  assert property (sts_start |-> running && !sts_running);
  a_sts_start_not_stop :
  assert property (!(sts_start && sts_stop));
  a_sts_stopped_by_done :
  assert property (done |-> !sts_running && !sts_start);
  a_sts_abort_stops :
  assert property (abort && (sts_running && !sts_stop || sts_start) |=> sts_stop);

  // COVER POINTS
  c_tx_abort :
  cover property (abort && busy);

endmodule

bind eu_tx_seq eu_tx_seq_checker u_tx_seq_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (tx.start),
    .abort    (tx.abort),
    .busy     (tx.busy),
    .done     (tx.done),
    .tx_en    (tx_en),
    .tx_chip  (tx_chip),
    .sts_start(sts.start),
    .sts_stop (sts.stop),
    .sts_ready(sts.ready),
    .sts_valid(sts.valid)
);

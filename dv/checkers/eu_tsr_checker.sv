// Counter, scheduling and timestamp invariants of eu_tsr.
module eu_tsr_checker
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ts_t counter,
    input logic timer_load,
    input logic [TS_W-1:CYCLE_LSB] timer_cycles,
    input logic tx_arm,
    input logic tx_busy,
    input logic start,
    input logic abort,
    input logic rx_frame,
    input logic tx_done,
    input logic tx_late,
    input logic tx_ts_valid,
    input logic rx_ts_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COUNTER
  a_counter_low_byte :
  assert property (counter[CYCLE_LSB-1:0] == '0);
  a_counter_step :
  assert property (!timer_load |=> counter == $past(counter) + ts_t'(UNITS_PER_CYCLE));
  a_counter_load :
  assert property (timer_load |=> counter[TS_W-1:CYCLE_LSB] == $past(timer_cycles));

  // DELAYED TX
  a_start_while_scheduled :
  assert property (start |-> tx_busy && !abort && !rx_frame);
  a_late_is_done :
  assert property (tx_late |-> tx_done);
  a_late_has_no_timestamp :
  assert property (tx_late |-> !tx_ts_valid);
  a_timestamp_with_done :
  assert property (tx_ts_valid |-> tx_done);
  logic started;  // a start was given since the last arm

  always_ff @(posedge clk) begin
    if (!rst_n || tx_arm) begin
      started <= 1'b0;
    end else if (start) begin
      started <= 1'b1;
    end
  end

  a_one_start_per_arm :
  assert property (start |-> !started);
  a_arm_only_when_idle :
  assert property (tx_arm && !tx_busy |=> tx_busy || abort);

  // RX TIMESTAMP
  a_rx_ts_single :
  assert property (rx_ts_valid |=> !rx_ts_valid);

  // COVER POINTS
  c_tx_late :
  cover property (tx_late);
  c_tx_late_in_rx :
  cover property (tx_late && $past(rx_frame));

endmodule

bind eu_tsr eu_tsr_checker u_tsr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .counter     (csr.counter),
    .timer_load  (csr.timer_load),
    .timer_cycles(csr.timer_value[TS_W-1:CYCLE_LSB]),
    .tx_arm      (csr.tx_start),
    .tx_busy     (csr.tx_busy),
    .start       (tx.start),
    .abort       (tx.abort),
    .rx_frame    (rx_time.rx_frame),
    .tx_done     (csr.tx_evt.tx_done),
    .tx_late     (csr.tx_evt.tx_late),
    .tx_ts_valid (csr.tx_ts_valid),
    .rx_ts_valid (csr.rx_ts_valid)
);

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
    input logic rx_ts_valid,
    input logic start_lane,
    input logic csr_abort,
    input logic pll_locked,
    input ts_t tx_time,
    input logic [15:0] tx_lead,
    input frame_cfg_t frame_cfg
);

  // RESET EDGE
  logic was_reset;  // the last edge was in reset, so a past value is the state before it

  always_ff @(posedge clk) was_reset <= !rst_n;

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

  // SCHEDULE MODEL
  // The first chip leaves (P + S) L delta chips before RMARKER and the start
  // pulse three cycles ahead of it. The late rule takes the counter of the
  // third cycle after the arm.
  logic       model_armed;
  logic       model_waiting;
  logic [1:0] model_step;
  ts_t        model_start;
  ts_t        model_chips;
  logic       model_stop;
  logic       model_check;
  logic       model_late;
  logic       model_match;
  logic       model_leaves;

  assign model_chips = ts_t'(27'(14'(frame_cfg.pre_syms) + 14'(frame_cfg.sfd_len)) *
      27'(frame_cfg.code_len)) << frame_cfg.delta_log2;
  assign model_stop = csr_abort || !pll_locked;
  assign model_check = model_armed && model_step == 2'd2;
  assign model_late = model_check &&
      ts_t'(model_start - counter - {tx_lead, CYCLE_LSB'(0)}) >= ts_t'(1) << (TS_W - 1);
  assign model_match = (model_check || model_waiting) && !model_late &&
      model_start[TS_W-1:CYCLE_LSB] == counter[TS_W-1:CYCLE_LSB];
  assign model_leaves = model_match && !rx_frame && !model_stop;

  always_ff @(posedge clk) begin
    if (!rst_n || model_stop) begin
      model_armed   <= 1'b0;
      model_waiting <= 1'b0;
    end else if (tx_arm && !tx_busy) begin
      model_armed <= 1'b1;
      model_step <= '0;
      model_start <= {tx_time[TS_W-1:7], 7'd0} - (model_chips << 7) -
          ts_t'(TX_PORT_LATENCY * UNITS_PER_CYCLE);
    end else begin
      model_step <= model_step + 1'b1;
      if (model_late || model_match) begin
        model_armed   <= 1'b0;
        model_waiting <= 1'b0;
      end else if (model_check) begin
        model_armed   <= 1'b0;
        model_waiting <= 1'b1;
      end
    end
  end

  a_start_on_chip :
  assert property (start |-> model_leaves && start_lane == model_start[CYCLE_LSB-1]);
  a_start_kept :
  assert property (model_leaves |-> start);
  a_late_or_leaves :
  assert property (1'b1 |=> tx_late == $past(
      !model_stop && (model_late || (model_match && rx_frame))
  ));

  // RX TIMESTAMP
  a_rx_ts_single :
  assert property (rx_ts_valid |=> !rx_ts_valid);

  // COVER POINTS
  c_tx_late :
  cover property (tx_late);
  c_tx_late_in_rx :
  cover property (disable iff (!rst_n || was_reset) tx_late && $past(rx_frame));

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
    .rx_ts_valid (csr.rx_ts_valid),
    .start_lane  (tx.start_lane),
    .csr_abort   (csr.abort),
    .pll_locked  (csr.pll_locked),
    .tx_time     (csr.ts_cfg.tx_time),
    .tx_lead     (csr.ts_cfg.tx_lead),
    .frame_cfg   (csr.frame_cfg)
);

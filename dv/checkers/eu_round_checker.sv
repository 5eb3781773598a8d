// Handshake, record and schedule properties of the round controller.
module eu_round_checker
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SCHEDULE
    input logic                                  active,
    input round_cfg_t                            cfg,
    input round_index_t                          index,
    input round_num_t                            round_num,
    input logic                                  rx_start,
    input logic                                  tx_start,
    input logic                                  advance,
    input logic                                  round_done,
    input round_end_e                            end_code,
    input logic         [STS_BLOCK_OFFSET_W-1:0] block_offset,
    input logic                                  records_busy,
    input logic                                  records_go,
    input logic                                  record_abort,
    input logic                                  table_clear,

    // FRAME UNITS
    input rx_state_e rx_state,
    input logic      cir_busy,
    input logic      sts_busy,
    input logic      relay_busy,
    input logic      tx_busy,

    // RANGING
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

    // REMOTE VALUES
    input logic                        commit,
    input slot_t                       commit_slot,
    input logic                        commit_valid,
    input logic                        record_open,   // a record is in hand, its set copied
    input slot_t                       record_slot,
    input logic  [ROUND_SLOTS_MAX-1:0] remote_valid,

    // RESULT FIFO
    input logic      push,
    input apb_data_t header,
    input logic      pop,
    input logic      empty
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One request in flight at a time
  logic in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
    end else if (req_valid && req_ready) begin
      in_flight <= 1'b1;
    end else if (resp_valid && resp_ready) begin
      in_flight <= 1'b0;
    end
  end

  // RANGING HANDSHAKES
  a_req_stable :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      {req_ds, req_ss, ra, rb, da, db, r, d, clock_offset}
  ));

  a_req_kind :
  assert property (req_valid |-> req_ds || req_ss);

  a_req_single :
  assert property (req_valid |-> !in_flight);

  a_resp_awaited :
  assert property (resp_valid |-> resp_ready && in_flight);

  // RECORDS
  a_push_whole :
  assert property (push |-> !in_flight && !req_valid);

  a_push_length :
  assert property (push |-> header[HDR_LENGTH_LSB+:4] == 4'(RECORD_LENGTH));

  a_push_spaced :
  assert property (push |=> !push);

  a_push_in_sequence :
  assert property (push |-> records_busy);

  a_push_slot :
  assert property (push && !header[HDR_RANGING] |-> (header[HDR_RESPONDER] ?
      header[HDR_SLOT_LSB+:ROUND_SLOT_W] == cfg.own_slot :
      header[HDR_SLOT_LSB+:ROUND_SLOT_W] <= cfg.slots));

  a_pop_held :
  assert property (pop |-> !empty);

  // SCHEDULE
  a_starts_in_round :
  assert property (rx_start || tx_start |-> active);

  a_one_start :
  assert property (!(rx_start && tx_start));

  a_rx_start_idle :
  assert property (rx_start |-> rx_state == RX_IDLE && !cir_busy && !sts_busy && !relay_busy &&
      !tx_busy);

  a_tx_start_free :
  assert property (tx_start |-> !tx_busy);

  a_index_bound :
  assert property (active |-> index <= round_index_t'(cfg.slots) + round_index_t'(2));

  a_advance_then_done :
  assert property (advance |-> active ##1 round_done);

  a_done_pulse :
  assert property (round_done |=> !round_done && !active);

  a_round_num_step :
  assert property (round_done |=> round_num == $past(round_num) + ROUND_NUM_W'(1));

  a_offset_idle :
  assert property (!active |=> block_offset == '0);

  a_no_records_in_round :
  assert property (!active && !records_busy |-> !push);

  // ROUND RECORDS
  // One round record per slot of the round (the initiator's M slots, the
  // responder's own slot), in slot order, and ranging records only after them.
  logic [ROUND_SLOTS_MAX-1:0] expected;
  logic [ROUND_SLOTS_MAX-1:0] seen;
  logic [ROUND_SLOTS_MAX-1:0] left;
  logic [ROUND_SLOTS_MAX-1:0] first_left;
  logic [ROUND_SLOTS_MAX-1:0] push_slot;
  logic                       records_open;
  logic                       records_stopped;

  assign left       = expected & ~seen;
  assign first_left = left & -left;
  assign push_slot  = ROUND_SLOTS_MAX'(1) << header[HDR_SLOT_LSB+:ROUND_SLOT_W];

  always_ff @(posedge clk) begin
    if (!rst_n || table_clear) begin
      expected        <= '0;
      seen            <= '0;
      records_open    <= 1'b0;
      records_stopped <= 1'b0;
    end else begin
      if (records_go) begin
        expected <= cfg.responder ? ROUND_SLOTS_MAX'(1) << cfg.own_slot :
            ROUND_SLOTS_MAX'((9'd1 << (cfg.slots + 4'd1)) - 9'd1);
        seen <= '0;
        records_open <= 1'b1;
        records_stopped <= 1'b0;
      end else if (push && !header[HDR_RANGING]) begin
        seen <= seen | push_slot;
      end
      if (record_abort) begin
        records_open    <= 1'b0;
        records_stopped <= 1'b1;
      end
    end
  end

  a_round_record_order :
  assert property (push && !header[HDR_RANGING] |-> records_open && push_slot == first_left);

  a_round_records_complete :
  assert property (records_open && !records_busy |-> left == '0);

  a_ranging_after_round :
  assert property (push && header[HDR_RANGING] |-> left == '0 && !records_stopped);

  a_no_push_after_abort :
  assert property (records_stopped |-> !push);

  // COMMITS AFTER THE COPY
  // A set committed for the slot in hand after its copy is not the one the
  // record used, so the push must leave it valid.
  logic renew;
  logic renewed;

  assign renew = commit && record_open && commit_slot == record_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || !record_open) begin
      renewed <= 1'b0;
    end else if (renew) begin
      renewed <= commit_valid;
    end
  end

  a_commit_after_copy_kept :
  assert property (push && (renew ? commit_valid : renewed) |=> remote_valid[$past(record_slot)]);

  cover property (push && (renew ? commit_valid : renewed));

  cover property (push && header[HDR_DS_VALID]);
  cover property (push && header[HDR_RANGING]);
  cover property (push && header[HDR_MISSED]);

  // COVER POINTS
  c_end_done :
  cover property (round_done && end_code == END_DONE);
  c_end_cmd_abort :
  cover property (round_done && end_code == END_CMD_ABORT);
  c_end_ctrl_abort :
  cover property (round_done && end_code == END_CTRL_ABORT);
  c_end_pll_loss :
  cover property (round_done && end_code == END_PLL_LOSS);
  c_end_poll_late :
  cover property (round_done && end_code == END_POLL_LATE);
  c_end_no_poll :
  cover property (round_done && end_code == END_NO_POLL);
  c_record_missed :
  cover property (push && header[HDR_MISSED]);
  c_record_ranging :
  cover property (push && header[HDR_RANGING]);

endmodule

bind eu_round eu_round_checker u_eu_round_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .active      (active),
    .cfg         (run_cfg),
    .index       (index),
    .round_num   (round_num),
    .rx_start    (round.rx_start),
    .tx_start    (round.tx_start),
    .advance     (round.advance),
    .round_done  (round.round_done),
    .end_code    (end_code),
    .block_offset(round.block_offset),
    .records_busy(records_busy),
    .records_go  (records_go),
    .record_abort(records_abort),
    .table_clear (table_clear),
    .rx_state    (csr.rx_state),
    .cir_busy    (csr.cir_busy),
    .sts_busy    (csr.sts_busy),
    .relay_busy  (csr.relay_busy),
    .tx_busy     (csr.tx_busy),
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
    .commit      (commit),
    .commit_slot (write_bits[COMMIT_SLOT_LSB+:ROUND_SLOT_W]),
    .commit_valid(write_bits[COMMIT_R_VALID] || write_bits[COMMIT_D_VALID]),
    // R_IDLE is zero
    .record_open (u_record.record_state != '0),
    .record_slot (u_record.current),
    .remote_valid(remote_valid),
    .push        (fifo.push),
    .header      (fifo.record[0]),
    .pop         (fifo.pop),
    .empty       (fifo.empty)
);

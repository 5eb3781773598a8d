// Formal harness of the round record path against the slots of the round.
module eu_round_record_formal
  import eu_pkg::*;
#(
    parameter bit ABORTS = 1'b0  // let the round be aborted and check that nothing more is pushed
) (
    input logic       clk,
    input logic       rst_n,
    input round_cfg_t cfg,
    input logic       table_clear,
    input logic       records_go,
    input logic       records_abort,
    input logic       commit,
    input slot_t      commit_slot,
    input logic       req_ready,
    input logic       resp_valid
);

  logic                          fifo_push;
  record_t                       fifo_record;
  logic                          busy;
  logic    [ROUND_SLOTS_MAX-1:0] remote_valid;

  // Figures, remote values, times and the ranging results are free in every
  // cycle.
  eu_csr_if csr ();
  eu_fp_res_if fp ();
  eu_range_if rng ();

  assign rng.req_ready  = req_ready;
  assign rng.resp_valid = resp_valid;

  eu_round_record u_record (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .fp            (fp),
      .rng           (rng),
      .fifo_push     (fifo_push),
      .fifo_record   (fifo_record),
      .fifo_overflow (1'b0),
      .cfg           (cfg),
      .round_id      ('0),
      .missed        ('0),
      .poll_time     ('0),
      .send_time     ('0),
      .send_ok       (1'b1),
      .table_clear   (table_clear),
      .collect_start (1'b0),
      .collect_slot  ('0),
      .collect_stop  (1'b0),
      .records_go    (records_go),
      .records_abort (records_abort),
      .busy          (busy),
      .commit        (commit),
      .commit_slot   (commit_slot),
      .commit_round  ('0),
      .commit_r_valid(1'b1),
      .commit_d_valid(1'b1),
      .staged_r      ('0),
      .staged_d      ('0),
      .remote_valid  (remote_valid),
      .record_pushed (),
      .record_dropped()
  );

  // RESET FIRST
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // ROUND CONTROLLER RULES
  // START clears the tables and the record sequence begins once per round,
  // both only while the record path is idle, and the round configuration is
  // held while the path works.
  round_cfg_t held_cfg;

  always_ff @(posedge clk) held_cfg <= cfg;

  always_comb begin
    if (table_clear || records_go) assume (!busy);
    assume (!(table_clear && records_go) && !(records_go && records_abort));
    if (initialized && rst_n && busy) assume (cfg == held_cfg);
    if (!ABORTS) assume (!records_abort);
  end

  // SLOT MODEL
  // The initiator's records cover slots 0 to M - 1 and the responder's its
  // own slot.
  logic [ROUND_SLOTS_MAX-1:0] expected;
  logic [ROUND_SLOTS_MAX-1:0] seen;
  logic [ROUND_SLOTS_MAX-1:0] left;
  logic [ROUND_SLOTS_MAX-1:0] first_left;
  logic [ROUND_SLOTS_MAX-1:0] round_slots;
  logic                       open;  // the round's records are due
  logic                       stopped;  // aborted since the last sequence began
  logic [ROUND_SLOTS_MAX-1:0] push_slot;
  logic                       ranging;

  assign round_slots = cfg.responder ? ROUND_SLOTS_MAX'(1) << cfg.own_slot :
      ROUND_SLOTS_MAX'((9'd1 << (cfg.slots + 4'd1)) - 9'd1);
  assign left = expected & ~seen;
  assign first_left = left & -left;
  assign push_slot = ROUND_SLOTS_MAX'(1) << fifo_record[0][2:0];
  assign ranging = fifo_record[0][4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
      seen     <= '0;
      open     <= 1'b0;
      stopped  <= 1'b0;
    end else begin
      if (records_go) begin
        expected <= round_slots;
        seen     <= '0;
        open     <= 1'b1;
        stopped  <= 1'b0;
      end else if (fifo_push && !ranging) begin
        seen <= seen | push_slot;
      end
      if (records_abort) begin
        open    <= 1'b0;
        stopped <= 1'b1;
      end
      if (table_clear) begin
        expected <= '0;
        seen     <= '0;
        stopped  <= 1'b0;
      end
    end
  end

  // COMMITS AFTER THE COPY
  // Every commit here is valid, so a set committed for the slot in hand from
  // R_PREP on must still be valid after the push.
  logic  fresh;
  logic  fresh_pushed;
  slot_t fresh_slot;
  logic  renew;

  assign renew = commit && u_record.record_state != 3'd0 && commit_slot == u_record.current;

  always_ff @(posedge clk) begin
    if (!rst_n || u_record.record_state == 3'd0) begin
      fresh <= 1'b0;
    end else if (renew) begin
      fresh <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_pushed <= 1'b0;
      fresh_slot   <= '0;
    end else begin
      fresh_pushed <= fifo_push && (fresh || renew);
      fresh_slot   <= u_record.current;
    end
  end

  // INDUCTION LEMMAS
  // The record sequence is tied to the slot model so that k-induction closes.
  // After an abort the path holds nothing to push and any record in hand is
  // dropped.
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (u_record.record_state <= 3'd4);
      assert (fresh == u_record.renewed);
      if (fresh) assert (remote_valid[u_record.current]);
      assert ((seen & ~expected) == '0);
      if (stopped) begin
        assert (!open && u_record.todo == '0 && u_record.pending == '0 && u_record.pushed == '0);
        assert (u_record.record_state == 3'd0 || u_record.dropping);
      end else begin
        assert (u_record.record_state == 3'd0 || !u_record.dropping);
        assert (u_record.todo == left);
        if (!open) assert (left == '0);
        if (u_record.record_state != 3'd0 && !u_record.ranging) begin
          assert ((ROUND_SLOTS_MAX'(1) << u_record.current) == first_left);
        end
        if (u_record.record_state != 3'd0 && u_record.ranging) assert (left == '0);
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      // A whole record, one per push
      if (fifo_push) assert (fifo_record[0][31:28] == 4'd8);

      // One round record per slot of the round, in slot order
      if (fifo_push && !ranging) assert (open && push_slot == first_left);

      // No round record is lost unless the round is aborted
      if (open && !busy) assert (left == '0);

      // Ranging records never come between the round records
      if (fifo_push && ranging) assert (left == '0 && !stopped);

      // Nothing is pushed after an abort
      if (ABORTS && stopped) assert (!fifo_push);

      // A set committed after the copy outlives the push
      if (fresh_pushed) assert (remote_valid[fresh_slot]);
    end
  end

endmodule

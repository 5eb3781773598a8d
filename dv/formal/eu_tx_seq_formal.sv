// Formal harness of the first chip of eu_tx_seq at the transmit port.
module eu_tx_seq_formal
  import eu_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       start_lane,
    input logic       abort,
    input frame_cfg_t frame_cfg,
    input sts_cfg_t   sts_cfg
);

  logic                    tx_en;
  logic [CHIP_LANES*2-1:0] tx_chip;

  // The code table, the SFD pattern and the polarities are free in every cycle.
  eu_tx_if tx ();
  eu_csr_if csr ();
  eu_sts_if sts ();

  assign tx.start      = start;
  assign tx.start_lane = start_lane;
  assign tx.abort      = abort;
  assign csr.frame_cfg = frame_cfg;
  assign csr.sts_cfg   = sts_cfg;

  eu_tx_seq u_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .tx     (tx),
      .csr    (csr),
      .sts    (sts),
      .tx_en  (tx_en),
      .tx_chip(tx_chip)
  );

  // RESET FIRST
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // TIMESTAMP UNIT RULES
  // A start comes only while the sequencer is idle, with a legal pair, and
  // the configuration is held while the sequencer is busy.
  frame_cfg_t held_frame_cfg;
  sts_cfg_t   held_sts_cfg;

  always_ff @(posedge clk) begin
    held_frame_cfg <= frame_cfg;
    held_sts_cfg   <= sts_cfg;
  end

  always_comb begin
    if (start) begin
      assume (!tx.busy);
      assume (frame_cfg.code_len >= 8'd15 && frame_cfg.code_len <= 8'd128);
      assume (frame_cfg.delta_log2 >= 3'd1 && frame_cfg.delta_log2 <= 3'd5);
    end
    if (initialized && rst_n && tx.busy) begin
      assume (frame_cfg == held_frame_cfg && sts_cfg == held_sts_cfg);
    end
  end

  // START MODEL
  logic [1:0] since;  // cycles since the start, up to three
  logic       lane;
  logic       sending;  // a frame started and was not aborted
  logic       previous_tx_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending        <= 1'b0;
      since          <= '0;
      previous_tx_en <= 1'b0;
    end else begin
      previous_tx_en <= tx_en;
      if (abort) begin
        sending <= 1'b0;
      end else if (start) begin
        sending <= 1'b1;
        since   <= '0;
        lane    <= start_lane;
      end else if (since != 2'd3) begin
        since <= since + 1'b1;
      end
    end
  end

  // INDUCTION LEMMAS
  // The pick and port stages follow the chip counters by one cycle each.
  logic previous_active;
  logic previous_pick;
  logic previous_held;
  logic previous_abort;
  logic previous_late;

  always_ff @(posedge clk) begin
    previous_active <= rst_n && !abort && (u_seq.state == 3'd1 || u_seq.state == 3'd2 ||
        u_seq.state == 3'd3);
    previous_pick <= rst_n && u_seq.pick_valid;
    previous_held <= rst_n && u_seq.held_valid;
    previous_abort <= !rst_n || abort;
    previous_late <= u_seq.late_lane;
  end

  always_ff @(posedge clk) begin
    if (initialized && rst_n && !previous_abort) begin
      assert (u_seq.pick_valid == previous_active);
      assert (u_seq.tx_en_q == (previous_pick || (previous_late && previous_held)));
      assert (u_seq.held_valid == (previous_late && previous_pick));
    end
    if (initialized && rst_n) begin
      assert (u_seq.state <= 3'd4);
      if (u_seq.state != 3'd0) assert (sending && u_seq.late_lane == lane);
      if (u_seq.state != 3'd0 && since != 2'd3) assert (u_seq.state == 3'd1);
      if (sending && since == 2'd0) assert (u_seq.state == 3'd1 && !u_seq.pick_valid);
      if (sending && since == 2'd1) assert (u_seq.pick_valid && !u_seq.tx_en_q);
      if (!sending) assert (u_seq.state == 3'd0);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      // The first chip leaves three cycles after the start, in its lane
      if (sending && since == 2'd2) assert (tx_en && (!lane || tx_chip[1:0] == TRIT_ZERO));

      // and tx_en rises nowhere else
      if (tx_en && !previous_tx_en) assert (sending && since == 2'd2);
    end
  end

endmodule

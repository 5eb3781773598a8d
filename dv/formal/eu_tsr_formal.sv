// Formal harness of the delayed TX of eu_tsr against a schedule model.
module eu_tsr_formal
  import eu_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       tx_start,
    input logic       abort,
    input logic       pll_locked,
    input logic       timer_load,
    input ts_t        timer_value,
    input frame_cfg_t frame_cfg,
    input ts_cfg_t    ts_cfg,
    input logic       rx_frame,
    input logic       seq_busy,
    input logic       seq_done
);

  eu_csr_if csr ();
  eu_tx_if tx ();
  eu_rx_time_if rx_time ();
  eu_fp_res_if fp ();

  assign csr.tx_start          = tx_start;
  assign csr.abort             = abort;
  assign csr.pll_locked        = pll_locked;
  assign csr.timer_load        = timer_load;
  assign csr.timer_value       = timer_value;
  assign csr.frame_cfg         = frame_cfg;
  assign csr.ts_cfg            = ts_cfg;
  assign tx.busy               = seq_busy;
  assign tx.done               = seq_done;
  assign rx_time.rx_frame      = rx_frame;
  assign rx_time.boundary      = 1'b0;
  assign rx_time.boundary_time = '0;
  assign rx_time.rx_abort      = 1'b0;
  assign fp.valid              = 1'b0;
  assign fp.result             = '0;

  eu_tsr u_tsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (csr),
      .tx     (tx),
      .rx_time(rx_time),
      .fp     (fp)
  );

  // RESET FIRST
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // REGISTER BLOCK RULES
  // TX_START comes with a legal pair and only while no TX is armed, the
  // counter is loaded only while idle, and the frame configuration is locked
  // while a TX is armed.
  logic [CODE_LEN_W+DELTA_LOG2_MAX:0] symbol_chips;

  assign symbol_chips = (CODE_LEN_W + DELTA_LOG2_MAX + 1)'(frame_cfg.code_len) <<
      frame_cfg.delta_log2;

  always_comb begin
    if (tx_start) begin
      assume (!csr.tx_busy);
      assume (frame_cfg.code_len >= 8'd15 && frame_cfg.code_len <= 8'd128);
      assume (frame_cfg.delta_log2 >= 3'd1 && frame_cfg.delta_log2 <= 3'd5);
      assume (symbol_chips <= 512);
    end
    if (timer_load) assume (!csr.tx_busy);
  end

  frame_cfg_t held_frame_cfg;
  ts_cfg_t    held_ts_cfg;

  always_ff @(posedge clk) begin
    held_frame_cfg <= frame_cfg;
    held_ts_cfg    <= ts_cfg;
  end

  always_comb begin
    if (initialized && rst_n && csr.tx_busy) begin
      assume (frame_cfg == held_frame_cfg);
      assume (ts_cfg.tx_time == held_ts_cfg.tx_time && ts_cfg.tx_lead == held_ts_cfg.tx_lead);
    end
  end

  // COUNTER MODEL
  ts_t model_counter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_counter <= '0;
    end else if (timer_load) begin
      model_counter <= {timer_value[TS_W-1:CYCLE_LSB], CYCLE_LSB'(0)};
    end else begin
      model_counter <= model_counter + ts_t'(UNITS_PER_CYCLE);
    end
  end

  // SCHEDULE MODEL
  // The first chip leaves (P + S) L delta chips before RMARKER, and the start
  // pulse comes three cycles ahead of it.
  typedef enum logic [1:0] {
    MODEL_IDLE,
    MODEL_ARMED,  // counting the three cycles to the late check
    MODEL_WAIT,
    MODEL_SEND
  } model_state_e;

  model_state_e       model_state;
  logic         [1:0] model_step;
  ts_t                model_start;
  logic               model_stop;
  logic               model_check;
  logic               model_late;
  logic               model_match;
  logic               model_refused;
  logic               model_leaves;
  logic               expect_late;
  ts_t                frame_chips;
  ts_t                lead_margin;

  assign frame_chips = ts_t'(27'(14'(frame_cfg.pre_syms) + 14'(frame_cfg.sfd_len)) *
      27'(frame_cfg.code_len)) << frame_cfg.delta_log2;
  assign lead_margin = model_start - model_counter - {ts_cfg.tx_lead, CYCLE_LSB'(0)};

  assign model_stop = abort || !pll_locked;
  assign model_check = model_state == MODEL_ARMED && model_step == 2'd2;
  assign model_late = model_check && lead_margin[TS_W-1];
  assign model_match   = (model_check || model_state == MODEL_WAIT) && !model_late &&
      model_start[TS_W-1:CYCLE_LSB] == model_counter[TS_W-1:CYCLE_LSB];
  assign model_refused = model_match && rx_frame;
  assign model_leaves = model_match && !rx_frame && !model_stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_state <= MODEL_IDLE;
      expect_late <= 1'b0;
    end else begin
      expect_late <= !model_stop && (model_late || model_refused);
      if (model_stop) begin
        model_state <= MODEL_IDLE;
      end else begin
        case (model_state)
          MODEL_IDLE: begin
            if (tx_start) begin
              model_state <= MODEL_ARMED;
              model_step <= '0;
              model_start <= {ts_cfg.tx_time[TS_W-1:7], 7'd0} - (frame_chips << 7) -
                  ts_t'(TX_PORT_LATENCY * UNITS_PER_CYCLE);
            end
          end
          MODEL_ARMED, MODEL_WAIT: begin
            model_step <= model_step + 1'b1;
            if (model_late || model_refused) begin
              model_state <= MODEL_IDLE;
            end else if (model_leaves) begin
              model_state <= MODEL_SEND;
            end else if (model_state == MODEL_WAIT || model_check) begin
              model_state <= MODEL_WAIT;
            end
          end
          MODEL_SEND: if (seq_done) model_state <= MODEL_IDLE;
          default: model_state <= MODEL_IDLE;
        endcase
      end
    end
  end

  // INDUCTION LEMMAS
  // The staged times inside the unit are tied to the model so that
  // k-induction closes over long waits.
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (csr.tx_busy == (model_state != MODEL_IDLE));
      if (model_state == MODEL_WAIT || model_check) assert (u_tsr.start_time == model_start);
      if (model_state == MODEL_ARMED) assert (model_step <= 2'd2);
      if (model_state == MODEL_ARMED && model_step == 2'd0) begin
        assert (u_tsr.tx_state == 3'd1);
        assert (u_tsr.rmarker_time - (ts_t'(u_tsr.frame_chips) << 7) - 768 == model_start);
      end
      if (model_state == MODEL_ARMED && model_step == 2'd1) begin
        assert (u_tsr.tx_state == 3'd2);
        assert (u_tsr.first_chip_time - 768 == model_start);
      end
      if (model_check) assert (u_tsr.tx_state == 3'd3);
      if (model_state == MODEL_WAIT) assert (u_tsr.tx_state == 3'd4);
      if (model_state == MODEL_SEND) assert (u_tsr.tx_state == 3'd5);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (csr.counter == model_counter);

      // A TX leaves on its own chip and nowhere else
      assert (tx.start == model_leaves);
      if (tx.start) assert (tx.start_lane == model_start[CYCLE_LSB-1]);

      // A late or refused TX sets TX_LATE and TX_DONE and does not leave
      assert (csr.tx_evt.tx_late == expect_late);
      if (expect_late) assert (csr.tx_evt.tx_done);
    end
  end

endmodule

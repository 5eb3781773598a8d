// Schedule state machine of a round, for both roles.
module eu_round_sched
  import eu_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          eu_csr_if.round csr,

    // CONFIGURATION
    input round_cfg_t        cfg,
    input ts_t               round_time,
    input logic       [31:0] resp_offset,
    input logic       [31:0] slot_spacing,
    input logic       [31:0] final_offset,
    input logic       [31:0] rx_lead,
    input round_num_t        round_num,     // number the next round takes

    // COMMANDS
    input  logic start,
    input  logic abort,
    input  logic start_ok,
    output logic arm_error,

    // FRAMES
    output logic rx_start,
    output logic tx_start,
    output ts_t  tx_time,
    output logic frame_abort,

    // STS COUNTER BLOCK
    output logic [STS_BLOCK_OFFSET_W-1:0] block_offset,
    output logic                          advance,

    // STATUS
    output logic                               active,
    output round_index_t                       index,
    output round_num_t                         round_id,
    output round_end_e                         end_code,
    output logic         [ROUND_SLOTS_MAX-1:0] missed,
    output logic                               round_done, // one cycle as the round closes

    // RECORD PATH
    output logic  table_clear,
    output logic  collect_start,
    output slot_t collect_slot,
    output logic  collect_stop,
    output ts_t   poll_time,
    output ts_t   send_time,
    output logic  send_ok,
    output logic  records_go,
    output logic  records_abort,
    input  logic  records_busy
);

  localparam int unsigned GRACE = 4;  // idle cycles that let the last results land
  localparam int unsigned GRACE_W = $clog2(GRACE + 1);
  localparam int unsigned CLOSE_CYCLES = 3;  // block offset to the STS counter sum

  typedef enum logic [3:0] {
    S_IDLE,
    S_TX_ARM,
    S_TX_WAIT,
    S_RX_PLAN,
    S_RX_CHECK,
    S_RX_OPEN,
    S_RX_RUN,
    S_POLL_TS,
    S_STEP,
    S_DRAIN,
    S_RECORDS,
    S_CLOSE
  } state_e;

  state_e       state;

  // SCHEDULE
  round_index_t last_slot_index;  // M
  round_index_t final_index;  // M + 1
  round_index_t own_index;  // 1 + OWN_SLOT
  slot_t        index_slot;
  logic         record_frame;  // an RX whose figures go into a record
  logic         work_busy;

  assign last_slot_index = round_index_t'(cfg.slots) + round_index_t'(1);
  assign final_index = round_index_t'(cfg.slots) + round_index_t'(2);
  assign own_index = round_index_t'(cfg.own_slot) + round_index_t'(1);
  assign index_slot = cfg.responder ? cfg.own_slot : slot_t'(index - round_index_t'(1));
  assign record_frame = cfg.responder ? index == final_index : index != '0;
  assign work_busy = csr.cir_busy || csr.sts_busy || csr.relay_busy || csr.rx_state != RX_IDLE ||
      csr.tx_busy || csr.loop_busy;

  // TIME COMPARES
  ts_t  plan_time;  // TX RMARKER or expected RX RMARKER of the frame in progress
  ts_t  base_time;  // ROUND_TIME, or P on the responder
  ts_t  open_time;
  ts_t  open_left;
  logic open_passed;
  logic open_reached;

  assign open_left    = open_time - csr.counter;
  assign open_passed  = open_left[TS_W-1];
  assign open_reached = open_passed || open_left == '0;

  // ABORT
  logic       abort_now;
  round_end_e abort_code;

  always_comb begin
    abort_now  = 1'b0;
    abort_code = END_NONE;
    if (state != S_IDLE && state != S_CLOSE) begin
      if (abort) begin
        abort_now  = 1'b1;
        abort_code = END_CMD_ABORT;
      end else if (csr.abort) begin
        abort_now  = 1'b1;
        abort_code = END_CTRL_ABORT;
      end else if (!csr.pll_locked) begin
        abort_now  = 1'b1;
        abort_code = END_PLL_LOSS;
      end
    end
  end

  // RX OUTCOME
  logic rx_seen;  // the receiver has left idle since the start
  logic rx_received;
  logic rx_lost;

  assign rx_received = state == S_RX_RUN && csr.rx_evt.rx_done;
  assign rx_lost = state == S_RX_RUN && !csr.rx_evt.rx_done && (csr.rx_evt.rx_timeout ||
      csr.rx_evt.sample_gap || csr.rx_evt.pll_loss || (rx_seen && csr.rx_state == RX_IDLE));

  // RX TIMESTAMP
  // With an STS the timestamp can come before RX done, so it is held from
  // its pulse until the next RX start.
  ts_t  rx_ts;
  logic rx_ts_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_ts    <= '0;
      rx_ts_ok <= 1'b0;
    end else if (rx_start) begin
      rx_ts_ok <= 1'b0;
    end else if (csr.rx_ts_valid) begin
      rx_ts    <= csr.rx_ts;
      rx_ts_ok <= 1'b1;
    end
  end

  // STATE MACHINE
  logic                    start_now;
  logic                    tx_sent;
  logic                    tx_refused;
  logic                    slot_missed;  // RX of the slot lost, not started or passed
  logic                    rx_over;
  logic [     GRACE_W-1:0] grace;
  logic [ROUND_SLOT_W-1:0] steps;
  logic [             1:0] close_count;

  assign start_now = state == S_IDLE && start && !abort && start_ok && !records_busy;
  assign arm_error = start && !abort && (state != S_IDLE || !start_ok || records_busy);
  assign tx_sent = state == S_TX_WAIT && csr.tx_evt.tx_done && !csr.tx_evt.tx_late;
  assign tx_refused = state == S_TX_WAIT && csr.tx_evt.tx_done && csr.tx_evt.tx_late;
  assign slot_missed = rx_lost || (state == S_RX_CHECK && open_passed) ||
      (state == S_RX_OPEN && open_reached && work_busy);
  assign rx_over = slot_missed || rx_received;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      index <= '0;
      round_id <= '0;
      end_code <= END_NONE;
      missed <= '0;
      send_ok <= 1'b0;
      rx_seen <= 1'b0;
      grace <= '0;
      steps <= '0;
      close_count <= '0;
    end else if (abort_now) begin
      state <= S_CLOSE;
      end_code <= abort_code;
      close_count <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          if (start_now) begin
            index <= '0;
            round_id <= round_num;
            missed <= '0;
            send_ok <= 1'b0;
            rx_seen <= 1'b0;
            state <= cfg.responder ? S_RX_OPEN : S_TX_ARM;
          end
        end

        S_TX_ARM: state <= S_TX_WAIT;

        S_TX_WAIT: begin
          if (tx_sent || tx_refused) begin
            if (index == '0) begin
              if (tx_refused) begin
                end_code <= END_POLL_LATE;
                close_count <= '0;
                state <= S_CLOSE;
              end else begin
                index <= round_index_t'(1);
                state <= S_RX_PLAN;
              end
            end else if (cfg.responder) begin
              send_ok <= tx_sent;
              if (tx_refused) missed[cfg.own_slot] <= 1'b1;
              index <= final_index;
              state <= S_RX_PLAN;
            end else begin
              send_ok <= tx_sent;
              state   <= S_DRAIN;
            end
          end
        end

        S_RX_PLAN: state <= S_RX_CHECK;

        S_RX_CHECK: if (!open_passed) state <= S_RX_OPEN;

        S_RX_OPEN: begin
          if (open_reached && !work_busy) begin
            rx_seen <= 1'b0;
            state   <= S_RX_RUN;
          end
        end

        S_RX_RUN: rx_seen <= rx_seen || csr.rx_state != RX_IDLE;

        S_POLL_TS: begin
          if (rx_ts_ok) begin
            steps <= cfg.own_slot;
            state <= S_STEP;
          end else if (!work_busy) begin
            grace <= grace + GRACE_W'(1);
            if (grace == GRACE_W'(GRACE)) begin
              end_code <= END_NO_POLL;
              close_count <= '0;
              state <= S_CLOSE;
            end
          end
        end

        S_STEP: begin
          if (steps != '0) begin
            steps <= steps - ROUND_SLOT_W'(1);
          end else begin
            index <= own_index;
            state <= S_TX_ARM;
          end
        end

        S_DRAIN: begin
          if (work_busy) begin
            grace <= '0;
          end else if (grace == GRACE_W'(GRACE)) begin
            state <= S_RECORDS;
          end else begin
            grace <= grace + GRACE_W'(1);
          end
        end

        S_RECORDS: begin
          if (!records_busy && !records_go) begin
            end_code <= END_DONE;
            close_count <= '0;
            state <= S_CLOSE;
          end
        end

        S_CLOSE: begin
          close_count <= close_count + 2'd1;
          if (close_count == 2'(CLOSE_CYCLES)) state <= S_IDLE;
        end

        default: state <= S_IDLE;
      endcase

      // Window outcome, received or missed, from any of the RX states
      if (rx_over) begin
        if (index == '0) begin
          if (slot_missed) begin
            end_code <= END_NO_POLL;
            close_count <= '0;
            state <= S_CLOSE;
          end else begin
            grace <= '0;
            state <= S_POLL_TS;
          end
        end else begin
          if (slot_missed) missed[index_slot] <= 1'b1;
          grace <= '0;
          if (cfg.responder) begin
            state <= S_DRAIN;
          end else if (index == last_slot_index) begin
            index <= final_index;
            state <= S_TX_ARM;
          end else begin
            index <= index + round_index_t'(1);
            state <= S_RX_PLAN;
          end
        end
      end
    end
  end

  assign rx_start = state == S_RX_OPEN && open_reached && !work_busy && !abort_now;
  assign tx_start = state == S_TX_ARM && !abort_now;
  assign tx_time = plan_time;
  assign frame_abort = abort_now && abort_code == END_CMD_ABORT;
  assign active = state != S_IDLE;
  assign round_done = state == S_CLOSE && close_count == 2'(CLOSE_CYCLES);
  assign advance = state == S_CLOSE && close_count == 2'(CLOSE_CYCLES - 1);

  assign table_clear = start_now;
  assign collect_start = rx_start && record_frame;
  assign collect_slot = index_slot;
  // A later slot marked missed leaves the collector on the slot of the last
  // RX, because that frame's CIR, first-path and relay results still come.
  assign collect_stop = records_go || abort_now;
  assign records_go = state == S_DRAIN && !work_busy && grace == GRACE_W'(GRACE) && !abort_now;
  assign records_abort = abort_now && state == S_RECORDS;

  // TIMES
  // One adder serves every step of the plan, so each step takes its own state.
  ts_t add_a;
  ts_t add_b;
  ts_t add_sum;

  always_comb begin
    add_a = plan_time;
    add_b = ts_t'(slot_spacing);
    case (state)
      S_IDLE: begin
        add_a = round_time;
        add_b = '0;
      end
      S_TX_WAIT: begin
        add_a = base_time;
        add_b = (index == '0) ? ts_t'(resp_offset) : ts_t'(final_offset);
      end
      S_RX_PLAN: begin
        add_a = plan_time;
        add_b = -ts_t'(rx_lead);
      end
      S_RX_CHECK, S_RX_OPEN, S_RX_RUN: begin
        add_a = (index == last_slot_index) ? base_time : plan_time;
        add_b = (index == last_slot_index) ? ts_t'(final_offset) : ts_t'(slot_spacing);
      end
      S_POLL_TS: begin
        add_a = rx_ts;
        add_b = ts_t'(resp_offset);
      end
      default: ;
    endcase
  end

  assign add_sum = add_a + add_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_time <= '0;
      base_time <= '0;
      open_time <= '0;
      poll_time <= '0;
      send_time <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          if (start_now) begin
            plan_time <= add_sum;
            base_time <= add_sum;
            open_time <= csr.counter;
          end
        end
        S_TX_WAIT: begin
          if (tx_sent && index == '0) poll_time <= csr.tx_ts;
          if (tx_sent && index != '0) send_time <= csr.tx_ts;
          if (tx_sent || tx_refused) plan_time <= add_sum;
        end
        S_RX_PLAN: open_time <= add_sum;
        S_RX_CHECK, S_RX_OPEN, S_RX_RUN: if (rx_over && !cfg.responder) plan_time <= add_sum;
        S_POLL_TS: begin
          if (rx_ts_ok) begin
            poll_time <= rx_ts;
            base_time <= rx_ts;
            plan_time <= add_sum;
          end
        end
        S_STEP: if (steps != '0) plan_time <= add_sum;
        default: ;
      endcase
    end
  end

  // STS BLOCK OFFSET
  // B i is formed from a registered B and index, so it settles two cycles
  // after the index moves, long before the generator takes the counter.
  logic         [STS_BLOCK_STEP_W-1:0] block_step;
  round_index_t                        block_index;

  assign block_index = (state == S_CLOSE) ? final_index + round_index_t'(1) : index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_step   <= '0;
      block_offset <= '0;
    end else begin
      if (start_now) begin
        block_step <= (STS_BLOCK_STEP_W'(csr.sts_cfg.segs) * STS_BLOCK_STEP_W'(csr.sts_cfg.seg_kchips))
            << !csr.sts_cfg.spacing8;
      end
      block_offset <= active ? STS_BLOCK_OFFSET_W'(block_step) * STS_BLOCK_OFFSET_W'(block_index) :
          '0;
    end
  end

endmodule

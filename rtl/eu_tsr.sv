// Timestamp counter, delayed TX scheduling with the late rule, and TX and RX timestamps.
module eu_tsr
  import eu_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          eu_csr_if.tsr     csr,
          eu_tx_if.tsr      tx,
          eu_rx_time_if.tsr rx_time,
          eu_fp_res_if.snk  fp
);

  localparam int unsigned CYCLE_W = TS_W - CYCLE_LSB;
  localparam int unsigned FRAME_SYMS_W = PRE_SYMS_W + 1;
  localparam int unsigned FRAME_CHIPS_W = FRAME_SYMS_W + CODE_LEN_W + DELTA_LOG2_MAX;
  localparam ts_t PORT_LEAD = ts_t'(UNITS_PER_CYCLE * TX_PORT_LATENCY);

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_SPAN,
    TX_START_TIME,
    TX_CHECK,
    TX_WAIT,
    TX_SEND
  } tx_state_e;

  // COUNTER
  // The low byte stays zero, so only bits 39:8 count.
  logic [CYCLE_W-1:0] cycle_count;
  ts_t                counter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else if (csr.timer_load) begin
      cycle_count <= csr.timer_value[TS_W-1:CYCLE_LSB];
    end else begin
      cycle_count <= cycle_count + CYCLE_W'(1'b1);
    end
  end

  assign counter         = {cycle_count, CYCLE_LSB'(0)};
  assign csr.counter     = counter;
  assign rx_time.counter = counter;

  // DELAYED TX
  tx_state_e                     tx_state;
  ts_t                           rmarker_time;
  logic      [FRAME_CHIPS_W-1:0] frame_chips;
  ts_t                           first_chip_time;
  ts_t                           start_time;
  ts_t                           lead_margin;
  logic                          abort;
  logic                          start_hit;
  logic                          start_due;
  logic                          late;
  logic                          pll_end;

  assign abort = csr.abort || !csr.pll_locked;

  // A start less than the setup lead ahead of the counter is late, taken as
  // a signed difference modulo 2^40.
  assign lead_margin = start_time - counter - ts_t'({csr.ts_cfg.tx_lead, CYCLE_LSB'(0)});
  assign late = lead_margin[TS_W-1];
  assign start_hit = start_time[TS_W-1:CYCLE_LSB] == cycle_count;

  // With TX_LEAD at zero the start can fall in the cycle of the late check,
  // where it is not late, so the match is taken there too. A match in that
  // cycle with TX_LEAD above zero is always late, and testing the lead keeps
  // the late adder out of the start path.
  assign start_due = start_hit &&
      (tx_state == TX_WAIT || (tx_state == TX_CHECK && csr.ts_cfg.tx_lead == '0));

  // A lock loss ends the TX with PLL_LOSS and TX_DONE, because software did
  // not ask for the end. A TX_START without lock ends the same way.
  assign pll_end = !csr.pll_locked && !csr.abort && (tx_state != TX_IDLE || csr.tx_start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_state <= TX_IDLE;
    end else if (abort) begin
      tx_state <= TX_IDLE;
    end else begin
      case (tx_state)
        TX_IDLE:       if (csr.tx_start) tx_state <= TX_SPAN;
        TX_SPAN:       tx_state <= TX_START_TIME;
        TX_START_TIME: tx_state <= TX_CHECK;
        TX_CHECK, TX_WAIT: begin
          if (tx_state == TX_CHECK && late) begin
            tx_state <= TX_IDLE;
          end else if (start_due) begin
            tx_state <= rx_time.rx_frame ? TX_IDLE : TX_SEND;
          end else begin
            tx_state <= TX_WAIT;
          end
        end
        TX_SEND:       if (tx.done) tx_state <= TX_IDLE;
        default:       tx_state <= TX_IDLE;
      endcase
    end
  end

  logic [FRAME_SYMS_W-1:0] frame_syms;

  assign frame_syms = FRAME_SYMS_W'(csr.frame_cfg.pre_syms) + FRAME_SYMS_W'(csr.frame_cfg.sfd_len);

  // Preamble and SFD span in chips, (P + S) L delta, then the start time of
  // the first chip less the port latency.
  always_ff @(posedge clk) begin
    if (tx_state == TX_IDLE && csr.tx_start) begin
      rmarker_time <= {csr.ts_cfg.tx_time[TS_W-1:7], 7'd0};
      frame_chips  <= FRAME_CHIPS_W'(frame_syms * csr.frame_cfg.code_len) << csr.frame_cfg.delta_log2;
    end
    if (tx_state == TX_SPAN) begin
      first_chip_time <= rmarker_time - (ts_t'(frame_chips) << 7);
    end
    if (tx_state == TX_START_TIME) begin
      start_time <= first_chip_time - PORT_LEAD;
    end
  end

  assign tx.start         = start_due && !rx_time.rx_frame && !abort;
  assign tx.start_lane    = start_time[CYCLE_LSB-1];
  assign tx.abort         = abort;
  assign rx_time.tx_start = tx.start;

  // TX EVENTS AND TIMESTAMP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.tx_evt      <= '0;
      csr.tx_ts_valid <= 1'b0;
      csr.tx_ts       <= '0;
    end else begin
      csr.tx_evt.tx_late <= !abort && ((tx_state == TX_CHECK && late)
          || (start_due && rx_time.rx_frame));
      csr.tx_evt.tx_done <= pll_end || (!abort && ((tx_state == TX_SEND && tx.done)
          || (tx_state == TX_CHECK && late)
          || (start_due && rx_time.rx_frame)));
      csr.tx_evt.pll_loss <= pll_end;
      csr.tx_ts_valid <= !abort && tx_state == TX_SEND && tx.done;
      if (!abort && tx_state == TX_SEND && tx.done) begin
        csr.tx_ts <= rmarker_time + ts_t'(csr.ts_cfg.tx_ant_dly);
      end
    end
  end

  assign csr.tx_busy = tx_state != TX_IDLE;

  // RX TIMESTAMP
  // RMARKER of the first path is T(B) + f - 64 N, then the antenna delay.
  logic boundary_seen;
  ts_t  boundary_time;
  logic rx_sum_valid;
  ts_t  rx_sum;
  ts_t  rx_offset;

  logic fp_wrapped;
  ts_t  symbol_span;

  assign fp_wrapped = first_path_wrapped(fp.result.first_path, fp.result.peak_idx);
  assign symbol_span = ts_t'({csr.frame_cfg.sym_samples, 6'd0});
  assign rx_offset = ts_t'(fp.result.first_path) - (fp_wrapped ? symbol_span << 1 : symbol_span)
      - ts_t'(csr.ts_cfg.rx_ant_dly);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_seen   <= 1'b0;
      rx_sum_valid    <= 1'b0;
      csr.rx_ts_valid <= 1'b0;
    end else begin
      rx_sum_valid    <= 1'b0;
      csr.rx_ts_valid <= rx_sum_valid;
      // An abort after the boundary no longer touches the frame, so only
      // the preamble first path clears the boundary.
      if (rx_time.boundary) begin
        boundary_seen <= 1'b1;
      end else if (boundary_seen && fp.valid && fp.result.src == CIR_PRE) begin
        boundary_seen <= 1'b0;
        rx_sum_valid  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_time.boundary) begin
      boundary_time <= rx_time.boundary_time;
    end
    if (fp.valid) begin
      rx_sum <= rx_offset;
    end
    if (rx_sum_valid) begin
      csr.rx_ts <= boundary_time + rx_sum;
    end
  end

  // UNUSED
  logic unused_inputs;

  assign unused_inputs = ^{csr.timer_value[CYCLE_LSB-1:0], tx.busy, rx_time.rx_abort};

endmodule

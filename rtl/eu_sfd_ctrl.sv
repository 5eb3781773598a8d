// Receive state machine with the RX window, SFD timeout, lost detections and error handling.
module eu_sfd_ctrl
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND COMMANDS
    input logic                  rx_start,
    input logic                  abort,
    input logic                  pll_locked,
    input logic [PRE_SYMS_W-1:0] sfd_timeout,
    input logic [          31:0] rx_window,
    input logic                  tx_start,

    // RECEIVE PATH
    input logic     acq_detect,
    input logic     acq_lost,
    input logic     stream_valid,
    input logic     hit,
    input logic     finishing,
    input logic     start_valid,
    input sym_cnt_t start_count,
    input logic     sts_enable,
    input logic     sts_end,

    // UNIT CONTROL
    output logic arm,
    output logic set,
    output logic enable,
    output logic drop,
    output logic clear,
    output logic sts_begin,

    // OUTPUTS
    output rx_state_e state,
    output rx_state_e frame_state,
    output rx_evt_t   events,
    output logic      search,
    output logic      restart,
    output logic      agc_freeze,
    output logic      rx_frame,
    output logic      rx_abort,
    output logic      frame_end,
    output logic      frame_sfd,
    output logic      rx_en
);

  localparam int unsigned WINDOW_W = 32;

  // WINDOW AND TIMEOUT SETTINGS
  logic      [WINDOW_W-1:0] window_left_q;
  logic                     window_limited_q;
  sym_cnt_t                 timeout_frame_q;

  // CONDITIONS
  logic                     idle;
  logic                     in_frame;
  logic                     start_refused;
  logic                     abort_now;
  logic                     pll_now;
  logic                     gap_now;
  logic                     error_now;
  logic                     finish_now;
  logic                     sts_done_now;
  logic                     hit_now;
  logic                     sfd_timeout_now;
  logic                     window_timeout_now;
  logic                     window_open;
  logic                     tx_start_q;
  logic                     tx_close;
  rx_state_e                state_next;

  assign idle = state == RX_IDLE;
  assign in_frame = (state == RX_PREAMBLE) || (state == RX_SFD) || (state == RX_STS);
  assign arm = idle && rx_start && !abort && pll_locked;
  assign start_refused = idle && rx_start && !abort && !pll_locked;
  assign abort_now = !idle && abort;
  assign pll_now = !idle && !abort && !pll_locked;
  assign gap_now = in_frame && !abort && pll_locked && !stream_valid;
  assign error_now = abort_now || pll_now || gap_now;
  assign finish_now = (state == RX_SFD) && finishing && !error_now;
  assign sts_begin = finish_now && sts_enable;
  assign sts_done_now = (state == RX_STS) && sts_end && !error_now;
  assign hit_now = (state == RX_PREAMBLE) && hit && !error_now;
  assign sfd_timeout_now    = (state == RX_PREAMBLE) && !error_now && !hit &&
      ((start_valid && start_count == timeout_frame_q) || acq_lost);
  assign set = (state == RX_SEARCH) && search && acq_detect && !error_now && !tx_close;
  assign window_timeout_now = (state == RX_SEARCH) && !error_now && !set &&
      (tx_close || (window_limited_q && (window_left_q == '0)));
  assign window_open = !window_limited_q || (window_left_q != '0);

  assign enable = state == RX_PREAMBLE;
  assign drop = (in_frame && error_now) || sfd_timeout_now;
  assign clear = set || drop || arm;

  always_comb begin
    state_next = state;
    if (error_now) begin
      state_next = RX_IDLE;
    end else begin
      case (state)
        RX_IDLE: begin
          if (arm) begin
            state_next = RX_SEARCH;
          end
        end
        RX_SEARCH: begin
          if (set) begin
            state_next = RX_PREAMBLE;
          end else if (window_timeout_now) begin
            state_next = RX_IDLE;
          end
        end
        RX_PREAMBLE: begin
          if (hit_now) begin
            state_next = RX_SFD;
          end else if (sfd_timeout_now) begin
            state_next = window_open ? RX_SEARCH : RX_IDLE;
          end
        end
        RX_SFD: begin
          if (finish_now) begin
            state_next = sts_enable ? RX_STS : RX_IDLE;
          end
        end
        RX_STS: begin
          if (sts_done_now) begin
            state_next = RX_IDLE;
          end
        end
        default: state_next = RX_IDLE;
      endcase
    end
  end

  // TX START
  // A TX start closes a search with RX timeout status. The start is held one
  // cycle longer to catch a search armed in the same cycle.
  assign tx_close = tx_start || tx_start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_start_q <= 1'b0;
    end else begin
      tx_start_q <= tx_start;
    end
  end

  // STATE AND OUTPUTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= RX_IDLE;
      frame_state <= RX_IDLE;
      events      <= '0;
      search      <= 1'b0;
      restart     <= 1'b0;
      agc_freeze  <= 1'b0;
      rx_frame    <= 1'b0;
      rx_abort    <= 1'b0;
      frame_end   <= 1'b0;
      frame_sfd   <= 1'b0;
      rx_en       <= 1'b0;
    end else begin
      state              <= state_next;
      frame_state        <= state;
      events.detect      <= set;
      events.sfd_detect  <= hit_now;
      events.rx_done     <= (finish_now && !sts_enable) || sts_done_now;
      events.rx_timeout  <= window_timeout_now;
      events.sfd_timeout <= sfd_timeout_now;
      events.sample_gap  <= gap_now;
      events.pll_loss    <= pll_now || start_refused;
      search             <= (state_next == RX_SEARCH) && !sfd_timeout_now;
      restart            <= arm;
      agc_freeze         <= state_next inside {RX_PREAMBLE, RX_SFD, RX_STS};
      rx_frame           <= state_next inside {RX_PREAMBLE, RX_SFD, RX_STS};
      rx_abort           <= drop;
      frame_end          <= drop || (finish_now && !sts_enable);
      frame_sfd          <= state != RX_PREAMBLE;
      rx_en              <= state_next != RX_IDLE;
    end
  end

  // RX WINDOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_left_q    <= '0;
      window_limited_q <= 1'b0;
      timeout_frame_q  <= '0;
    end else if (arm) begin
      window_left_q    <= rx_window - WINDOW_W'(1'b1);
      window_limited_q <= rx_window != '0;
      timeout_frame_q  <= sym_cnt_t'(sfd_timeout) + sym_cnt_t'(1);
    end else if (window_left_q != '0) begin
      window_left_q <= window_left_q - WINDOW_W'(1'b1);
    end
  end

endmodule

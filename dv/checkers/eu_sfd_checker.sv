// Timebase, state machine and boundary invariants of the frame timer.
module eu_sfd_checker
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // STREAM
    input logic                 stream_valid,
    input csample_t [LANES-1:0] stream_sample,
    input logic     [LANES-1:0] stream_lane_valid,
    input logic     [LANES-1:0] stream_skip,
    input frac_t    [LANES-1:0] stream_phase,

    // ACQUISITION
    input logic      acq_search,
    input logic      acq_detect,
    input logic      acq_lost,
    input sym_addr_t acq_origin_addr,
    input logic      acq_soft_valid,
    input soft_t     acq_amplitude,

    // TIMEBASE
    input logic                      frame_valid,
    input csample_t  [    LANES-1:0] frame_sample,
    input logic      [    LANES-1:0] frame_lane_valid,
    input sym_addr_t [    LANES-1:0] frame_addr,
    input logic      [    LANES-1:0] frame_sym_start,
    input sym_cnt_t                  frame_sym_count,
    input logic                      frame_detect,
    input rx_state_e                 frame_state,
    input logic                      frame_dec_valid,
    input sym_cnt_t                  frame_dec_sym,
    input logic                      frame_dec_last,
    input sym_len_t                  sym_len,
    input logic                      hit,
    input sym_cnt_t                  hit_sym,
    input logic                      hit_offset,
    input logic      [SFD_LEN_W-1:0] sfd_len,
    input logic                      clear,
    input logic                      drop,
    input logic                      arm,

    // TIME AND CONTROL
    input ts_t       counter,
    input logic      boundary,
    input ts_t       boundary_time,
    input logic      rx_frame,
    input logic      rx_abort,
    input logic      restart,
    input logic      agc_freeze,
    input logic      rx_start,
    input logic      abort,
    input rx_state_e rx_state,
    input rx_evt_t   rx_evt,
    input logic      rx_en,

    // STS TIMING
    input logic             sts_enable,
    input logic             sts_start,
    input logic             sts_stop,
    input logic             sts_last,
    input logic [LANES-1:0] sts_lane_valid,
    input logic [LANES-1:0] sts_skip
);

  localparam int signed PORT_UNITS = int'(UNITS_PER_CYCLE * RX_PORT_LATENCY);
  localparam int unsigned SOFT_SPACING = 8;

  // RESET EDGE
  logic was_reset;  // the last edge was in reset, so a past value is the state before it

  always_ff @(posedge clk) was_reset <= !rst_n;

  // STREAM DELAYED TO THE OUTPUT
  logic                  d1_valid;
  logic                  d2_valid;
  csample_t  [LANES-1:0] d1_sample;
  csample_t  [LANES-1:0] d2_sample;
  logic      [LANES-1:0] d1_lane_valid;
  logic      [LANES-1:0] d2_lane_valid;
  logic      [LANES-1:0] d1_skip;
  logic      [LANES-1:0] d2_skip;
  frac_t     [LANES-1:0] d1_phase;
  frac_t     [LANES-1:0] d2_phase;
  sym_addr_t             d1_origin;
  sym_addr_t             d2_origin;
  sym_len_t              len_d1;
  sym_len_t              len_d2;
  logic                  arm_d1;
  logic                  arm_d2;
  logic                  arm_d3;

  always_ff @(posedge clk) begin
    d1_valid      <= stream_valid;
    d2_valid      <= d1_valid;
    d1_sample     <= stream_sample;
    d2_sample     <= d1_sample;
    d1_lane_valid <= stream_lane_valid;
    d2_lane_valid <= d1_lane_valid;
    d1_skip       <= stream_skip;
    d2_skip       <= d1_skip;
    d1_phase      <= stream_phase;
    d2_phase      <= d1_phase;
    d1_origin     <= acq_origin_addr;
    d2_origin     <= d1_origin;
    len_d1        <= sym_len;
    len_d2        <= len_d1;
    arm_d1        <= arm && rst_n;
    arm_d2        <= arm_d1;
    arm_d3        <= arm_d2;
  end

  // ADDRESS SEQUENCE MODEL
  logic                  have_prev_q;
  sym_addr_t             prev_q;
  logic      [      1:0] ready_q;  // the delayed stream is known two cycles after reset
  sym_cnt_t              count_end_q;  // frame of the last lane of the previous cycle
  logic                  count_known_q;
  logic                  addr_error;
  logic                  start_error;
  logic                  count_error;
  logic                  seen_any;
  logic      [LANES-1:0] wraps;
  sym_addr_t             prev;
  logic                  have_prev;
  logic                  start_found;
  lane_t                 start_lane;

  always_comb begin
    int unsigned expected;
    expected    = 0;
    addr_error  = 1'b0;
    start_error = 1'b0;
    wraps       = '0;
    seen_any    = 1'b0;
    prev        = prev_q;
    have_prev   = have_prev_q && !arm_d3;
    start_found = 1'b0;
    start_lane  = '0;
    for (int l = 0; l < LANES; l++) begin
      if (frame_sym_start[l] != (frame_lane_valid[l] && frame_addr[l] == '0)) begin
        start_error = 1'b1;
      end
      if (frame_lane_valid[l]) begin
        if (int'(frame_addr[l]) >= int'(len_d2)) begin
          addr_error = 1'b1;
        end
        if (frame_detect && !seen_any) begin
          expected = int'(d2_origin) + ((l != 0 && d2_skip[l]) ? 1 : 0);
          if (expected >= int'(len_d2)) begin
            expected = expected - int'(len_d2);
          end
          if (ready_q[1] && int'(frame_addr[l]) != expected) begin
            addr_error = 1'b1;
          end
        end else if (arm_d3 && !seen_any) begin
          expected = d2_skip[l] ? 1 : 0;
          if (ready_q[1] && int'(frame_addr[l]) != expected) begin
            addr_error = 1'b1;
          end
        end else if (have_prev) begin
          expected = int'(prev) + 1 + (d2_skip[l] ? 1 : 0);
          if (expected >= int'(len_d2)) begin
            expected = expected - int'(len_d2);
            wraps[l] = 1'b1;
            if (!start_found) begin
              start_found = 1'b1;
              start_lane  = lane_t'(l);
            end
          end
          if (ready_q[1] && int'(frame_addr[l]) != expected) begin
            addr_error = 1'b1;
          end
        end
        prev      = frame_addr[l];
        have_prev = 1'b1;
        seen_any  = 1'b1;
      end
    end
  end

  always_comb begin
    count_error = 1'b0;
    if (frame_detect || arm_d3) begin
      count_error = frame_sym_count != '0;
    end else if (count_known_q) begin
      count_error = frame_sym_count != count_end_q + sym_cnt_t'(wraps[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_prev_q   <= 1'b0;
      count_known_q <= 1'b0;
      ready_q       <= '0;
    end else begin
      have_prev_q <= have_prev;
      prev_q <= prev;
      ready_q <= {ready_q[0], 1'b1};
      count_known_q <= have_prev;
      count_end_q   <= frame_sym_count + sym_cnt_t'(wraps[1]) + sym_cnt_t'(wraps[2]) +
          sym_cnt_t'(wraps[3]);
    end
  end

  // STREAM COPY
  logic copy_error;

  always_comb begin
    copy_error = (frame_valid != d2_valid) || (frame_lane_valid != (d2_lane_valid & {LANES{d2_valid}}));
    for (int l = 0; l < LANES; l++) begin
      if (frame_lane_valid[l] && frame_sample[l] != d2_sample[l]) begin
        copy_error = 1'b1;
      end
    end
  end

  a_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q[1] |-> !copy_error)
  else $error("timebase output differs from the delayed stream");

  a_addr_next :
  assert property (@(posedge clk) disable iff (!rst_n) !addr_error)
  else $error("timebase address out of sequence or not below N");

  a_sym_start :
  assert property (@(posedge clk) disable iff (!rst_n) !start_error)
  else $error("sym_start differs from address 0");

  a_sym_count :
  assert property (@(posedge clk) disable iff (!rst_n) !count_error)
  else $error("sym_count does not step once per frame");

  a_origin_below_n :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_detect && acq_search |-> int'(acq_origin_addr) < int'(sym_len))
  else $error("origin_addr not below N");

  // STATE MACHINE
  a_legal_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_state inside {RX_IDLE, RX_SEARCH, RX_PREAMBLE, RX_SFD, RX_STS})
  else $error("illegal receive state");

  a_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $past(
      rx_state
  ) == RX_IDLE && rx_state != RX_IDLE |-> rx_state == RX_SEARCH && $past(
      rx_start
  ) && !$past(
      abort
  ))
  else $error("IDLE left without rx_start");

  a_to_preamble :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rx_state == RX_PREAMBLE && $past(
      rx_state
  ) != RX_PREAMBLE |-> $past(
      rx_state
  ) == RX_SEARCH && $past(
      acq_detect
  ) && $past(
      acq_search
  ) && rx_evt.detect)
  else $error("PREAMBLE entered without an accepted detection");

  a_to_sfd :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rx_state == RX_SFD && $past(
      rx_state
  ) != RX_SFD |-> $past(
      rx_state
  ) == RX_PREAMBLE && rx_evt.sfd_detect && frame_dec_last)
  else $error("SFD state entered without a hit");

  a_resume :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rx_state == RX_SEARCH && $past(
      rx_state
  ) == RX_PREAMBLE |-> rx_evt.sfd_timeout && !acq_search)
  else $error("search resumed without an SFD timeout or without a search gap");

  // A lost detection ends the preamble state in the next cycle, as the SFD
  // timeout does, unless a hit or an error takes that cycle.
  a_lost_ends_preamble :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rx_state == RX_PREAMBLE && acq_lost |=>
      rx_state != RX_PREAMBLE)
  else $error("lost detection left the preamble state standing");

  a_lost_as_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rx_state == RX_PREAMBLE && acq_lost && !hit |=>
      rx_evt.sfd_timeout || rx_evt.sample_gap || rx_evt.pll_loss || $past(
      abort
  ))
  else $error("lost detection without the SFD timeout event");

  a_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rx_state == RX_IDLE && $past(
      rx_state
  ) != RX_IDLE |-> rx_evt.rx_done || rx_evt.rx_timeout || rx_evt.sfd_timeout || rx_evt.sample_gap ||
      rx_evt.pll_loss || $past(
      abort
  ))
  else $error("receiver went idle without a cause");

  a_sfd_exit :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $past(
      rx_state
  ) == RX_SFD |-> rx_state inside {RX_SFD, RX_IDLE, RX_STS})
  else $error("SFD state left to a state other than IDLE or STS");

  a_to_sts :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rx_state == RX_STS && $past(
      rx_state
  ) != RX_STS |-> $past(
      rx_state
  ) == RX_SFD && boundary && !rx_evt.rx_done && sts_enable)
  else $error("STS state entered other than at the boundary of a frame with an STS");

  a_sts_exit :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $past(
      rx_state
  ) == RX_STS |-> rx_state inside {RX_STS, RX_IDLE})
  else $error("STS state left to a state other than IDLE");

  a_sts_done :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $past(
      rx_state
  ) == RX_STS && rx_evt.rx_done |-> $past(
      sts_last
  ) && rx_state == RX_IDLE)
  else $error("STS frame done before its last window position");

  a_sts_positions :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset)
      (|{sts_lane_valid, sts_skip, sts_last, sts_start}) |-> $past(
      rx_state
  ) == RX_STS)
  else $error("STS window positions outside the STS state");

  a_sts_stop :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) sts_stop |-> $past(
      rx_state
  ) == RX_STS && rx_state == RX_IDLE && !rx_evt.rx_done)
  else $error("STS stop without an early frame end");

  a_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_en == (rx_state != RX_IDLE) &&
      agc_freeze == (rx_state inside {RX_PREAMBLE, RX_SFD, RX_STS}) && rx_frame == agc_freeze &&
      (!acq_search || rx_state == RX_SEARCH) &&
      frame_state == ($past(
      rst_n
  ) ? $past(
      rx_state
  ) : RX_IDLE))
  else $error("state outputs inconsistent");

  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) restart |-> rx_state == RX_SEARCH && $past(
      rx_state
  ) == RX_IDLE)
  else $error("restart outside arm");

  a_one_end_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rx_evt.rx_done, rx_evt.rx_timeout, rx_evt.sfd_timeout, rx_evt.sample_gap, rx_evt.pll_loss}
  ))
  else $error("two frame-ending events in one cycle");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) rx_abort |-> $past(
      rx_state
  ) inside {RX_PREAMBLE, RX_SFD, RX_STS} && !rx_frame)
  else $error("rx_abort without a detected frame");

  // BOUNDARY ONCE PER FRAME
  logic     boundary_seen_q;
  logic     last_seen_q;
  sym_cnt_t boundary_frame_q;
  logic     mark_valid_q;
  sym_cnt_t mark_count_q;
  ts_t      mark_expected_q;
  sym_cnt_t start_count;
  ts_t      start_expected;

  assign start_count = frame_sym_count + sym_cnt_t'(start_lane == 0 ? 0 : 1);
  assign start_expected = counter - ts_t'(PORT_UNITS) + ts_t'({start_lane, d2_phase[start_lane]}) -
      ((frame_addr[start_lane] != '0) ? ts_t'(UNITS_PER_SAMPLE) : ts_t'(0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_seen_q <= 1'b0;
      last_seen_q     <= 1'b0;
      mark_valid_q    <= 1'b0;
    end else begin
      if (frame_detect) begin
        boundary_seen_q <= 1'b0;
        last_seen_q     <= 1'b0;
        mark_valid_q    <= 1'b0;
      end
      if (boundary) begin
        boundary_seen_q <= 1'b1;
      end
      if (frame_dec_valid && frame_dec_last) begin
        last_seen_q <= 1'b1;
      end
      if (hit && !drop && rx_state == RX_PREAMBLE) begin
        boundary_frame_q <= hit_sym + sym_cnt_t'(1);
      end
      if (start_found) begin
        mark_valid_q    <= 1'b1;
        mark_count_q    <= start_count;
        mark_expected_q <= start_expected;
      end
    end
  end

  a_boundary_once :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset)
      boundary |-> !boundary_seen_q && (rx_evt.rx_done != (rx_state == RX_STS)) && $past(
      rx_state
  ) == RX_SFD)
  else $error("boundary not once per frame or outside the SFD state");

  a_boundary_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary |-> last_seen_q && mark_valid_q && mark_count_q == boundary_frame_q &&
      boundary_time == mark_expected_q)
  else $error("boundary time differs from the frame start after the last SFD symbol");

  a_no_dec_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_dec_valid |-> !last_seen_q && frame_state == RX_PREAMBLE)
  else $error("decision after dec_last or outside PREAMBLE");

  // DECISION DEADLINE (acquisition timing included)
  sym_cnt_t latest_start_q;
  logic     latest_known_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latest_known_q <= 1'b0;
    end else if (frame_detect) begin
      latest_known_q <= 1'b1;
      latest_start_q <= start_found ? start_count : '0;
    end else if (start_found) begin
      latest_start_q <= start_count;
    end
  end

  // Frame k+1 must not have started before the cycle that carries decision k.
  sym_cnt_t dec_lead;

  assign dec_lead = frame_dec_sym - latest_start_q;

  a_dec_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_dec_valid && latest_known_q && !frame_detect |->
      !dec_lead[SYM_CNT_W-1])
  else $error("decision later than the start of the next frame");

  // SOFT VALUE SPACING (acquisition contract)
  int unsigned since_soft_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_soft_q <= SOFT_SPACING;
    end else if (acq_soft_valid) begin
      since_soft_q <= 1;
    end else if (since_soft_q < SOFT_SPACING) begin
      since_soft_q <= since_soft_q + 1;
    end
  end

  // SFD AFTER THE FIRST CHANNEL ESTIMATE
  // Values before the first estimate come with a zero amplitude. A rake hit
  // needs S values after it and an offset hit two zero decisions after it.
  logic [SFD_LEN_W-1:0] estimated_q;  // values with a nonzero dead zone since the detection

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      estimated_q <= '0;
    end else if (acq_soft_valid && rx_state == RX_PREAMBLE && !acq_amplitude[SOFT_W-1] &&
                 (acq_amplitude >> 2) != '0 && estimated_q != '1) begin
      estimated_q <= estimated_q + SFD_LEN_W'(1);
    end
  end

  a_rake_hit_estimated :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit && !hit_offset && rx_state == RX_PREAMBLE |-> estimated_q >= sfd_len)
  else $error("rake hit over soft values from before the first channel estimate");

  a_offset_hit_estimated :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit && hit_offset && rx_state == RX_PREAMBLE |-> estimated_q >= SFD_LEN_W'(2))
  else $error("offset hit taken before two rake decisions after the first channel estimate");

  a_soft_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_soft_valid && rx_state == RX_PREAMBLE |-> since_soft_q >= SOFT_SPACING)
  else $error("soft values closer than the window sum allows");

endmodule

bind eu_sfd eu_sfd_checker u_sfd_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .stream_valid     (stream.valid),
    .stream_sample    (stream.sample),
    .stream_lane_valid(stream.lane_valid),
    .stream_skip      (stream.skip),
    .stream_phase     (stream.phase),
    .acq_search       (acq.search),
    .acq_detect       (acq.detect),
    .acq_lost         (acq.lost),
    .acq_origin_addr  (acq.origin_addr),
    .acq_soft_valid   (acq.soft_valid),
    .acq_amplitude    (acq.amplitude),
    .frame_valid      (frame.valid),
    .frame_sample     (frame.sample),
    .frame_lane_valid (frame.lane_valid),
    .frame_addr       (frame.addr),
    .frame_sym_start  (frame.sym_start),
    .frame_sym_count  (frame.sym_count),
    .frame_detect     (frame.detect),
    .frame_state      (frame.state),
    .frame_dec_valid  (frame.dec_valid),
    .frame_dec_sym    (frame.dec_sym),
    .frame_dec_last   (frame.dec_last),
    .sym_len          (u_timebase.len_q),
    .hit              (hit),
    .hit_sym          (hit_sym),
    .hit_offset       (offset_won),
    .sfd_len          (u_detect.len_q),
    .clear            (clear),
    .drop             (drop),
    .arm              (u_ctrl.arm),
    .counter          (rx_time.counter),
    .boundary         (rx_time.boundary),
    .boundary_time    (rx_time.boundary_time),
    .rx_frame         (rx_time.rx_frame),
    .rx_abort         (rx_time.rx_abort),
    .restart          (front_ctrl.restart),
    .agc_freeze       (front_ctrl.agc_freeze),
    .rx_start         (csr.rx_start),
    .abort            (csr.abort),
    .rx_state         (csr.rx_state),
    .rx_evt           (csr.rx_evt),
    .rx_en            (rx_en),
    .sts_enable       (u_sts.sts_enable),
    .sts_start        (sts_time.start),
    .sts_stop         (sts_time.stop),
    .sts_last         (sts_time.last),
    .sts_lane_valid   (sts_time.lane_valid),
    .sts_skip         (sts_time.skip)
);

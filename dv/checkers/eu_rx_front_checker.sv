// Stream and AGC invariants of the receive front.
module eu_rx_front_checker
  import eu_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 adc_valid,
    input logic                 valid,
    input csample_t [LANES-1:0] sample,
    input logic     [LANES-1:0] lane_valid,
    input logic     [LANES-1:0] skip,
    input frac_t    [LANES-1:0] phase,
    input logic                 restart,
    input logic                 agc_freeze,
    input drift_t               drift,
    input logic                 agc_enable,
    input logic     [      3:0] agc_window_log2,
    input logic     [AGC_W-1:0] agc_init,
    input logic     [      7:0] agc_target,
    input logic                 window_done,
    input logic     [     27:0] window_mean,
    input logic     [AGC_W-1:0] agc_code
);

  localparam sample_t SAMPLE_MIN = sample_t'(-SAMPLE_MAX - 1);
  localparam drift_t ONE_WRAP_DRIFT = drift_t'(1 << (DRIFT_W - 2));
  localparam int unsigned AGE_W = 17;

  // PORT HISTORY
  logic [FRONT_LATENCY:1] valid_history;
  logic [FRONT_LATENCY:1] zero_drift_history;
  logic [FRONT_LATENCY:1] small_drift_history;
  logic                   drift_small;

  assign drift_small = (drift <= ONE_WRAP_DRIFT) && (drift >= -ONE_WRAP_DRIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[FRONT_LATENCY-1:1], adc_valid};
    end
    zero_drift_history  <= {zero_drift_history[FRONT_LATENCY-1:1], drift == '0};
    small_drift_history <= {small_drift_history[FRONT_LATENCY-1:1], drift_small};
  end

  // LANE COUNTS
  logic [2:0] wraps;
  logic       samples_legal;
  logic       idle_lanes_zero;
  logic       phases_equal;

  always_comb begin
    wraps           = '0;
    samples_legal   = 1'b1;
    idle_lanes_zero = 1'b1;
    phases_equal    = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      wraps = wraps + 3'(skip[lane]) + 3'(!lane_valid[lane]);
      if (sample[lane].i == SAMPLE_MIN || sample[lane].q == SAMPLE_MIN) samples_legal = 1'b0;
      if (!lane_valid[lane] && (phase[lane] != '0 || sample[lane] != '0)) idle_lanes_zero = 1'b0;
      if (phase[lane] != phase[0]) phases_equal = 1'b0;
    end
  end

  // STREAM
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) valid == valid_history[FRONT_LATENCY]);

  a_no_min_sample :
  assert property (@(posedge clk) disable iff (!rst_n) samples_legal);

  a_idle_cycle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !valid |-> lane_valid == '0 && skip == '0);

  a_idle_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n) idle_lanes_zero);

  a_skip_on_valid_lane :
  assert property (@(posedge clk) disable iff (!rst_n) (skip & ~lane_valid) == '0);

  a_skip_or_gap :
  assert property (@(posedge clk) disable iff (!rst_n) valid && skip != '0 |-> lane_valid == '1);

  a_wraps_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> wraps <= 3'd2);

  a_one_wrap_small_drift :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && small_drift_history[FRONT_LATENCY] |-> wraps <= 3'd1);

  a_zero_drift_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && zero_drift_history[FRONT_LATENCY] |-> lane_valid == '1 && skip == '0 && phases_equal);

  // AGC
  logic [AGC_W-1:0] previous_code;
  logic             previous_restart;
  logic             previous_rst_n;
  logic             previous_hold;
  logic [AGE_W-1:0] code_age;
  logic             code_event;
  logic             code_step;
  logic [AGE_W-1:0] window_cycles;
  logic [      3:0] window_log2_last;
  logic [      3:0] window_log2_end;  // value at the last sample of the window

  assign code_event = agc_code != previous_code || previous_restart || !previous_rst_n;
  assign code_step = rst_n && previous_rst_n && !previous_restart && agc_code != previous_code;
  assign window_cycles = AGE_W'(1) << window_log2_end;

  always_ff @(posedge clk) begin
    previous_code    <= agc_code;
    previous_restart <= restart;
    previous_rst_n   <= rst_n;
    previous_hold    <= agc_freeze || !agc_enable;
    window_log2_last <= agc_window_log2;
    window_log2_end  <= window_log2_last;
    if (!rst_n) begin
      code_age <= '0;
    end else if (code_event) begin
      code_age <= '0;
    end else if (code_age != '1) begin
      code_age <= code_age + AGE_W'(1);
    end
  end

  // After reset the code must be the reset value of agc_init, which the
  // register block already gives, and not the value sampled at the reset edge.
  a_agc_init :
  assert property (@(posedge clk) rst_n && (previous_restart || !previous_rst_n) |->
      agc_code == (previous_rst_n ? $past(
      agc_init
  ) : agc_init));

  a_agc_single_step :
  assert property (@(posedge clk) code_step |->
      agc_code == previous_code + AGC_W'(1) || agc_code == previous_code - AGC_W'(1));

  a_agc_hold :
  assert property (@(posedge clk) rst_n && previous_rst_n && !previous_restart && previous_hold |->
      agc_code == previous_code);

  // The step direction is checked against the window mean that the AGC
  // formed, because that sum is not visible at the ports.
  logic [5:0] restart_history;
  logic       step_due;
  logic       code_up;
  logic       code_down;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_history <= '0;
    end else begin
      restart_history <= {restart_history[4:0], restart};
    end
  end

  assign step_due = rst_n && window_done && agc_enable && !agc_freeze && !restart &&
      restart_history == '0;
  assign code_up = window_mean < 28'(agc_target) && agc_code != '1;
  assign code_down = window_mean > 28'(agc_target) && agc_code != '0;

  a_agc_step_up :
  assert property (@(posedge clk) step_due && code_up |=> agc_code == $past(agc_code) + AGC_W'(1));

  a_agc_step_down :
  assert property (@(posedge clk) step_due && code_down |=> agc_code == $past(
      agc_code
  ) - AGC_W'(1));

  a_agc_no_step :
  assert property (@(posedge clk) step_due && !code_up && !code_down |=> $stable(agc_code));

  // The age saturates, so the window is compared one below rather than the
  // age one above, which would wrap at the saturated value.
  a_agc_window_spacing :
  assert property (@(posedge clk) code_step |-> code_age >= window_cycles - AGE_W'(1));

  // COVER POINTS
  c_slip_skip :
  cover property (@(posedge clk) disable iff (!rst_n) valid && skip != '0);
  c_slip_hold :
  cover property (@(posedge clk) disable iff (!rst_n) valid && lane_valid != '1);

endmodule

bind eu_rx_front eu_rx_front_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .adc_valid      (adc_valid),
    .valid          (stream.valid),
    .sample         (stream.sample),
    .lane_valid     (stream.lane_valid),
    .skip           (stream.skip),
    .phase          (stream.phase),
    .restart        (ctrl.restart),
    .agc_freeze     (ctrl.agc_freeze),
    .drift          (ctrl.drift),
    .agc_enable     (csr.front_cfg.agc_enable),
    .agc_window_log2(csr.front_cfg.agc_window_log2),
    .agc_init       (csr.front_cfg.agc_init),
    .agc_target     (csr.front_cfg.agc_target),
    .window_done    (u_agc.window_done),
    .window_mean    (u_agc.mean),
    .agc_code       (csr.agc_code)
);

// Receive front: DC removal, AGC, timing interpolator and derotator.
module eu_rx_front
  import eu_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    adc_valid,
    input logic                  [LANES*ADC_W-1:0] adc_i,
    input logic                  [LANES*ADC_W-1:0] adc_q,
          eu_stream_if.src                         stream,
          eu_front_ctrl_if.front                   ctrl,
          eu_csr_if.front                          csr
);

  localparam int unsigned RAILS = 2;
  localparam int unsigned Y_W = 12;
  localparam int unsigned V_W = 12;
  localparam int unsigned RESTART_DEPTH = 6;
  localparam int unsigned INTERP_STAGE = 7;
  localparam int unsigned DEROT_STAGE = 10;

  // VALID AND RESTART PIPELINES
  logic [FRONT_LATENCY:1] stage_valid;
  logic [RESTART_DEPTH:1] stage_restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= '0;
      stage_restart <= '0;
    end else begin
      stage_valid   <= {stage_valid[FRONT_LATENCY-1:1], adc_valid};
      stage_restart <= {stage_restart[RESTART_DEPTH-1:1], ctrl.restart};
    end
  end

  // INPUT REGISTERS
  adc_t x_s1[RAILS][LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      x_s1[0][lane] <= adc_i[lane*ADC_W+:ADC_W];
      x_s1[1][lane] <= adc_q[lane*ADC_W+:ADC_W];
    end
  end

  // DC REMOVAL
  logic signed [Y_W-1:0] y_s3[RAILS][LANES];

  eu_front_dc u_dc (
      .clk       (clk),
      .rst_n     (rst_n),
      .dc_shift  (csr.front_cfg.dc_shift),
      .x_s1      (x_s1),
      .valid_s2  (stage_valid[2]),
      .restart_s2(stage_restart[2]),
      .y_s3      (y_s3)
  );

  // AGC
  eu_front_agc u_agc (
      .clk            (clk),
      .rst_n          (rst_n),
      .agc_enable     (csr.front_cfg.agc_enable),
      .agc_window_log2(csr.front_cfg.agc_window_log2),
      .agc_target     (csr.front_cfg.agc_target),
      .agc_init       (csr.front_cfg.agc_init),
      .agc_freeze     (ctrl.agc_freeze),
      .restart        (ctrl.restart),
      .restart_stage  (stage_restart),
      .valid_s5       (stage_valid[5]),
      .y_s3           (y_s3),
      .agc_code       (csr.agc_code)
  );

  // INTERPOLATOR
  logic        [LANES-1:0] lane_valid_s7;
  logic        [LANES-1:0] skip_s7;
  frac_t                   phase_s7      [LANES];
  logic signed [  V_W-1:0] v_s7          [RAILS] [LANES];

  eu_front_interp u_interp (
      .clk          (clk),
      .rst_n        (rst_n),
      .drift        (ctrl.drift),
      .valid_s2     (stage_valid[2]),
      .restart_s2   (stage_restart[2]),
      .y_s3         (y_s3),
      .lane_valid_s7(lane_valid_s7),
      .skip_s7      (skip_s7),
      .phase_s7     (phase_s7),
      .v_s7         (v_s7)
  );

  // DEROTATOR
  sample_t z_s10[RAILS][LANES];

  eu_front_derot u_derot (
      .clk       (clk),
      .rst_n     (rst_n),
      .nco_freq  (csr.front_cfg.nco_freq),
      .fine_freq (ctrl.fine_freq),
      .phase_step(ctrl.phase_step),
      .valid_s3  (stage_valid[3]),
      .restart_s3(stage_restart[3]),
      .v_s7      (v_s7),
      .z_s10     (z_s10)
  );

  // LATENCY PADDING
  logic    [LANES-1:0] lane_valid_pipe[INTERP_STAGE+1:FRONT_LATENCY-1];
  logic    [LANES-1:0] skip_pipe      [INTERP_STAGE+1:FRONT_LATENCY-1];
  frac_t               phase_pipe     [INTERP_STAGE+1:FRONT_LATENCY-1] [LANES];
  sample_t             z_pipe         [ DEROT_STAGE+1:FRONT_LATENCY-1] [RAILS] [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = INTERP_STAGE + 1; stage < FRONT_LATENCY; stage++) begin
        lane_valid_pipe[stage] <= '0;
        skip_pipe[stage]       <= '0;
      end
    end else begin
      lane_valid_pipe[INTERP_STAGE+1] <= lane_valid_s7;
      skip_pipe[INTERP_STAGE+1]       <= skip_s7;
      for (int stage = INTERP_STAGE + 2; stage < FRONT_LATENCY; stage++) begin
        lane_valid_pipe[stage] <= lane_valid_pipe[stage-1];
        skip_pipe[stage]       <= skip_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    phase_pipe[INTERP_STAGE+1] <= phase_s7;
    for (int stage = INTERP_STAGE + 2; stage < FRONT_LATENCY; stage++) begin
      phase_pipe[stage] <= phase_pipe[stage-1];
    end
    z_pipe[DEROT_STAGE+1] <= z_s10;
    for (int stage = DEROT_STAGE + 2; stage < FRONT_LATENCY; stage++) begin
      z_pipe[stage] <= z_pipe[stage-1];
    end
  end

  // STREAM OUTPUT
  logic     [LANES-1:0] out_lane_valid;
  logic     [LANES-1:0] out_skip;
  frac_t    [LANES-1:0] out_phase;
  csample_t [LANES-1:0] out_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_lane_valid <= '0;
      out_skip       <= '0;
      out_phase      <= '0;
      out_sample     <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic keep;
        keep = stage_valid[FRONT_LATENCY-1] && lane_valid_pipe[FRONT_LATENCY-1][lane];
        out_lane_valid[lane] <= keep;
        out_skip[lane]       <= keep && skip_pipe[FRONT_LATENCY-1][lane];
        out_phase[lane]      <= keep ? phase_pipe[FRONT_LATENCY-1][lane] : '0;
        out_sample[lane].i   <= keep ? z_pipe[FRONT_LATENCY-1][0][lane] : '0;
        out_sample[lane].q   <= keep ? z_pipe[FRONT_LATENCY-1][1][lane] : '0;
      end
    end
  end

  assign stream.valid      = stage_valid[FRONT_LATENCY];
  assign stream.lane_valid = out_lane_valid;
  assign stream.skip       = out_skip;
  assign stream.phase      = out_phase;
  assign stream.sample     = out_sample;

endmodule

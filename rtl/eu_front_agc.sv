// Mean-magnitude AGC loop of the receive front.
module eu_front_agc
  import eu_pkg::*;
#(
    localparam int unsigned RAILS = 2,
    localparam int unsigned Y_W = 12,
    localparam int unsigned RESTART_DEPTH = 6
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          agc_enable,
    input  logic        [            3:0] agc_window_log2,
    input  logic        [            7:0] agc_target,
    input  logic        [      AGC_W-1:0] agc_init,
    input  logic                          agc_freeze,
    input  logic                          restart,
    input  logic        [RESTART_DEPTH:1] restart_stage,
    input  logic                          valid_s5,
    input  logic signed [        Y_W-1:0] y_s3           [RAILS][LANES],
    output logic        [      AGC_W-1:0] agc_code
);

  localparam int unsigned MAG_W = Y_W;  // |I|+|Q| of one sample
  localparam int unsigned MSUM_W = MAG_W + 2;
  localparam int unsigned WINDOW_ACC_W = 28;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned MEAN_SHIFT = 4;  // 4 lanes, 4 fraction bits to output LSB
  localparam logic [AGC_W-1:0] CODE_MAX = '1;

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [MSUM_W-1:0] msum_t;
  typedef logic [WINDOW_ACC_W-1:0] acc_t;

  function automatic mag_t magnitude(logic signed [Y_W-1:0] value);
    logic [Y_W-1:0] negated;
    negated = -value;
    return value[Y_W-1] ? negated : value;
  endfunction

  // SAMPLE MAGNITUDE
  mag_t mag_s4[LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      mag_s4[lane] <= magnitude(y_s3[0][lane]) + magnitude(y_s3[1][lane]);
    end
  end

  // LANE SUM
  msum_t msum_s5;

  always_ff @(posedge clk) begin
    msum_s5 <= (MSUM_W'(mag_s4[0]) + MSUM_W'(mag_s4[1])) +
        (MSUM_W'(mag_s4[2]) + MSUM_W'(mag_s4[3]));
  end

  // WINDOW
  acc_t               window_acc;
  logic [COUNT_W-1:0] window_count;
  logic [COUNT_W-1:0] window_last;
  acc_t               window_sum;
  logic [        4:0] window_shift;
  logic               window_done;
  acc_t               acc_next;

  assign window_last = (COUNT_W'(1) << agc_window_log2) - COUNT_W'(1);
  assign acc_next    = window_acc + WINDOW_ACC_W'(msum_s5);

  always_ff @(posedge clk) begin
    if (!rst_n || restart_stage[5]) begin
      window_acc   <= '0;
      window_count <= '0;
      window_done  <= 1'b0;
    end else if (valid_s5) begin
      if (window_count >= window_last) begin
        window_acc   <= '0;
        window_count <= '0;
        window_done  <= 1'b1;
      end else begin
        window_acc   <= acc_next;
        window_count <= window_count + COUNT_W'(1);
        window_done  <= 1'b0;
      end
    end else begin
      window_done <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      window_sum   <= acc_next;
      window_shift <= 5'(agc_window_log2) + 5'(MEAN_SHIFT);
    end
  end

  // STEP DECISION
  acc_t mean;
  logic restart_pending;
  logic step_allowed;

  assign mean            = window_sum >> window_shift;
  assign restart_pending = |restart_stage;
  assign step_allowed    = window_done && agc_enable && !agc_freeze && !restart_pending;

  always_ff @(posedge clk) begin
    // The reset value is a constant, because FRONT_CFG still holds the old
    // AGC_INIT in the cycle that the reset acts.
    if (!rst_n) begin
      agc_code <= AGC_INIT_RESET;
    end else if (restart) begin
      agc_code <= agc_init;
    end else if (step_allowed) begin
      if (mean < acc_t'(agc_target)) begin
        if (agc_code != CODE_MAX) agc_code <= agc_code + AGC_W'(1);
      end else if (mean > acc_t'(agc_target)) begin
        if (agc_code != '0) agc_code <= agc_code - AGC_W'(1);
      end
    end
  end

endmodule

// Iterative vectoring CORDIC for the loop phase detector, one step a cycle.
module eu_loop_cordic
  import eu_pkg::*;
#(
    localparam int unsigned IN_W    = SOFT_W,
    localparam int unsigned ANGLE_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic signed [   IN_W-1:0] x_in,
    input  logic signed [   IN_W-1:0] y_in,
    output logic                      busy,
    output logic                      done,
    output logic signed [ANGLE_W-1:0] angle
);

  localparam int unsigned STEPS = 12;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned GUARD_W = 6;  // keeps the shifted terms of small inputs
  localparam int unsigned WORK_W = IN_W + 2 + GUARD_W;  // gain of 1.65 after the pre-rotation
  localparam logic signed [ANGLE_W-1:0] QUARTER_TURN = ANGLE_W'(16384);
  localparam logic signed [ANGLE_W-1:0] ATAN[STEPS] = '{
      16'sd8192,
      16'sd4836,
      16'sd2555,
      16'sd1297,
      16'sd651,
      16'sd326,
      16'sd163,
      16'sd81,
      16'sd41,
      16'sd20,
      16'sd10,
      16'sd5
  };

  typedef logic signed [WORK_W-1:0] work_t;

  work_t              x;
  work_t              y;
  logic  [STEP_W-1:0] step;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      step <= '0;
    end else begin
      done <= busy && step == STEP_W'(STEPS - 1);
      if (start && !busy) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        busy <= step != STEP_W'(STEPS - 1);
        step <= step + STEP_W'(1);
      end
    end
  end

  // PRE-ROTATION AND STEPS
  work_t x_wide;
  work_t y_wide;

  assign x_wide = WORK_W'(x_in) <<< GUARD_W;
  assign y_wide = WORK_W'(y_in) <<< GUARD_W;

  always_ff @(posedge clk) begin
    if (start && !busy) begin
      if (x_in < 0 && y_in >= 0) begin
        x     <= y_wide;
        y     <= -x_wide;
        angle <= QUARTER_TURN;
      end else if (x_in < 0) begin
        x     <= -y_wide;
        y     <= x_wide;
        angle <= -QUARTER_TURN;
      end else begin
        x     <= x_wide;
        y     <= y_wide;
        angle <= '0;
      end
    end else if (busy) begin
      if (y >= 0) begin
        x     <= x + (y >>> step);
        y     <= y - (x >>> step);
        angle <= angle + ATAN[step];
      end else begin
        x     <= x - (y >>> step);
        y     <= y + (x >>> step);
        angle <= angle - ATAN[step];
      end
    end
  end

endmodule

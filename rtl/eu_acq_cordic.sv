// Iterative vectoring CORDIC giving the angle of (x, y) in 2^-16 turn, one step a cycle.
module eu_acq_cordic
  import eu_acq_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic signed [CORDIC_W-1:0] x_in,
    input  logic signed [CORDIC_W-1:0] y_in,
    output logic                       out_valid,
    output logic signed [ ANGLE_W-1:0] angle
);

  localparam int unsigned STEP_W = $clog2(CORDIC_STEPS);
  localparam logic signed [ANGLE_W-1:0] QUARTER_TURN = ANGLE_W'(16384);
  localparam logic signed [ANGLE_W-1:0] ATAN[CORDIC_STEPS] = '{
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
      16'sd5,
      16'sd3,
      16'sd1,
      16'sd1,
      16'sd0
  };

  logic signed [CORDIC_W-1:0] x;
  logic signed [CORDIC_W-1:0] y;
  logic signed [ ANGLE_W-1:0] z;
  logic        [  STEP_W-1:0] step;
  logic                       busy;
  logic                       last_step;

  assign last_step = busy && step == STEP_W'(CORDIC_STEPS - 1);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      step      <= '0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= last_step && !in_valid;
      if (in_valid) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        busy <= !last_step;
        step <= step + 1'b1;
      end
    end
  end

  // PRE-ROTATION AND MICRO-ROTATIONS
  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (x_in < 0 && y_in >= 0) begin
        x <= y_in;
        y <= -x_in;
        z <= QUARTER_TURN;
      end else if (x_in < 0) begin
        x <= -y_in;
        y <= x_in;
        z <= -QUARTER_TURN;
      end else begin
        x <= x_in;
        y <= y_in;
        z <= '0;
      end
    end else if (busy) begin
      if (y >= 0) begin
        x <= x + (y >>> step);
        y <= y - (x >>> step);
        z <= z + ATAN[step];
      end else begin
        x <= x - (y >>> step);
        y <= y + (x >>> step);
        z <= z - ATAN[step];
      end
    end
  end

  assign angle = z;

endmodule

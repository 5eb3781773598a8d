// Pipelined vectoring CORDIC giving the angle of (x, y) in 2^-16 turn.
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

  logic signed [  CORDIC_W-1:0] x     [CORDIC_STEPS+1];
  logic signed [  CORDIC_W-1:0] y     [CORDIC_STEPS+1];
  logic signed [   ANGLE_W-1:0] z     [CORDIC_STEPS+1];
  logic        [CORDIC_STEPS:0] valid;

  // PRE-ROTATION INTO THE RIGHT HALF PLANE
  always_ff @(posedge clk) begin
    if (x_in < 0 && y_in >= 0) begin
      x[0] <= y_in;
      y[0] <= -x_in;
      z[0] <= QUARTER_TURN;
    end else if (x_in < 0) begin
      x[0] <= -y_in;
      y[0] <= x_in;
      z[0] <= -QUARTER_TURN;
    end else begin
      x[0] <= x_in;
      y[0] <= y_in;
      z[0] <= '0;
    end
  end

  // MICRO-ROTATIONS
  for (genvar i = 0; i < CORDIC_STEPS; i++) begin : g_step
    always_ff @(posedge clk) begin
      if (y[i] >= 0) begin
        x[i+1] <= x[i] + (y[i] >>> i);
        y[i+1] <= y[i] - (x[i] >>> i);
        z[i+1] <= z[i] + ATAN[i];
      end else begin
        x[i+1] <= x[i] - (y[i] >>> i);
        y[i+1] <= y[i] + (x[i] >>> i);
        z[i+1] <= z[i] - ATAN[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[CORDIC_STEPS-1:0], in_valid};
    end
  end

  assign out_valid = valid[CORDIC_STEPS];
  assign angle     = z[CORDIC_STEPS];

endmodule

// Double exponential smoothing of the integrator over the updates of the last preamble gain set.
module eu_loop_smooth
  import eu_pkg::*;
#(
    localparam int unsigned INT_W    = NCO_W + 16,
    localparam int unsigned SMOOTH_W = INT_W + 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,        // restart or coarse load
    input  logic                       step,         // update of the last preamble set
    input  logic signed [   INT_W-1:0] integrator,
    output logic                       trend_valid,
    output logic signed [SMOOTH_W-1:0] level
);

  typedef logic signed [SMOOTH_W-1:0] smooth_t;

  // The integrator is still settling and jitters at the end of a short
  // preamble, so the preamble estimate is a double exponential smoothing of
  // the integrator over the updates of gain set 2. The level 2*S1 - S2
  // carries no lag for a steady drift.
  localparam int unsigned SMOOTH_SHIFT = 4;

  logic    smooth_in;
  logic    level_step;
  logic    smooth_first;
  logic    smooth_step;
  logic    smooth_seed;
  smooth_t smooth1;
  smooth_t smooth2;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      smooth_in    <= 1'b0;
      smooth_first <= 1'b1;
      smooth_step  <= 1'b0;
      smooth_seed  <= 1'b0;
      level_step   <= 1'b0;
      trend_valid  <= 1'b0;
    end else begin
      smooth_in   <= step;
      smooth_step <= smooth_in;
      smooth_seed <= smooth_in && smooth_first;
      level_step  <= smooth_step;
      if (smooth_in) smooth_first <= 1'b0;
      if (level_step) trend_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smooth1 <= '0;
      smooth2 <= '0;
      level   <= '0;
    end else begin
      if (smooth_in) begin
        smooth1 <= smooth_first ? smooth_t'(integrator) :
            smooth1 + ((smooth_t'(integrator) - smooth1) >>> SMOOTH_SHIFT);
      end
      if (smooth_step) begin
        smooth2 <= smooth_seed ? smooth1 : smooth2 + ((smooth1 - smooth2) >>> SMOOTH_SHIFT);
      end
      if (level_step) level <= (smooth1 <<< 1) - smooth2;
    end
  end

endmodule

// DC estimate and subtraction on the I and Q rails of the receive front.
module eu_front_dc
  import eu_pkg::*;
#(
    localparam int unsigned RAILS = 2,
    localparam int unsigned Y_W   = 12
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic        [    3:0] dc_shift,
    input  adc_t                  x_s1      [RAILS][LANES],
    input  logic                  valid_s2,
    input  logic                  restart_s2,
    output logic signed [Y_W-1:0] y_s3      [RAILS][LANES]
);

  localparam int unsigned EST_FRAC_W = 20;
  localparam int unsigned EST_W = ADC_W + EST_FRAC_W;
  localparam int unsigned SUM_W = ADC_W + 2;
  localparam int unsigned Y_FRAC_W = 4;
  localparam int unsigned EST_CUT = EST_FRAC_W - Y_FRAC_W;

  typedef logic signed [EST_W-1:0] est_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // LANE SUMS
  adc_t x_s2  [RAILS] [LANES];
  sum_t sum_s2[RAILS];

  always_ff @(posedge clk) begin
    x_s2 <= x_s1;
    for (int rail = 0; rail < RAILS; rail++) begin
      sum_s2[rail] <= (SUM_W'(x_s1[rail][0]) + SUM_W'(x_s1[rail][1])) +
          (SUM_W'(x_s1[rail][2]) + SUM_W'(x_s1[rail][3]));
    end
  end

  // ESTIMATE UPDATE
  est_t estimate[RAILS];
  est_t estimate_next[RAILS];

  // The loop closes in one cycle, so the subtract and shift are refolded into
  // one three-input add. The scaled lane sum has no bits below the shift, which
  // leaves ~E >>> dc_shift plus one when the low dc_shift bits of E are zero.
  logic [EST_W-1:0] low_mask;

  assign low_mask = ~({EST_W{1'b1}} << dc_shift);

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      est_t scaled_sum;
      est_t shifted_complement;
      est_t carry;
      scaled_sum = EST_W'(sum_s2[rail]) <<< (EST_FRAC_W - 2 - 32'(dc_shift));
      shifted_complement = (~estimate[rail]) >>> dc_shift;
      carry = est_t'((estimate[rail] & low_mask) == '0);
      estimate_next[rail] = estimate[rail] + scaled_sum + shifted_complement + carry;
    end
  end

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      if (!rst_n || restart_s2) begin
        estimate[rail] <= '0;
      end else if (valid_s2) begin
        estimate[rail] <= estimate_next[rail];
      end
    end
  end

  // SUBTRACTION
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (valid_s2) begin
          y_s3[rail][lane] <= (Y_W'(x_s2[rail][lane]) <<< Y_FRAC_W) -
              Y_W'(estimate[rail] >>> EST_CUT);
        end else begin
          y_s3[rail][lane] <= '0;
        end
      end
    end
  end

endmodule

// Clock offset and drift word from the loop integrator, in 16-bit product blocks.
module eu_loop_scale
  import eu_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic signed   [31:0] freq,          // integrator, 2^-8 NCO unit
    input  logic          [31:0] recip,         // carrier reciprocal, u11.21
    output clock_offset_t        clock_offset,
    output logic                 offset_sat,    // clock_offset is clamped
    output drift_t               drift
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned OFFSET_SHIFT = 29;
  localparam int unsigned DRIFT_SHIFT = 27;
  localparam logic [HALF_W-1:0] DRIFT_SCALE = 16'd34360;  // 2^8 / 10^6 in 2^-27
  localparam logic signed [36:0] OFFSET_MAX = 37'sd2147483647;
  localparam logic signed [36:0] OFFSET_MIN = -37'sd2147483648;

  // PARTIAL PRODUCTS
  logic signed [33:0] high_high_s1;
  logic signed [33:0] high_low_s1;
  logic signed [33:0] low_high_s1;
  logic        [31:0] low_low_s1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_high_s1 <= '0;
      high_low_s1  <= '0;
      low_high_s1  <= '0;
      low_low_s1   <= '0;
    end else begin
      high_high_s1 <= 34'(signed'(freq[31:16])) * 34'(signed'({1'b0, recip[31:16]}));
      high_low_s1  <= 34'(signed'(freq[31:16])) * 34'(signed'({1'b0, recip[15:0]}));
      low_high_s1  <= 34'(signed'({1'b0, freq[15:0]})) * 34'(signed'({1'b0, recip[31:16]}));
      low_low_s1   <= freq[15:0] * recip[15:0];
    end
  end

  // MIDDLE SUM
  logic signed [34:0] middle_s2;
  logic signed [33:0] high_high_s2;
  logic        [31:0] low_low_s2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      middle_s2    <= '0;
      high_high_s2 <= '0;
      low_low_s2   <= '0;
    end else begin
      middle_s2    <= 35'(high_low_s1) + 35'(low_high_s1);
      high_high_s2 <= high_high_s1;
      low_low_s2   <= low_low_s1;
    end
  end

  // LOW WORD WITH ROUNDING
  // Only the carry and the three bits above the shift are kept.
  logic        [33:0] low_sum;
  logic        [ 1:0] low_carry_s3;
  logic        [ 2:0] low_top_s3;
  logic signed [18:0] middle_top_s3;
  logic signed [33:0] high_high_s3;

  assign low_sum = 34'(low_low_s2) + {2'b00, middle_s2[15:0], 16'h0000} +
      (34'd1 << (OFFSET_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_carry_s3  <= '0;
      low_top_s3    <= '0;
      middle_top_s3 <= '0;
      high_high_s3  <= '0;
    end else begin
      low_carry_s3  <= low_sum[33:32];
      low_top_s3    <= low_sum[31:OFFSET_SHIFT];
      middle_top_s3 <= middle_s2[34:16];
      high_high_s3  <= high_high_s2;
    end
  end

  logic unused_low;

  assign unused_low = ^low_sum[OFFSET_SHIFT-1:0];

  // HIGH WORD
  logic signed [33:0] high_s4;
  logic        [ 2:0] low_top_s4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_s4    <= '0;
      low_top_s4 <= '0;
    end else begin
      high_s4    <= high_high_s3 + 34'(middle_top_s3) + 34'(signed'({1'b0, low_carry_s3}));
      low_top_s4 <= low_top_s3;
    end
  end

  // CLAMP
  logic signed [36:0] offset_wide;

  assign offset_wide = {high_s4, low_top_s4};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_offset <= '0;
      offset_sat   <= 1'b0;
    end else begin
      offset_sat <= offset_wide > OFFSET_MAX || offset_wide < OFFSET_MIN;
      if (offset_wide > OFFSET_MAX) clock_offset <= clock_offset_t'(OFFSET_MAX);
      else if (offset_wide < OFFSET_MIN) clock_offset <= clock_offset_t'(OFFSET_MIN);
      else clock_offset <= clock_offset_t'(offset_wide);
    end
  end

  // DRIFT PRODUCTS
  logic signed [33:0] drift_high_s6;
  logic        [31:0] drift_low_s6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drift_high_s6 <= '0;
      drift_low_s6  <= '0;
    end else begin
      drift_high_s6 <= 34'(signed'(clock_offset[31:16])) * 34'(signed'({1'b0, DRIFT_SCALE}));
      drift_low_s6  <= clock_offset[15:0] * DRIFT_SCALE;
    end
  end

  // DRIFT SUM
  // The low product is added with its 16 low bits dropped, which the 27-bit
  // shift discards anyway.
  logic        [32:0] drift_low_sum;
  logic        [16:0] drift_low_s7;
  logic signed [33:0] drift_high_s7;
  logic signed [34:0] drift_sum_s8;

  assign drift_low_sum = 33'(drift_low_s6) + (33'd1 << (DRIFT_SHIFT - 1));

  logic unused_drift_low;

  assign unused_drift_low = ^drift_low_sum[HALF_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drift_low_s7  <= '0;
      drift_high_s7 <= '0;
      drift_sum_s8  <= '0;
    end else begin
      drift_low_s7  <= drift_low_sum[32:HALF_W];
      drift_high_s7 <= drift_high_s6;
      drift_sum_s8  <= 35'(drift_high_s7) + 35'(signed'({1'b0, drift_low_s7}));
    end
  end

  // A fast remote clock packs its samples closer, so the drift takes the
  // opposite sign of the clock offset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drift <= '0;
    end else begin
      drift <= -drift_t'(drift_sum_s8 >>> (DRIFT_SHIFT - HALF_W));
    end
  end

endmodule

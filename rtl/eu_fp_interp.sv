// Corrected parabolic fit around the path top and the 10.6 first-path index.
module eu_fp_interp
  import eu_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     start,
    input  cir_idx_t top,
    input  power_t   power_before,
    input  power_t   power_top,
    input  power_t   power_after,
    input  cir_len_t size,
    input  logic     cyclic,
    output logic     done,
    output fp_idx_t  first_path
);

  localparam int unsigned DIFF_W = POWER_W + 1;
  localparam int unsigned SPLIT_W = 29;
  localparam int unsigned UPPER_W = POWER_W - SPLIT_W;
  localparam int unsigned X_FRAC = 12;  // vertex offset in 1/4096 sample
  localparam int unsigned X_W = X_FRAC;  // 0 to 2048
  localparam int unsigned NUM_W = POWER_W + X_FRAC - 1;
  localparam int unsigned SQ_W = 11;
  localparam int unsigned PROD_W = 2 * X_W;
  localparam int unsigned CORRECTION_W = 10;
  localparam int unsigned V_W = 16;
  localparam int unsigned U_W = FRAC_W + 1;
  localparam int unsigned F_W = FP_IDX_W + 2;

  // Odd correction polynomial x + x(1/4 - x^2)(a + b x^2) for the raised-cosine
  // pulse at two samples per chip, with a and b in 1/4096.
  localparam logic signed [V_W-1:0] CORR_A = 16'sd8996;
  localparam logic signed [V_W-1:0] CORR_B = -16'sd23675;
  localparam logic [SQ_W-1:0] QUARTER = SQ_W'(1024);

  // STAGE VALIDS
  logic [3:0] fit_valid;
  logic [4:0] poly_valid;
  logic       div_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fit_valid  <= '0;
      poly_valid <= '0;
      done       <= 1'b0;
    end else begin
      fit_valid  <= {fit_valid[2:0], start};
      poly_valid <= {poly_valid[3:0], div_done};
      done       <= poly_valid[4];
    end
  end

  // SIDE DIFFERENCES, LOW HALVES
  logic [SPLIT_W:0] left_lo, right_lo;
  logic [UPPER_W-1:0] top_hi, before_hi, after_hi;
  cir_idx_t top_reg;

  always_ff @(posedge clk) begin
    if (start) begin
      left_lo   <= {1'b0, power_top[SPLIT_W-1:0]} - {1'b0, power_before[SPLIT_W-1:0]};
      right_lo  <= {1'b0, power_top[SPLIT_W-1:0]} - {1'b0, power_after[SPLIT_W-1:0]};
      top_hi    <= power_top[POWER_W-1:SPLIT_W];
      before_hi <= power_before[POWER_W-1:SPLIT_W];
      after_hi  <= power_after[POWER_W-1:SPLIT_W];
      top_reg   <= top;
    end
  end

  // SIDE DIFFERENCES, HIGH HALVES
  logic signed [DIFF_W-1:0] left, right;

  always_ff @(posedge clk) begin
    left <= {
      (UPPER_W + 1)'(top_hi) - (UPPER_W + 1)'(before_hi) - (UPPER_W + 1)'(left_lo[SPLIT_W]),
      left_lo[SPLIT_W-1:0]
    };
    right <= {
      (UPPER_W + 1)'(top_hi) - (UPPER_W + 1)'(after_hi) - (UPPER_W + 1)'(right_lo[SPLIT_W]),
      right_lo[SPLIT_W-1:0]
    };
  end

  // SUM AND SKEW, LOW HALVES
  logic [SPLIT_W:0] sum_lo, skew_lo, skew_neg_lo;
  logic [UPPER_W-1:0] left_hi, right_hi;
  logic is_top;

  always_ff @(posedge clk) begin
    sum_lo      <= {1'b0, left[SPLIT_W-1:0]} + {1'b0, right[SPLIT_W-1:0]};
    skew_lo     <= {1'b0, left[SPLIT_W-1:0]} - {1'b0, right[SPLIT_W-1:0]};
    skew_neg_lo <= {1'b0, right[SPLIT_W-1:0]} - {1'b0, left[SPLIT_W-1:0]};
    left_hi     <= left[POWER_W-1:SPLIT_W];
    right_hi    <= right[POWER_W-1:SPLIT_W];
    is_top      <= !left[DIFF_W-1] && !right[DIFF_W-1] && (left != '0 || right != '0);
  end

  // SUM AND SKEW, HIGH HALVES
  logic [DIFF_W-1:0] denominator;
  logic [POWER_W-1:0] skew_abs;
  logic skew_negative;
  logic [UPPER_W:0] skew_hi;
  logic [UPPER_W-1:0] skew_neg_hi;

  assign skew_hi = (UPPER_W + 1)'(left_hi) - (UPPER_W + 1)'(right_hi) - (UPPER_W + 1)'(skew_lo[SPLIT_W]);
  assign skew_neg_hi = right_hi - left_hi - UPPER_W'(skew_neg_lo[SPLIT_W]);

  always_ff @(posedge clk) begin
    denominator <= is_top ? {(UPPER_W + 1)'(left_hi) + (UPPER_W + 1)'(right_hi) +
                             (UPPER_W + 1)'(sum_lo[SPLIT_W]), sum_lo[SPLIT_W-1:0]} : DIFF_W'(1);
    skew_negative <= skew_hi[UPPER_W];
    if (!is_top) skew_abs <= '0;
    else if (skew_hi[UPPER_W]) skew_abs <= {skew_neg_hi, skew_neg_lo[SPLIT_W-1:0]};
    else skew_abs <= {skew_hi[UPPER_W-1:0], skew_lo[SPLIT_W-1:0]};
  end

  // VERTEX OFFSET
  logic [X_W-1:0] quotient;
  logic unused_div_busy;
  logic [DIFF_W-1:0] unused_div_remainder;

  eu_div_iter #(
      .NUM_W  (NUM_W),
      .DEN_W  (DIFF_W),
      .QUO_W  (X_W),
      .SLICE_W(32)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (fit_valid[3]),
      .num      ({skew_abs, (X_FRAC - 1)'(0)}),
      .den      (denominator),
      .busy     (unused_div_busy),
      .done     (div_done),
      .quotient (quotient),
      .remainder(unused_div_remainder)
  );

  // CORRECTION POLYNOMIAL
  logic [X_W-1:0] x1, x2, x3, x4;
  logic [SQ_W-1:0] square;
  logic [SQ_W-1:0] margin;
  logic signed [V_W+SQ_W:0] bent;
  logic [V_W-1:0] weight;
  logic [CORRECTION_W-1:0] cubic;
  logic [CORRECTION_W-1:0] correction;
  logic [PROD_W-1:0] x_squared;
  logic [PROD_W-1:0] x_margin;
  logic [CORRECTION_W+V_W-1:0] cubic_weight;

  assign x_squared = PROD_W'(quotient) * PROD_W'(quotient);
  assign x_margin = PROD_W'(x2) * PROD_W'(margin);
  assign cubic_weight = (CORRECTION_W + V_W)'(cubic) * (CORRECTION_W + V_W)'(weight);

  always_ff @(posedge clk) begin
    x1         <= quotient;
    square     <= SQ_W'(x_squared >> X_FRAC);
    x2         <= x1;
    margin     <= QUARTER - square;
    bent       <= CORR_B * $signed({1'b0, square});
    x3         <= x2;
    weight     <= CORR_A + V_W'(bent >>> X_FRAC);
    cubic      <= CORRECTION_W'(x_margin >> X_FRAC);
    x4         <= x3;
    correction <= CORRECTION_W'(cubic_weight >> X_FRAC);
  end

  // ROUNDING TO ONE UNIT
  // The fit registers hold still from the divider start to the result, so the
  // sign and the top are taken from them directly.
  logic [U_W-1:0] offset;
  logic negative;

  always_ff @(posedge clk)
    offset <= U_W'(((X_W + 1)'(x4) + (X_W + 1)'(correction) + (X_W + 1)'(32)) >> FRAC_W);

  assign negative = skew_negative;

  // FIRST-PATH VALUE
  logic signed [F_W-1:0] position;
  logic signed [F_W-1:0] span;

  assign position = $signed(
      F_W'({top_reg, FRAC_W'(0)})
  ) + (negative ? -$signed(
      F_W'(offset)
  ) : $signed(
      F_W'(offset)
  ));
  assign span = $signed(F_W'({size, FRAC_W'(0)}));

  always_ff @(posedge clk) begin
    if (position >= 0) first_path <= FP_IDX_W'(position);
    else if (cyclic) first_path <= FP_IDX_W'(position + span);
    else first_path <= '0;
  end

endmodule

// Coarse carrier offset from symbol-to-symbol phase around the reference path.
module eu_acq_cfo
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,  // detection
    input logic active,  // state is track
    input code_len_t code_len,
    input delta_log2_t delta_log2,
    input logic [CFO_PAIRS_W-1:0] cfo_pairs,
    input logic base_clear,  // frame timer idle
    input logic chip_ok,  // tracked stream cycle at the correlator output
    input logic [CHIP_LANES-1:0] near_hit,  // offset -1, 0 or +1
    input logic [CHIP_LANES-1:0][1:0] near_index,  // offset + 1
    input corr_t [CHIP_LANES-1:0] y,
    input logic close,
    input logic [WINDOW_W-1:0] window,
    output logic coarse_load,
    output nco_freq_t coarse_freq,

    // MULTIPLIER LENT TO THE SEARCH
    input logic search_take,  // state is search
    input logic [THRESH_W-1:0] search_mult,
    input logic [NOISE_W-1:0] search_noise,
    output logic [NOISE_W+THRESH_W-1:0] search_product
);

  localparam int unsigned NEAR_OFFSETS = 3;  // offsets -1, 0 and +1
  localparam int unsigned NEAR_W = CORR_W + 2;
  typedef struct packed {
    logic signed [NEAR_W-1:0] q;
    logic signed [NEAR_W-1:0] i;
  } near_sum_t;

  // KEPT OUTPUTS AND THEIR SUM
  corr_t     [NEAR_OFFSETS-1:0] near_kept;
  corr_t     [NEAR_OFFSETS-1:0] near_next;
  near_sum_t                    sample;

  always_comb begin
    near_next = near_kept;
    if (chip_ok) begin
      for (int c = 0; c < CHIP_LANES; c++) begin
        if (near_hit[c]) begin
          near_next[near_index[c]] = y[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      near_kept <= '0;
      sample    <= '0;
    end else begin
      near_kept <= near_next;
      sample.i  <= NEAR_W'(near_next[0].i) + NEAR_W'(near_next[1].i) + NEAR_W'(near_next[2].i);
      sample.q  <= NEAR_W'(near_next[0].q) + NEAR_W'(near_next[1].q) + NEAR_W'(near_next[2].q);
    end
  end

  // SYMBOL PAIR PRODUCTS
  // A pair comes once per symbol, so one multiplier forms its four products
  // in turn: ii and qq into the real sum, qi and iq into the imaginary one.
  // The same multiplier later forms the NCO word.
  localparam int unsigned PAIR_STEPS = 4;

  near_sum_t                        last;
  near_sum_t                        pair_prev;
  logic        [    PAIR_STEPS-1:0] pair_step;  // one-hot, product formed this cycle
  logic        [    PAIR_STEPS-1:0] sum_step;  // one-hot, product added this cycle
  logic                             pair_last;
  logic                             take;
  logic signed [        NEAR_W-1:0] factor_now;
  logic signed [        NEAR_W-1:0] factor_prev;
  logic signed [FREQ_PRODUCT_W-1:0] product;

  // Windows 0 and 1 can still hold chips of the search shift, so the
  // pairing starts from window 2.
  logic        [      WINDOW_W-1:0] last_window;

  assign last_window = WINDOW_W'(cfo_pairs) + WINDOW_W'(CFO_FIRST_WINDOW);
  assign take = close && active && window >= WINDOW_W'(CFO_FIRST_WINDOW) && window <= last_window;

  always_ff @(posedge clk) begin
    if (take) begin
      last      <= sample;
      pair_prev <= last;
    end
  end

  always_comb begin
    factor_now  = pair_step[0] || pair_step[3] ? last.i : last.q;
    factor_prev = pair_step[0] || pair_step[2] ? pair_prev.i : pair_prev.q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      pair_step <= '0;
      sum_step  <= '0;
      pair_last <= 1'b0;
    end else begin
      pair_step <= {pair_step[PAIR_STEPS-2:0], take && window != WINDOW_W'(CFO_FIRST_WINDOW)};
      sum_step  <= pair_step;
      if (take) begin
        pair_last <= window == last_window;
      end
    end
  end

  // PAIR SUM
  // One adder serves both sums, because one product arrives a cycle.
  logic signed [CFO_SUM_W-1:0] sum_re;
  logic signed [CFO_SUM_W-1:0] sum_im;
  logic signed [CFO_SUM_W-1:0] sum_next;
  logic                        angle_go;

  always_comb begin
    logic signed [CFO_SUM_W-1:0] sum_old;
    logic                        negate;
    sum_old  = (sum_step[2] || sum_step[3]) ? sum_im : sum_re;
    negate   = sum_step[3];
    sum_next = sum_old + (CFO_SUM_W'(product) ^ {CFO_SUM_W{negate}}) + CFO_SUM_W'(negate);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sum_re   <= '0;
      sum_im   <= '0;
      angle_go <= 1'b0;
    end else begin
      angle_go <= sum_step[PAIR_STEPS-1] && pair_last;
      if (sum_step[0] || sum_step[1]) begin
        sum_re <= sum_next;
      end
      if (sum_step[2] || sum_step[3]) begin
        sum_im <= sum_next;
      end
    end
  end

  // ANGLE
  logic                      angle_valid;
  logic signed [ANGLE_W-1:0] angle;

  eu_acq_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (angle_go),
      .x_in     (CORDIC_W'(sum_re)),
      .y_in     (CORDIC_W'(sum_im)),
      .out_valid(angle_valid),
      .angle    (angle)
  );

  // NCO WORD THROUGH THE RECIPROCAL OF N
  logic        [       RECIP_W-1:0] recip;
  logic        [       RECIP_W-1:0] recip_q;
  logic signed [FREQ_PRODUCT_W-1:0] freq_round;
  logic signed [       ANGLE_W-1:0] factor_a;
  logic signed [         RECIP_W:0] factor_b;
  nco_freq_t                        residual;
  nco_freq_t                        base;
  logic                             product_go;
  logic                             residual_go;
  logic        [               4:0] freq_shift;

  eu_acq_recip u_recip (
      .code_len(code_len),
      .recip   (recip)
  );

  assign freq_shift = 5'(12) + 5'(delta_log2);
  assign freq_round = product + (FREQ_PRODUCT_W'(1) <<< (freq_shift - 1'b1));

  // SHARED MULTIPLIER
  // The angle comes at least 17 cycles after the last pair product, and the
  // pair steps take the multiplier if the two should ever meet. During the
  // search the multiplier forms the detection threshold, and a coarse load
  // is cancelled there anyway. The last pair steps of a dropped frame end
  // long before the first window of the search.
  always_comb begin
    if (|pair_step) begin
      factor_a = ANGLE_W'(factor_now);
      factor_b = (RECIP_W + 1)'(factor_prev);
    end else if (search_take) begin
      factor_a = ANGLE_W'({1'b0, search_mult});
      factor_b = (RECIP_W + 1)'({1'b0, search_noise});
    end else begin
      factor_a = angle;
      factor_b = $signed({1'b0, recip_q});
    end
  end

  assign search_product = (NOISE_W + THRESH_W)'(product);

  always_ff @(posedge clk) begin
    recip_q  <= recip;
    product  <= FREQ_PRODUCT_W'(factor_a) * FREQ_PRODUCT_W'(factor_b);
    residual <= NCO_W'(freq_round >>> freq_shift);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_go  <= 1'b0;
      residual_go <= 1'b0;
      coarse_load <= 1'b0;
      coarse_freq <= '0;
      base        <= '0;
    end else begin
      product_go  <= angle_valid && active && !start;
      residual_go <= product_go && active && !start;
      coarse_load <= residual_go && active && !start;
      if (residual_go && active && !start) begin
        coarse_freq <= base + residual;
        base        <= base + residual;
      end else if (base_clear) begin
        base <= '0;
      end
    end
  end

endmodule

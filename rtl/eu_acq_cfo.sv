// Coarse carrier offset from symbol-to-symbol phase at the reference path.
module eu_acq_cfo
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,        // detection
    input  logic                          active,       // state is track
    input  code_len_t                     code_len,
    input  delta_log2_t                   delta_log2,
    input  logic        [CFO_PAIRS_W-1:0] cfo_pairs,
    input  logic                          base_clear,   // frame timer idle
    input  logic                          close,
    input  logic        [   WINDOW_W-1:0] window,
    input  corr_t                         sample,       // reference output of the closing window
    output logic                          coarse_load,
    output nco_freq_t                     coarse_freq
);

  // SYMBOL PAIR PRODUCTS
  corr_t                           last;
  logic signed [CFO_PRODUCT_W-1:0] prod_ii;
  logic signed [CFO_PRODUCT_W-1:0] prod_qq;
  logic signed [CFO_PRODUCT_W-1:0] prod_qi;
  logic signed [CFO_PRODUCT_W-1:0] prod_iq;
  logic                            pair_go;
  logic                            pair_last;
  logic                            take;

  assign take = close && active && window <= WINDOW_W'(cfo_pairs);

  always_ff @(posedge clk) begin
    if (take) begin
      last <= sample;
    end
    prod_ii <= CFO_PRODUCT_W'(sample.i) * CFO_PRODUCT_W'(last.i);
    prod_qq <= CFO_PRODUCT_W'(sample.q) * CFO_PRODUCT_W'(last.q);
    prod_qi <= CFO_PRODUCT_W'(sample.q) * CFO_PRODUCT_W'(last.i);
    prod_iq <= CFO_PRODUCT_W'(sample.i) * CFO_PRODUCT_W'(last.q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      pair_go   <= 1'b0;
      pair_last <= 1'b0;
    end else begin
      pair_go   <= take && window != '0;
      pair_last <= take && window == WINDOW_W'(cfo_pairs);
    end
  end

  // PAIR SUM
  logic signed [CFO_SUM_W-1:0] sum_re;
  logic signed [CFO_SUM_W-1:0] sum_im;
  logic                        angle_go;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sum_re   <= '0;
      sum_im   <= '0;
      angle_go <= 1'b0;
    end else begin
      angle_go <= pair_go && pair_last;
      if (pair_go) begin
        sum_re <= sum_re + CFO_SUM_W'(prod_ii) + CFO_SUM_W'(prod_qq);
        sum_im <= sum_im + CFO_SUM_W'(prod_qi) - CFO_SUM_W'(prod_iq);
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
  logic signed [FREQ_PRODUCT_W-1:0] freq_product;
  logic signed [FREQ_PRODUCT_W-1:0] freq_round;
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
  assign freq_round = freq_product + (FREQ_PRODUCT_W'(1) <<< (freq_shift - 1'b1));

  always_ff @(posedge clk) begin
    recip_q      <= recip;
    freq_product <= FREQ_PRODUCT_W'(angle) * FREQ_PRODUCT_W'($signed({1'b0, recip_q}));
    residual     <= NCO_W'(freq_round >>> freq_shift);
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

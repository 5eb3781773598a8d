// SFD detection over a window of rake soft values or from the offset search, and the decisions.
module eu_sfd_detect
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic                         arm,
    input logic         [SFD_LEN_W-1:0] sfd_len,
    input sfd_pattern_t                 sfd_pattern,
    input logic         [          7:0] detect_frac,

    // CONTROL
    input logic enable,  // state is RX_PREAMBLE
    input logic clear,   // detection accepted
    input logic drop,    // frame ends in this cycle

    // SOFT VALUES
    input logic     soft_valid,
    input sym_cnt_t soft_sym,
    input soft_t    soft_re,
    input soft_t    amplitude,

    // OFFSET SEARCH
    input logic     offset_hit,
    input sym_cnt_t offset_sym,
    input sym_cnt_t frame_count, // latest frame start at the timebase output

    // SFD FOUND
    output logic     hit,
    output sym_cnt_t hit_sym,
    output logic     hit_offset, // the hit comes from the offset search

    // DECISIONS
    output logic     dec_valid,
    output sym_cnt_t dec_sym,
    output trit_t    dec,
    output logic     dec_last
);

  localparam int unsigned WINDOW = SFD_LEN_MAX;
  localparam int unsigned CHUNK = 16;
  localparam int unsigned CHUNKS = WINDOW / CHUNK;
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS);
  localparam int unsigned PART = 4;
  localparam int unsigned PARTS = CHUNK / PART;
  localparam int unsigned TERM_W = SOFT_W + 1;
  localparam int unsigned PART_W = TERM_W + 2;
  localparam int unsigned TOTAL_W = TERM_W + 4;
  localparam int unsigned SCORE_W = 32;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned NONZERO_W = $clog2(SFD_LEN_MAX + 1);
  localparam int unsigned WEIGHT_W = FRACTION_W + NONZERO_W;
  localparam int unsigned AMP_W = SOFT_W - 1;
  localparam int unsigned AMP_LO_W = 16;
  localparam int unsigned AMP_HI_W = AMP_W - AMP_LO_W;
  localparam int unsigned PRODUCT_W = AMP_W + WEIGHT_W;
  localparam int unsigned THRESH_W = PRODUCT_W - FRACTION_W;
  localparam int unsigned COUNT_W = SFD_LEN_W;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [SCORE_W-1:0] score_t;

  // CONFIGURATION LATCH
  logic [SFD_LEN_W-1:0] len_q;
  logic [   WINDOW-1:0] pat_nonzero_q;
  logic [   WINDOW-1:0] pat_negative_q;
  logic [FRACTION_W-1:0] frac_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_q          <= SFD_LEN_W'(SFD_LEN_MAX);
      pat_nonzero_q  <= '0;
      pat_negative_q <= '0;
      frac_q         <= '0;
    end else if (arm) begin
      if (sfd_len < SFD_LEN_W'(SFD_LEN_MIN)) begin
        len_q <= SFD_LEN_W'(SFD_LEN_MIN);
      end else if (sfd_len > SFD_LEN_W'(SFD_LEN_MAX)) begin
        len_q <= SFD_LEN_W'(SFD_LEN_MAX);
      end else begin
        len_q <= sfd_len;
      end
      for (int j = 0; j < WINDOW; j++) begin
        pat_nonzero_q[j]  <= (sfd_pattern[j] == TRIT_POS) || (sfd_pattern[j] == TRIT_NEG);
        pat_negative_q[j] <= sfd_pattern[j] == TRIT_NEG;
      end
      frac_q <= detect_frac;
    end
  end

  // Window entry m holds the soft value m+1 symbols before the newest, so it meets p[S-2-m].
  logic [WINDOW-1:0] ref_nonzero;
  logic [WINDOW-1:0] ref_negative;
  logic [NONZERO_W-1:0] nonzero_count;

  always_comb begin
    for (int m = 0; m < WINDOW; m++) begin
      if (m + 2 <= int'(len_q)) begin
        ref_nonzero[m]  = pat_nonzero_q[int'(len_q)-2-m];
        ref_negative[m] = pat_negative_q[int'(len_q)-2-m];
      end else begin
        ref_nonzero[m]  = 1'b0;
        ref_negative[m] = 1'b0;
      end
    end
    nonzero_count = '0;
    for (int j = 0; j < WINDOW; j++) begin
      if (j < int'(len_q)) begin
        nonzero_count = nonzero_count + NONZERO_W'(pat_nonzero_q[j]);
      end
    end
  end

  // DERIVED CONSTANTS
  logic [   WINDOW-1:0] ref_nonzero_q;
  logic [   WINDOW-1:0] ref_negative_q;
  logic                 last_nonzero_q;
  logic                 last_negative_q;
  logic [NONZERO_W-1:0] nonzero_q;
  logic [ WEIGHT_W-1:0] weight_q;  // detect_frac times nonzero pattern count

  always_ff @(posedge clk) begin
    ref_nonzero_q   <= ref_nonzero;
    ref_negative_q  <= ref_negative;
    last_nonzero_q  <= pat_nonzero_q[SFD_IDX_W'(len_q-SFD_LEN_W'(1))];
    last_negative_q <= pat_negative_q[SFD_IDX_W'(len_q-SFD_LEN_W'(1))];
    nonzero_q       <= nonzero_count;
    weight_q        <= WEIGHT_W'(frac_q) * WEIGHT_W'(nonzero_q);
  end

  // CAPTURE
  logic                   take;
  logic                   estimated;  // the value has a nonzero dead zone
  logic     [COUNT_W-1:0] count_q;  // values with a nonzero dead zone in a row, saturating
  logic                   in_valid;
  logic                   in_full;
  soft_t                  in_soft;
  soft_t                  in_amp;
  sym_cnt_t               in_sym;

  assign take = soft_valid && enable && !clear;

  // Acquisition sends zero soft values and a zero amplitude until its first
  // channel estimate. A score is compared only over values that came with a
  // nonzero dead zone, so those zeros never lift a window over the threshold.
  assign estimated = !amplitude[SOFT_W-1] && (amplitude[SOFT_W-2:2] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q  <= '0;
      in_valid <= 1'b0;
    end else begin
      if (clear || (take && !estimated)) begin
        count_q <= '0;
      end else if (take && count_q != '1) begin
        count_q <= count_q + COUNT_W'(1);
      end
      in_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_full <= estimated && (count_q >= len_q - COUNT_W'(1));
      in_soft <= soft_re;
      in_amp  <= amplitude;
      in_sym  <= soft_sym;
    end
  end

  // SCORE
  score_t   q_sum_q;  // older S-1 terms of the next score
  logic     sc_valid;
  logic     sc_full;
  score_t   sc_score;
  soft_t    sc_soft;
  soft_t    sc_zone;
  soft_t    sc_zone_neg;
  sym_cnt_t sc_sym;
  soft_t    zone;
  score_t   soft_ext;

  assign zone     = in_amp[SOFT_W-1] ? '0 : (in_amp >> 2);
  assign soft_ext = score_t'(in_soft);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sc_valid <= 1'b0;
    end else begin
      sc_valid <= in_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (!last_nonzero_q) begin
        sc_score <= q_sum_q;
      end else if (last_negative_q) begin
        sc_score <= q_sum_q - soft_ext;
      end else begin
        sc_score <= q_sum_q + soft_ext;
      end
      sc_full     <= in_full;
      sc_soft     <= in_soft;
      sc_zone     <= zone;
      sc_zone_neg <= -zone;
      sc_sym      <= in_sym;
    end
  end

  // WINDOW
  soft_t window_q[WINDOW];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      window_q[0] <= in_soft;
      for (int m = 1; m < WINDOW; m++) begin
        window_q[m] <= window_q[m-1];
      end
    end
  end

  // THRESHOLD
  logic [AMP_W-1:0] amp_clamped;
  logic [AMP_LO_W+WEIGHT_W-1:0] prod_lo_q;
  logic [AMP_HI_W+WEIGHT_W-1:0] prod_hi_q;
  logic [PRODUCT_W-1:0] product_q;
  logic [THRESH_W-1:0] thresh_q;
  logic prod_valid_q;
  logic sum_valid_q;

  assign amp_clamped = in_amp[SOFT_W-1] ? '0 : in_amp[AMP_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
    end else begin
      prod_valid_q <= in_valid;
      sum_valid_q  <= prod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      prod_lo_q <= (AMP_LO_W + WEIGHT_W)'(amp_clamped[AMP_LO_W-1:0]) *
          (AMP_LO_W + WEIGHT_W)'(weight_q);
      prod_hi_q <= (AMP_HI_W + WEIGHT_W)'(amp_clamped[AMP_W-1:AMP_LO_W]) *
          (AMP_HI_W + WEIGHT_W)'(weight_q);
    end
    if (prod_valid_q) begin
      product_q <= PRODUCT_W'(prod_lo_q) + (PRODUCT_W'(prod_hi_q) << AMP_LO_W);
    end
    if (sum_valid_q) begin
      thresh_q <= product_q[PRODUCT_W-1:FRACTION_W] + THRESH_W'(|product_q[FRACTION_W-1:0]);
    end
  end

  // DECISION
  trit_t          sign_dec;
  logic           rake_hit;
  logic           offset_take;
  sym_cnt_t       next_sym_q;  // symbol after the last decision
  sym_cnt_t       offset_dec_sym;
  logic     [1:0] zero_run_q;  // the last two rake decisions were zero

  // A zero threshold, from a zero fraction or an all-zero pattern, never detects.
  assign rake_hit = sc_valid && sc_full && enable && (thresh_q != '0) &&
      (sc_score >= score_t'({1'b0, thresh_q}));
  assign offset_take = offset_hit && enable && !rake_hit && (&zero_run_q);
  assign hit = rake_hit || offset_take;
  assign hit_sym = rake_hit ? sc_sym : offset_sym;
  assign hit_offset = offset_take;

  // An offset hit can come after the decision of its symbol. The last decision
  // then goes to the next undecided symbol with weight zero, which ends the
  // accumulation without adding a symbol that is no preamble.
  assign offset_dec_sym = sc_valid ? sc_sym : (next_sym_q > frame_count) ? next_sym_q : frame_count;

  always_comb begin
    if (sc_soft > sc_zone) begin
      sign_dec = TRIT_POS;
    end else if (sc_soft < sc_zone_neg) begin
      sign_dec = TRIT_NEG;
    end else begin
      sign_dec = TRIT_ZERO;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
      dec_last  <= 1'b0;
    end else begin
      dec_valid <= ((sc_valid && enable) || offset_take) && !drop;
      dec_last  <= hit && !drop;
    end
  end

  // An offset hit counts only once the rake has lost the reference path. In a
  // benign frame the rake finds the SFD itself, and at short codes the search
  // otherwise found it a symbol early at an offset just after a strong path.
  // A zero decision with a zero dead zone comes before the first channel
  // estimate and is not counted, because the rake has lost nothing there.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      zero_run_q <= '0;
    end else if (sc_valid && enable) begin
      zero_run_q <= {zero_run_q[0], (sign_dec == TRIT_ZERO) && (sc_zone != '0)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_sym_q <= '0;
    end else if (sc_valid && enable) begin
      next_sym_q <= sc_sym + sym_cnt_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (sc_valid || offset_take) begin
      dec_sym <= offset_take ? offset_dec_sym : sc_sym;
      if (rake_hit) begin
        dec <= !last_nonzero_q ? TRIT_ZERO : last_negative_q ? TRIT_NEG : TRIT_POS;
      end else if (offset_take) begin
        dec <= TRIT_ZERO;
      end else begin
        dec <= sign_dec;
      end
    end
  end

  // PARTIAL SUM PASS
  logic                   pass_busy_q;
  logic [CHUNK_IDX_W-1:0] pass_chunk_q;
  logic                   read_valid;
  logic [CHUNK_IDX_W-1:0] read_chunk;

  assign read_valid = sc_valid || pass_busy_q;
  assign read_chunk = sc_valid ? '0 : pass_chunk_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_busy_q  <= 1'b0;
      pass_chunk_q <= '0;
    end else if (read_valid) begin
      pass_busy_q  <= read_chunk != CHUNK_IDX_W'(CHUNKS - 1);
      pass_chunk_q <= read_chunk + CHUNK_IDX_W'(1);
    end
  end

  // Terms
  term_t terms_q[CHUNK];
  logic terms_valid_q;
  logic terms_first_q;
  logic terms_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      terms_valid_q <= 1'b0;
    end else begin
      terms_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      for (int m = 0; m < CHUNK; m++) begin
        if (!ref_nonzero_q[int'(read_chunk)*CHUNK+m]) begin
          terms_q[m] <= '0;
        end else if (ref_negative_q[int'(read_chunk)*CHUNK+m]) begin
          terms_q[m] <= -term_t'(window_q[int'(read_chunk)*CHUNK+m]);
        end else begin
          terms_q[m] <= term_t'(window_q[int'(read_chunk)*CHUNK+m]);
        end
      end
      terms_first_q <= read_chunk == '0;
      terms_last_q  <= read_chunk == CHUNK_IDX_W'(CHUNKS - 1);
    end
  end

  // Tree, two levels per stage
  part_t parts_q[PARTS];
  logic parts_valid_q;
  logic parts_first_q;
  logic parts_last_q;
  total_t total_q;
  logic total_valid_q;
  logic total_first_q;
  logic total_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parts_valid_q <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      parts_valid_q <= terms_valid_q;
      total_valid_q <= parts_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (terms_valid_q) begin
      for (int p = 0; p < PARTS; p++) begin
        parts_q[p] <= (part_t'(terms_q[PART*p]) + part_t'(terms_q[PART*p+1])) +
            (part_t'(terms_q[PART*p+2]) + part_t'(terms_q[PART*p+3]));
      end
      parts_first_q <= terms_first_q;
      parts_last_q  <= terms_last_q;
    end
    if (parts_valid_q) begin
      total_q <= (total_t'(parts_q[0]) + total_t'(parts_q[1])) +
          (total_t'(parts_q[2]) + total_t'(parts_q[3]));
      total_first_q <= parts_first_q;
      total_last_q <= parts_last_q;
    end
  end

  // Accumulate
  score_t acc_q;
  score_t acc_next;

  assign acc_next = total_first_q ? score_t'(total_q) : acc_q + score_t'(total_q);

  always_ff @(posedge clk) begin
    if (total_valid_q) begin
      acc_q <= acc_next;
      if (total_last_q) begin
        q_sum_q <= acc_next;
      end
    end
  end

endmodule

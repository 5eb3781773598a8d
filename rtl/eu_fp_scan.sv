// Tap stream scan: tail noise, threshold, window peak and crossing map.
module eu_fp_scan
  import eu_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  cir_len_t                    size,
    input  cir_idx_t                    tail_start,
    input  logic     [             3:0] tail_log2,
    input  cir_idx_t                    window_start,
    input  logic     [             7:0] thresh_mult,
    input  logic                        in_valid,
    input  cir_idx_t                    in_idx,
    input  tap_t                        in_tap,
    input  logic                        in_last,
    output logic                        done,
    output power_t                      noise,
    output logic                        peak_valid,
    output power_t                      peak_power,
    output cir_idx_t                    peak_idx,
    output logic     [CIR_TAPS_MAX-1:0] crossings
);

  // Window taps wait this many cycles after the noise adder, so the threshold
  // already holds the last tail tap when the first window tap is compared.
  localparam int unsigned THRESH_DELAY = 5;
  localparam int unsigned CMP_W = POWER_W + 1;
  localparam int unsigned CMP_LO_W = CMP_W / 2;
  localparam int unsigned OFFSET_W = CIR_LEN_W + 1;

  typedef struct packed {
    cir_idx_t idx;
    logic     tail;
    logic     window;
    logic     last;
  } tag_t;

  typedef struct packed {
    logic   valid;
    tag_t   tag;
    power_t power;
  } delayed_t;

  // CLASSIFICATION
  logic signed [OFFSET_W-1:0] tail_offset;
  logic        [OFFSET_W-1:0] tail_distance;
  tag_t                       in_tag;

  assign tail_offset   = OFFSET_W'(in_idx) - OFFSET_W'(tail_start);
  assign tail_distance = tail_offset < 0 ? tail_offset + OFFSET_W'(size) : tail_offset;

  always_comb begin
    in_tag.idx    = in_idx;
    in_tag.tail   = (tail_distance >> tail_log2) == '0;
    in_tag.window = !in_tag.tail && in_idx >= window_start;
    in_tag.last   = in_last;
  end

  // POWER
  logic   power_valid;
  power_t power;
  tag_t   power_tag;

  eu_fp_power #(
      .TAG_W($bits(tag_t))
  ) u_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tap   (in_tap),
      .in_tag   (in_tag),
      .out_valid(power_valid),
      .out_power(power),
      .out_tag  (power_tag)
  );

  // NOISE AND THRESHOLD
  logic [POWER_W:0] threshold;

  eu_fp_noise u_noise (
      .clk        (clk),
      .clear      (clear),
      .add_valid  (power_valid && power_tag.tail),
      .add_power  (power),
      .tail_log2  (tail_log2),
      .thresh_mult(thresh_mult),
      .noise      (noise),
      .threshold  (threshold)
  );

  // THRESHOLD DELAY
  delayed_t delay_line[THRESH_DELAY];
  delayed_t delayed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < THRESH_DELAY; s++) delay_line[s].valid <= 1'b0;
    end else begin
      delay_line[0].valid <= power_valid;
      for (int s = 1; s < THRESH_DELAY; s++) delay_line[s].valid <= delay_line[s-1].valid;
    end
  end

  always_ff @(posedge clk) begin
    delay_line[0].tag   <= power_tag;
    delay_line[0].power <= power;
    for (int s = 1; s < THRESH_DELAY; s++) begin
      delay_line[s].tag   <= delay_line[s-1].tag;
      delay_line[s].power <= delay_line[s-1].power;
    end
  end

  assign delayed = delay_line[THRESH_DELAY-1];

  // THRESHOLD COMPARE
  logic     [CMP_W-1:0] compared;
  logic                 cmp_valid;
  logic                 cmp_window;
  logic                 cmp_last;
  cir_idx_t             cmp_idx;
  logic                 cmp_hi_gt;
  logic                 cmp_hi_eq;
  logic                 cmp_lo_ge;

  assign compared = CMP_W'(delayed.power);

  always_ff @(posedge clk) begin
    if (!rst_n) cmp_valid <= 1'b0;
    else cmp_valid <= delayed.valid;
  end

  always_ff @(posedge clk) begin
    cmp_window <= delayed.tag.window;
    cmp_last   <= delayed.tag.last;
    cmp_idx    <= delayed.tag.idx;
    cmp_hi_gt  <= compared[CMP_W-1:CMP_LO_W] > threshold[CMP_W-1:CMP_LO_W];
    cmp_hi_eq  <= compared[CMP_W-1:CMP_LO_W] == threshold[CMP_W-1:CMP_LO_W];
    cmp_lo_ge  <= compared[CMP_LO_W-1:0] >= threshold[CMP_LO_W-1:0];
  end

  // CROSSING MAP
  always_ff @(posedge clk) begin
    if (clear) crossings <= '0;
    else if (cmp_valid && cmp_window && (cmp_hi_gt || (cmp_hi_eq && cmp_lo_ge)))
      crossings[cmp_idx] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) done <= 1'b0;
    else done <= cmp_valid && cmp_last;
  end

  // PEAK
  eu_fp_peak u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (delayed.valid && delayed.tag.window),
      .in_power  (delayed.power),
      .in_idx    (delayed.tag.idx),
      .peak_valid(peak_valid),
      .peak_power(peak_power),
      .peak_idx  (peak_idx)
  );

endmodule

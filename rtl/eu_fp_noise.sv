// Tail power sum, noise floor and crossing threshold.
module eu_fp_noise
  import eu_pkg::*;
(
    input  logic                    clk,
    input  logic                    clear,
    input  logic                    add_valid,
    input  logic                    add_plain,     // lower tail half, plain power
    input  power_t                  add_power,
    input  logic   [           3:0] tail_log2,     // already clamped to the CIR size
    input  logic   [           1:0] lag_log2,      // tail difference lag, 0 for the plain mean
    input  logic   [           7:0] thresh_mult,
    input  logic                    side_on,       // STS: add the sidelobe level of the peak
    input  logic   [FP_LEVEL_W-1:0] pulses_level,
    input  power_t                  peak_power,    // zero for an empty window
    output power_t                  result_noise,
    output logic   [     POWER_W:0] threshold
);

  localparam int unsigned SUM_W = POWER_W + CIR_IDX_W;
  localparam int unsigned SUM_LO_W = 34;
  localparam int unsigned SUM_HI_W = SUM_W - SUM_LO_W;
  localparam int unsigned MULT_W = 8;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned PP_W = BLOCK_W + MULT_W;
  localparam int unsigned TOP_BLOCK_W = POWER_W - 3 * BLOCK_W;
  localparam int unsigned PROD_W = POWER_W + MULT_W;
  localparam int unsigned PROD_LO_W = 32;
  localparam int unsigned PROD_HI_W = PROD_W - PROD_LO_W;
  localparam int unsigned FRAC_BITS = 4;  // thresh_mult is u4.4

  // TAIL SUMS
  // The carry out of the low half joins the high half one cycle later, so a
  // sum settles one cycle after its last add.
  logic   [SUM_LO_W-1:0] sum_lo;
  logic   [SUM_HI_W-1:0] sum_hi;
  logic                  sum_carry;
  power_t                addend;
  logic   [SUM_LO_W-1:0] plain_lo;
  logic   [SUM_HI_W-1:0] plain_hi;
  logic                  plain_carry;
  power_t                plain_addend;

  assign addend       = add_valid && !add_plain ? add_power : '0;
  assign plain_addend = add_valid && add_plain ? add_power : '0;

  always_ff @(posedge clk) begin
    if (clear) begin
      sum_lo      <= '0;
      sum_hi      <= '0;
      sum_carry   <= 1'b0;
      plain_lo    <= '0;
      plain_hi    <= '0;
      plain_carry <= 1'b0;
    end else begin
      {sum_carry, sum_lo} <= (SUM_LO_W + 1)'(sum_lo) + (SUM_LO_W + 1)'(addend[SUM_LO_W-1:0]);
      sum_hi <= sum_hi + SUM_HI_W'(addend[POWER_W-1:SUM_LO_W]) + SUM_HI_W'(sum_carry);
      {plain_carry, plain_lo} <= (SUM_LO_W + 1)'(plain_lo) +
          (SUM_LO_W + 1)'(plain_addend[SUM_LO_W-1:0]);
      plain_hi <= plain_hi + SUM_HI_W'(plain_addend[POWER_W-1:SUM_LO_W]) + SUM_HI_W'(plain_carry);
    end
  end

  // MEANS BY SHIFT
  // The plain sum covers half the tail, so it is shifted one bit less. For the
  // STS the same shifter takes twice the peak power over 2^lev(M), the
  // sidelobe level.
  localparam int unsigned SHIFT_W = 5;

  power_t               noise;
  power_t               plain;
  logic   [  SUM_W-1:0] shift_in;
  logic   [SHIFT_W-1:0] shift_by;

  assign shift_in = side_on ? SUM_W'(peak_power) : {plain_hi, plain_lo};
  assign shift_by = side_on ? SHIFT_W'(pulses_level - 1'b1) : SHIFT_W'(tail_log2 - 1'b1);

  always_ff @(posedge clk) begin
    noise <= POWER_W'({sum_hi, sum_lo} >> tail_log2);
    plain <= POWER_W'(shift_in >> shift_by);
  end

  // COPY POWER AND STS NOISE
  // The plain mean less the difference mean is the mean power of the code
  // copies, in two halves with the carry between them. For the STS the same
  // adder forms the tail mean plus the sidelobe level.
  localparam int unsigned COPY_LO_W = POWER_W / 2;
  localparam int unsigned COPY_HI_W = POWER_W - COPY_LO_W;

  logic [COPY_LO_W-1:0] copy_lo;
  logic                 copy_carry;
  logic [COPY_HI_W-1:0] plain_top;
  logic [  COPY_HI_W:0] noise_top;
  logic [COPY_LO_W-1:0] copy_lo_late;
  logic [  COPY_HI_W:0] copy_hi;
  logic [COPY_LO_W-1:0] noise_low;

  // The noise is inverted for the copy difference, with the carry in set.
  assign noise_low = side_on ? noise[COPY_LO_W-1:0] : ~noise[COPY_LO_W-1:0];

  always_ff @(posedge clk) begin
    {copy_carry, copy_lo} <= (COPY_LO_W + 1)'(plain[COPY_LO_W-1:0]) + (COPY_LO_W + 1)'(noise_low) +
        (COPY_LO_W + 1)'(!side_on);
    plain_top <= plain[POWER_W-1:COPY_LO_W];
    noise_top <= side_on ? {1'b0, noise[POWER_W-1:COPY_LO_W]} : ~{1'b0, noise[POWER_W-1:COPY_LO_W]};
    copy_hi <= (COPY_HI_W + 1)'(plain_top) + noise_top + (COPY_HI_W + 1)'(copy_carry);
    copy_lo_late <= copy_lo;
  end

  assign result_noise = side_on ? {copy_hi[COPY_HI_W-1:0], copy_lo_late} : noise;

  // No copy can stand above 2 delta times the mean copy power, and the bar
  // sits one octave higher for the error of the two means.
  localparam int unsigned BAR_SHIFT_MAX = 4;
  localparam int unsigned BAR_W = POWER_W + BAR_SHIFT_MAX;

  logic [BAR_W-1:0] bar_wide;
  logic [POWER_W:0] copy_bar;

  assign bar_wide = BAR_W'({copy_hi[COPY_HI_W-1:0], copy_lo_late}) << (3'(lag_log2) + 3'd1);

  always_ff @(posedge clk) begin
    if (lag_log2 == '0 || copy_hi[COPY_HI_W]) copy_bar <= '0;
    else if (bar_wide[BAR_W-1:POWER_W] != '0) copy_bar <= {1'b1, POWER_W'(0)};
    else copy_bar <= (POWER_W + 1)'(bar_wide);
  end

  // THRESHOLD PRODUCT
  logic [PP_W-1:0] pp0, pp1, pp2;
  logic [TOP_BLOCK_W+MULT_W-1:0] pp3;

  always_ff @(posedge clk) begin
    pp0 <= PP_W'(noise[BLOCK_W-1:0]) * PP_W'(thresh_mult);
    pp1 <= PP_W'(noise[2*BLOCK_W-1:BLOCK_W]) * PP_W'(thresh_mult);
    pp2 <= PP_W'(noise[3*BLOCK_W-1:2*BLOCK_W]) * PP_W'(thresh_mult);
    pp3 <= (TOP_BLOCK_W + MULT_W)'(noise[POWER_W-1:3*BLOCK_W]) * (TOP_BLOCK_W + MULT_W)'(thresh_mult);
  end

  // Even and odd blocks do not overlap, so each row is a concatenation.
  logic [PROD_W-1:0] row_even, row_odd;

  assign row_even = {TOP_BLOCK_W'(0), pp2, MULT_W'(0), pp0};
  assign row_odd  = {pp3, MULT_W'(0), pp1, BLOCK_W'(0)};

  logic [PROD_LO_W-1:0] prod_lo;
  logic                 prod_carry;
  logic [PROD_HI_W-1:0] even_hi, odd_hi;

  always_ff @(posedge clk) begin
    {prod_carry, prod_lo} <= (PROD_LO_W + 1)'(row_even[PROD_LO_W-1:0]) +
        (PROD_LO_W + 1)'(row_odd[PROD_LO_W-1:0]);
    even_hi <= row_even[PROD_W-1:PROD_LO_W];
    odd_hi <= row_odd[PROD_W-1:PROD_LO_W];
  end

  // THRESHOLD AND CLAMP
  logic [PROD_HI_W-1:0] prod_hi;
  logic [   PROD_W-1:0] product;

  assign prod_hi = even_hi + odd_hi + PROD_HI_W'(prod_carry);
  assign product = {prod_hi, prod_lo};

  logic [POWER_W:0] noise_bar;

  always_ff @(posedge clk) begin
    if (product[PROD_W-1:POWER_W+FRAC_BITS] != '0) noise_bar <= {1'b1, POWER_W'(0)};
    else noise_bar <= (POWER_W + 1)'(product >> FRAC_BITS);
  end

  // THRESHOLD
  // A zero multiple keeps the threshold at zero, so every window tap crosses.
  always_ff @(posedge clk) begin
    if (thresh_mult == '0) threshold <= '0;
    else if (copy_bar > noise_bar) threshold <= copy_bar;
    else threshold <= noise_bar;
  end

endmodule

// Tail power sum, noise floor and crossing threshold.
module eu_fp_noise
  import eu_pkg::*;
(
    input  logic                    clk,
    input  logic                    clear,
    input  logic                    add_valid,
    input  power_t                  add_power,
    input  logic   [           3:0] tail_log2,     // already clamped to the CIR size
    input  logic   [           1:0] lag_log2,      // copy classes 2^lag_log2
    input  logic                    copy_cancel,
    input  logic   [           7:0] thresh_mult,
    input  logic                    side_on,       // STS: add the sidelobe level of the peak
    input  logic   [FP_LEVEL_W-1:0] pulses_level,
    input  power_t                  peak_power,    // zero for an empty window
    input  logic                    copy_valid,    // raw power of a lower tail half tap
    output power_t                  result_noise,
    output logic   [     POWER_W:0] threshold,
    output power_t                  copy_bar       // zero without cancellation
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
  localparam int unsigned SHIFT_W = 5;

  // TAIL SUM
  // The carry out of the low half joins the high half one cycle later, so the
  // sum settles one cycle after its last add.
  logic   [SUM_LO_W-1:0] sum_lo;
  logic   [SUM_HI_W-1:0] sum_hi;
  logic                  sum_carry;
  power_t                addend;

  assign addend = add_valid ? add_power : '0;

  always_ff @(posedge clk) begin
    if (clear) begin
      sum_lo    <= '0;
      sum_hi    <= '0;
      sum_carry <= 1'b0;
    end else begin
      {sum_carry, sum_lo} <= (SUM_LO_W + 1)'(sum_lo) + (SUM_LO_W + 1)'(addend[SUM_LO_W-1:0]);
      sum_hi <= sum_hi + SUM_HI_W'(addend[POWER_W-1:SUM_LO_W]) + SUM_HI_W'(sum_carry);
    end
  end

  // COPY RESIDUAL BAR
  // The raw power of the lower tail half holds the copies. The bar stands
  // COPY_BAR_SHIFT octaves under its mean and settles long before the upper
  // half ends.
  localparam int unsigned COPY_BAR_SHIFT = 2;

  logic   [SUM_LO_W-1:0] copy_lo;
  logic   [SUM_HI_W-1:0] copy_hi;
  logic                  copy_carry;
  power_t                copy_addend;
  logic   [ SHIFT_W-1:0] copy_shift;

  assign copy_addend = copy_valid ? add_power : '0;
  assign copy_shift  = SHIFT_W'(tail_log2) + SHIFT_W'(COPY_BAR_SHIFT - 1);

  always_ff @(posedge clk) begin
    if (clear) begin
      copy_lo    <= '0;
      copy_hi    <= '0;
      copy_carry <= 1'b0;
    end else begin
      {copy_carry, copy_lo} <= (SUM_LO_W + 1)'(copy_lo) + (SUM_LO_W + 1)'(copy_addend[SUM_LO_W-1:0]);
      copy_hi <= copy_hi + SUM_HI_W'(copy_addend[POWER_W-1:SUM_LO_W]) + SUM_HI_W'(copy_carry);
    end
  end

  always_ff @(posedge clk) begin
    if (copy_cancel) copy_bar <= POWER_W'({copy_hi, copy_lo} >> copy_shift);
    else copy_bar <= '0;
  end

  // MEANS BY SHIFT
  // A corrected tap also carries the noise of its class mean, 2^lag_log2 over
  // 2^tail_log2 of the tap noise, which the second shift takes straight from
  // the sum. For the STS the same shifter takes twice the peak power over
  // 2^lev(M), the sidelobe level.
  power_t               noise;
  power_t               extra;
  logic   [  SUM_W-1:0] shift_in;
  logic   [SHIFT_W-1:0] shift_by;

  assign shift_in = side_on ? SUM_W'(peak_power) : copy_cancel ? {sum_hi, sum_lo} : '0;
  assign shift_by = side_on ? SHIFT_W'(pulses_level - 1'b1) :
      {tail_log2, 1'b0} - SHIFT_W'(lag_log2);

  always_ff @(posedge clk) begin
    noise <= POWER_W'({sum_hi, sum_lo} >> tail_log2);
    extra <= POWER_W'(shift_in >> shift_by);
  end

  // NOISE SUM
  // The tap noise plus the class noise sets the preamble threshold. For the STS
  // the same adder forms the tail mean plus the sidelobe level, which only
  // enters the result.
  localparam int unsigned TOTAL_LO_W = POWER_W / 2;
  localparam int unsigned TOTAL_HI_W = POWER_W - TOTAL_LO_W;

  logic   [TOTAL_LO_W-1:0] total_lo;
  logic                    total_carry;
  logic   [TOTAL_HI_W-1:0] noise_top;
  logic   [TOTAL_HI_W-1:0] extra_top;
  logic   [TOTAL_LO_W-1:0] total_lo_late;
  logic   [TOTAL_HI_W-1:0] total_hi;
  power_t                  total;
  power_t                  bar_base;

  always_ff @(posedge clk) begin
    {total_carry, total_lo} <= (TOTAL_LO_W + 1)'(noise[TOTAL_LO_W-1:0]) +
        (TOTAL_LO_W + 1)'(extra[TOTAL_LO_W-1:0]);
    noise_top <= noise[POWER_W-1:TOTAL_LO_W];
    extra_top <= extra[POWER_W-1:TOTAL_LO_W];
    total_hi <= noise_top + extra_top + TOTAL_HI_W'(total_carry);
    total_lo_late <= total_lo;
  end

  // The total stays under 2^57, so it never wraps.
  assign total        = {total_hi, total_lo_late};
  assign result_noise = side_on ? total : noise;
  assign bar_base     = side_on ? noise : total;

  // THRESHOLD PRODUCT
  logic [PP_W-1:0] pp0, pp1, pp2;
  logic [TOP_BLOCK_W+MULT_W-1:0] pp3;

  always_ff @(posedge clk) begin
    pp0 <= PP_W'(bar_base[BLOCK_W-1:0]) * PP_W'(thresh_mult);
    pp1 <= PP_W'(bar_base[2*BLOCK_W-1:BLOCK_W]) * PP_W'(thresh_mult);
    pp2 <= PP_W'(bar_base[3*BLOCK_W-1:2*BLOCK_W]) * PP_W'(thresh_mult);
    pp3 <= (TOP_BLOCK_W + MULT_W)'(bar_base[POWER_W-1:3*BLOCK_W]) * (TOP_BLOCK_W + MULT_W)'(thresh_mult);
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

  // A zero multiple gives a zero product, so every window tap crosses.
  always_ff @(posedge clk) begin
    if (product[PROD_W-1:POWER_W+FRAC_BITS] != '0) threshold <= {1'b1, POWER_W'(0)};
    else threshold <= (POWER_W + 1)'(product >> FRAC_BITS);
  end

endmodule

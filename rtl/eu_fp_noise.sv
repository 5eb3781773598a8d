// Tail power sum, noise floor and crossing threshold.
module eu_fp_noise
  import eu_pkg::*;
(
    input  logic               clk,
    input  logic               clear,
    input  logic               add_valid,
    input  power_t             add_power,
    input  logic   [      3:0] tail_log2,    // already clamped to the CIR size
    input  logic   [      7:0] thresh_mult,
    output power_t             noise,
    output logic   [POWER_W:0] threshold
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

  // TAIL SUM
  // The carry out of the low half joins the high half one cycle later, so the
  // sum settles one cycle after the last add.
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

  // MEAN BY SHIFT
  always_ff @(posedge clk) noise <= POWER_W'({sum_hi, sum_lo} >> tail_log2);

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

  always_ff @(posedge clk) begin
    if (product[PROD_W-1:POWER_W+FRAC_BITS] != '0) threshold <= {1'b1, POWER_W'(0)};
    else threshold <= (POWER_W + 1)'(product >> FRAC_BITS);
  end

endmodule

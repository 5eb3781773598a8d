// Loop filter shifts of one phase sample, with the offsets of the frame configuration.
module eu_loop_gain
  import eu_pkg::*;
#(
    localparam int unsigned GAIN_SETS   = 6,
    localparam int unsigned SHIFT_W     = 6,
    localparam int unsigned GEAR_W      = $clog2(SYM_CNT_W),
    localparam int unsigned EFF_SHIFT_W = SHIFT_W + 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       gain_auto,
    input  sym_len_t                   sym_samples,
    input  logic                       spacing8,
    input  logic     [    SHIFT_W-1:0] kp_shift   [GAIN_SETS],
    input  logic     [    SHIFT_W-1:0] ki_shift   [GAIN_SETS],
    input  logic     [            2:0] set,
    input  logic     [     GEAR_W-1:0] gear,
    output logic     [EFF_SHIFT_W-1:0] kp,
    output logic     [EFF_SHIFT_W-1:0] ki
);

  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned SUM_W = EFF_SHIFT_W + 2;
  localparam int unsigned GAIN_STS = 3;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // CONFIGURATION OFFSETS
  // The register shifts suit N = 508 and STS pulses every 4 chips. The
  // preamble KI falls by round(log2(508 / N)), and the bounds below are 508
  // times odd powers of the square root of two. The STS KI rises by one at
  // spacing 8, because the integral path acts once per sample and a block
  // then spans twice the samples.
  offset_t pre_offset;
  offset_t sts_offset;

  function automatic offset_t symbol_offset(sym_len_t n);
    if (n <= sym_len_t'(22)) return offset_t'(5);
    if (n <= sym_len_t'(44)) return offset_t'(4);
    if (n <= sym_len_t'(89)) return offset_t'(3);
    if (n <= sym_len_t'(179)) return offset_t'(2);
    if (n <= sym_len_t'(359)) return offset_t'(1);
    if (n <= sym_len_t'(718)) return offset_t'(0);
    return offset_t'(-1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_offset <= '0;
      sts_offset <= '0;
    end else begin
      pre_offset <= gain_auto ? -symbol_offset(sym_samples) : '0;
      sts_offset <= gain_auto && spacing8 ? offset_t'(1) : '0;
    end
  end

  // SHIFTS
  // A preamble shift that the offset takes below zero is held at zero.
  offset_t set_offset;
  sum_t    ki_sum;

  assign set_offset = set >= 3'(GAIN_STS) ? sts_offset : pre_offset;
  assign ki_sum = sum_t'(ki_shift[set]) + (sum_t'(gear) <<< 1) + sum_t'(set_offset);
  assign kp = EFF_SHIFT_W'(kp_shift[set]) + EFF_SHIFT_W'(gear);
  assign ki = ki_sum < 0 ? '0 : EFF_SHIFT_W'(ki_sum);

endmodule

// Wide sum or absolute difference settled over 32-bit slices, one slice per cycle.
module eu_tsr_range_alu #(
    parameter int unsigned OPERAND_W = 80,
    parameter int unsigned SLICE_W   = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic                 subtract,  // |a - b| instead of a + b
    input  logic [OPERAND_W-1:0] a,
    input  logic [OPERAND_W-1:0] b,
    output logic                 busy,
    output logic                 done,
    output logic [  OPERAND_W:0] result,
    output logic                 negative   // a < b, with subtract
);

  localparam int unsigned RESULT_W = OPERAND_W + 1;
  localparam int unsigned SLICES = (RESULT_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PAD_W = SLICES * SLICE_W;
  localparam int unsigned SLICE_SEL_W = SLICES > 1 ? $clog2(SLICES) : 1;

  logic [      PAD_W-1:0] a_pad;
  logic [      PAD_W-1:0] b_pad;
  logic                   subtract_held;
  logic [SLICE_SEL_W-1:0] slice;
  logic [      PAD_W-1:0] sum;
  logic [      PAD_W-1:0] forward;  // a - b
  logic [      PAD_W-1:0] backward;  // b - a
  logic                   sum_carry;
  logic                   forward_borrow;
  logic                   backward_borrow;

  // SLICE ARITHMETIC
  logic [    SLICE_W-1:0] a_slice;
  logic [    SLICE_W-1:0] b_slice;
  logic [      SLICE_W:0] sum_slice;
  logic [      SLICE_W:0] forward_slice;
  logic [      SLICE_W:0] backward_slice;
  logic                   last_slice;

  assign a_slice = a_pad[slice*SLICE_W+:SLICE_W];
  assign b_slice = b_pad[slice*SLICE_W+:SLICE_W];
  assign sum_slice = {1'b0, a_slice} + {1'b0, b_slice} + (SLICE_W + 1)'(sum_carry);
  assign forward_slice = {1'b0, a_slice} - {1'b0, b_slice} - (SLICE_W + 1)'(forward_borrow);
  assign backward_slice = {1'b0, b_slice} - {1'b0, a_slice} - (SLICE_W + 1)'(backward_borrow);
  assign last_slice = slice == SLICE_SEL_W'(SLICES - 1);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      done  <= 1'b0;
      slice <= '0;
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        busy  <= 1'b1;
        slice <= '0;
      end else if (busy) begin
        slice <= slice + 1'b1;
        if (last_slice) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    if (start && !busy) begin
      a_pad           <= PAD_W'(a);
      b_pad           <= PAD_W'(b);
      subtract_held   <= subtract;
      sum_carry       <= 1'b0;
      forward_borrow  <= 1'b0;
      backward_borrow <= 1'b0;
    end else if (busy) begin
      sum[slice*SLICE_W+:SLICE_W]      <= sum_slice[SLICE_W-1:0];
      forward[slice*SLICE_W+:SLICE_W]  <= forward_slice[SLICE_W-1:0];
      backward[slice*SLICE_W+:SLICE_W] <= backward_slice[SLICE_W-1:0];
      sum_carry                        <= sum_slice[SLICE_W];
      forward_borrow                   <= forward_slice[SLICE_W];
      backward_borrow                  <= backward_slice[SLICE_W];
    end
  end

  // RESULT
  // The padding above the operands turns the final borrow of a - b into its sign.
  logic [PAD_W-RESULT_W-1:0] unused_sum;
  logic [PAD_W-RESULT_W-1:0] unused_forward;
  logic [PAD_W-RESULT_W-1:0] unused_backward;

  assign negative = subtract_held && forward_borrow;
  assign result = !subtract_held ? sum[RESULT_W-1:0] :
      forward_borrow ? backward[RESULT_W-1:0] : forward[RESULT_W-1:0];
  assign unused_sum = sum[PAD_W-1:RESULT_W];
  assign unused_forward = forward[PAD_W-1:RESULT_W];
  assign unused_backward = backward[PAD_W-1:RESULT_W];

endmodule

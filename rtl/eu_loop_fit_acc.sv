// Carry-deferred accumulator of 16-bit blocks that adds two shifted partial products a cycle.
module eu_loop_fit_acc #(
    parameter int unsigned BLOCKS  = 7,
    parameter int unsigned COLUMNS = 6,  // columns an addend can start at
    parameter int unsigned BANKS   = 1   // sums that share the adders, one taking adds at a time
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic invert,  // one's complement of the settled value
    input logic increment,  // adds one at block 0 of the chosen bank
    input logic add_bank,
    input logic add_valid[2],
    input logic [2:0] add_column[2],
    input logic signed [33:0] add_value[2],
    output logic [16*BLOCKS-1:0] value[BANKS],
    output logic settled
);

  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned CARRY_W = 2;
  localparam int unsigned DIGIT_W = BLOCK_W + CARRY_W;
  localparam int unsigned VALUE_W = BLOCK_W * BLOCKS;
  localparam int unsigned WIDE_W = BLOCK_W * (BLOCKS + 3);

  // Each block keeps the carry of its last add in two bits above its 16 and
  // passes it up in the next cycle, so no add is wider than one block. The
  // value is exact once every carry has moved up and out of the top block.
  logic [DIGIT_W-1:0] digit  [BANKS][BLOCKS];
  logic               chosen;

  assign chosen = BANKS > 1 ? add_bank : 1'b0;

  // SHIFTED INPUTS
  logic [VALUE_W-1:0] addend[2];

  // Only the columns that the schedule uses get a shifter input, to save cells
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [WIDE_W-1:0] wide;
      wide = WIDE_W'(add_value[lane]);
      addend[lane] = '0;
      for (int column = 0; column < COLUMNS; column++) begin
        if (add_valid[lane] && add_column[lane] == 3'(column)) begin
          addend[lane] = VALUE_W'(wide << (BLOCK_W * column));
        end
      end
    end
  end

  // SHARED ADD
  // The chosen bank takes the addends, and the others only move their carries up.
  logic [DIGIT_W-1:0] full_sum[BLOCKS];

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      logic [DIGIT_W-1:0] carry_in;
      carry_in = b == 0 ? DIGIT_W'(increment) : DIGIT_W'(digit[chosen][b-1][DIGIT_W-1:BLOCK_W]);
      full_sum[b] = DIGIT_W'(digit[chosen][b][BLOCK_W-1:0]) + carry_in +
          DIGIT_W'(addend[0][b*BLOCK_W+:BLOCK_W]) + DIGIT_W'(addend[1][b*BLOCK_W+:BLOCK_W]);
    end
  end

  // BLOCK UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int k = 0; k < BANKS; k++) begin
        for (int b = 0; b < BLOCKS; b++) digit[k][b] <= '0;
      end
    end else if (invert) begin
      for (int k = 0; k < BANKS; k++) begin
        for (int b = 0; b < BLOCKS; b++) digit[k][b] <= {CARRY_W'(0), ~digit[k][b][BLOCK_W-1:0]};
      end
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        for (int b = 0; b < BLOCKS; b++) begin
          logic [DIGIT_W-1:0] sum;
          if (1'(k) == chosen) begin
            sum = full_sum[b];
          end else begin
            sum = DIGIT_W'(digit[k][b][BLOCK_W-1:0]) +
                (b == 0 ? '0 : DIGIT_W'(digit[k][b-1][DIGIT_W-1:BLOCK_W]));
          end
          // The top block's carry leaves the value, which is kept modulo 2^(16*BLOCKS)
          digit[k][b] <= b == BLOCKS - 1 ? DIGIT_W'(sum[BLOCK_W-1:0]) : sum;
        end
      end
    end
  end

  // SETTLED VALUE
  always_comb begin
    settled = 1'b1;
    for (int k = 0; k < BANKS; k++) begin
      for (int b = 0; b < BLOCKS; b++) begin
        value[k][b*BLOCK_W+:BLOCK_W] = digit[k][b][BLOCK_W-1:0];
        if (digit[k][b][DIGIT_W-1:BLOCK_W] != '0) settled = 1'b0;
      end
    end
  end

endmodule

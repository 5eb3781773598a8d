// Pipelined 40x40 unsigned multiplier built from 16x16 partial products.
module eu_tsr_mul
  import eu_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  ts_t               in_a,
    input  ts_t               in_b,
    output logic              out_valid,
    output logic [2*TS_W-1:0] out_product
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned TOP_W = TS_W - 2 * BLOCK_W;  // top block, 8 bits
  localparam int unsigned PART_W = 2 * BLOCK_W;
  localparam int unsigned PRODUCT_W = 2 * TS_W;
  localparam int unsigned HIGH_W = PRODUCT_W - 2 * PART_W;  // bits 79:64

  // VALID
  logic [STAGES-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
  end

  assign out_valid = valid_pipe[STAGES-1];

  // PARTIAL PRODUCTS
  logic [BLOCK_W-1:0] a_block[3];
  logic [BLOCK_W-1:0] b_block[3];
  logic [ PART_W-1:0] part   [3][3];

  assign a_block[0] = in_a[BLOCK_W-1:0];
  assign a_block[1] = in_a[2*BLOCK_W-1:BLOCK_W];
  assign a_block[2] = BLOCK_W'(in_a[TS_W-1:2*BLOCK_W]);
  assign b_block[0] = in_b[BLOCK_W-1:0];
  assign b_block[1] = in_b[2*BLOCK_W-1:BLOCK_W];
  assign b_block[2] = BLOCK_W'(in_b[TS_W-1:2*BLOCK_W]);

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) part[i][j] <= PART_W'(a_block[i]) * PART_W'(b_block[j]);
    end
  end

  // COLUMN SUMS
  // Column k collects the products of weight 2^(16k).
  logic [ PART_W-1:0] column0;
  logic [   PART_W:0] column1;
  logic [ PART_W+1:0] column2;
  logic [   PART_W:0] column3;
  logic [2*TOP_W-1:0] column4;

  always_ff @(posedge clk) begin
    column0 <= part[0][0];
    column1 <= (PART_W + 1)'(part[0][1]) + (PART_W + 1)'(part[1][0]);
    column2 <= (PART_W + 2)'(part[0][2]) + (PART_W + 2)'(part[1][1]) + (PART_W + 2)'(part[2][0]);
    column3 <= (PART_W + 1)'(part[1][2]) + (PART_W + 1)'(part[2][1]);
    column4 <= part[2][2][2*TOP_W-1:0];
  end

  // ROW SUMS
  logic [  PART_W:0] low_row;  // weight 2^0
  logic [PART_W+2:0] mid_row;  // weight 2^32
  logic [HIGH_W-1:0] high_row;  // weight 2^64

  always_ff @(posedge clk) begin
    low_row <= (PART_W + 1)'(column0) + (PART_W + 1)'({column1[BLOCK_W-1:0], BLOCK_W'(0)});
    mid_row <= (PART_W + 3)'(column2) + (PART_W + 3)'(column1[PART_W:BLOCK_W]) +
        (PART_W + 3)'({column3[BLOCK_W-1:0], BLOCK_W'(0)});
    high_row <= column4 + HIGH_W'(column3[PART_W:BLOCK_W]);
  end

  // CARRY INTO THE MIDDLE
  logic [PART_W-1:0] low_word;
  logic [PART_W+2:0] mid_carried;
  logic [HIGH_W-1:0] high_held;

  always_ff @(posedge clk) begin
    low_word    <= low_row[PART_W-1:0];
    mid_carried <= mid_row + (PART_W + 3)'(low_row[PART_W]);
    high_held   <= high_row;
  end

  // CARRY INTO THE TOP
  always_ff @(posedge clk) begin
    out_product[PART_W-1:0] <= low_word;
    out_product[2*PART_W-1:PART_W] <= mid_carried[PART_W-1:0];
    out_product[PRODUCT_W-1:2*PART_W] <= high_held + HIGH_W'(mid_carried[PART_W+2:PART_W]);
  end

endmodule

// Exact squared magnitude of a CIR tap from 14x14 partial products.
module eu_fp_power
  import eu_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  tap_t               in_tap,
    input  logic   [TAG_W-1:0] in_tag,
    output logic               out_valid,
    output power_t             out_power,
    output logic   [TAG_W-1:0] out_tag
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned MAG_W = TAP_W;  // the magnitude of -2^27 still fits unsigned
  localparam int unsigned HALF_W = MAG_W / 2;
  localparam int unsigned PROD_W = 2 * HALF_W;
  localparam int unsigned PAIR_W = PROD_W + 1;
  localparam int unsigned CROSS_SHIFT = HALF_W + 1;  // 2ab lands at bit HALF_W
  localparam int unsigned CROSS_LOW_W = PROD_W - CROSS_SHIFT;
  localparam int unsigned LOW_W = PAIR_W + 1;
  localparam int unsigned TOP_W = POWER_W - PROD_W;

  // VALID AND TAG
  logic [STAGES-1:0] valid_pipe;
  logic [TAG_W-1:0] tag_pipe[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= in_tag;
    for (int s = 1; s < STAGES; s++) tag_pipe[s] <= tag_pipe[s-1];
  end

  assign out_valid = valid_pipe[STAGES-1];
  assign out_tag   = tag_pipe[STAGES-1];

  // MAGNITUDES
  logic [MAG_W-1:0] mag_i, mag_q;

  always_ff @(posedge clk) begin
    mag_i <= in_tap.i[TAP_W-1] ? ~in_tap.i + 1'b1 : in_tap.i;
    mag_q <= in_tap.q[TAP_W-1] ? ~in_tap.q + 1'b1 : in_tap.q;
  end

  // PARTIAL PRODUCTS
  logic [PROD_W-1:0] high_i, cross_i, low_i;
  logic [PROD_W-1:0] high_q, cross_q, low_q;

  always_ff @(posedge clk) begin
    high_i  <= PROD_W'(mag_i[MAG_W-1:HALF_W]) * PROD_W'(mag_i[MAG_W-1:HALF_W]);
    cross_i <= PROD_W'(mag_i[MAG_W-1:HALF_W]) * PROD_W'(mag_i[HALF_W-1:0]);
    low_i   <= PROD_W'(mag_i[HALF_W-1:0]) * PROD_W'(mag_i[HALF_W-1:0]);
    high_q  <= PROD_W'(mag_q[MAG_W-1:HALF_W]) * PROD_W'(mag_q[MAG_W-1:HALF_W]);
    cross_q <= PROD_W'(mag_q[MAG_W-1:HALF_W]) * PROD_W'(mag_q[HALF_W-1:0]);
    low_q   <= PROD_W'(mag_q[HALF_W-1:0]) * PROD_W'(mag_q[HALF_W-1:0]);
  end

  // I AND Q SUMS
  logic [PAIR_W-1:0] high_sum, cross_sum, low_sum;

  always_ff @(posedge clk) begin
    high_sum  <= PAIR_W'(high_i) + PAIR_W'(high_q);
    cross_sum <= PAIR_W'(cross_i) + PAIR_W'(cross_q);
    low_sum   <= PAIR_W'(low_i) + PAIR_W'(low_q);
  end

  // ROW MERGE
  logic [LOW_W-1:0] low_part;
  logic [TOP_W-1:0] top_part;

  always_ff @(posedge clk) begin
    low_part <= LOW_W'(low_sum) + LOW_W'({cross_sum[CROSS_LOW_W-1:0], CROSS_SHIFT'(0)});
    top_part <= high_sum + TOP_W'(cross_sum[PAIR_W-1:CROSS_LOW_W]);
  end

  // CARRY INTO THE TOP
  always_ff @(posedge clk) begin
    out_power[PROD_W-1:0] <= low_part[PROD_W-1:0];
    out_power[POWER_W-1:PROD_W] <= top_part + TOP_W'(low_part[LOW_W-1:PROD_W]);
  end

endmodule

// STS tap rings with their 64 complex accumulate lanes.
module eu_sts_corr_acc
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic spacing8,

    // ACCUMULATE, at the ring head
    input  logic                           acc_valid,
    input  logic                           acc_first,   // first period, taps start from zero
    input  csample_t [          LANES-1:0] acc_sample,
    input  logic     [STS_LANES/LANES-1:0] row_valid,   // row k sees a pulse this period
    input  logic     [STS_LANES/LANES-1:0] row_pol,
    output logic     [                1:0] ring_phase,  // phase held at the ring heads
    output logic                           sat,

    // HEADS OF ONE ROW
    input  logic     [      3:0] head_row,
    output sts_tap_t [LANES-1:0] head_taps
);

  localparam int unsigned ROWS = STS_LANES / LANES;  // 16 pulses overlap a sample
  localparam int unsigned PHASES = 4;  // quads per pulse period at spacing 8
  localparam int unsigned SUM_W = STS_TAP_W + 1;

  typedef logic signed [STS_TAP_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam part_t PART_MAX = part_t'({1'b0, {(STS_TAP_W - 1) {1'b1}}});
  localparam part_t PART_MIN = part_t'({1'b1, {(STS_TAP_W - 1) {1'b0}}});

  // The lane adders are written as ripple carries. As plain additions they
  // would be mapped to parallel-prefix adders, which cost about three times
  // the cells, and a 26-bit ripple fits the cycle.
  function automatic sum_t ripple_add(sum_t a, sum_t b, logic carry_in);
    sum_t sum;
    logic carry;

    carry = carry_in;
    for (int n = 0; n < SUM_W; n++) begin
      sum[n] = a[n] ^ b[n] ^ carry;
      carry  = (a[n] & b[n]) | (carry & (a[n] ^ b[n]));
    end
    return sum;
  endfunction

  function automatic part_t saturate(sum_t sum);
    if (sum[SUM_W-1] != sum[SUM_W-2]) begin
      return sum[SUM_W-1] ? PART_MIN : PART_MAX;
    end
    return part_t'(sum);
  endfunction

  // RING PHASE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_phase <= '0;
    end else begin
      ring_phase <= (ring_phase >= (spacing8 ? 2'd3 : 2'd1)) ? '0 : ring_phase + 2'd1;
    end
  end

  // TAPS, ring position j of row k and lane l holds residue 4*(ring_phase + j) + l
  sts_tap_t [      ROWS-1:0][PHASES-1:0][LANES-1:0] taps;

  // ACCUMULATE
  sts_tap_t [      ROWS-1:0][ LANES-1:0]            lane_next;
  logic     [ROWS*LANES-1:0]                        lane_sat;

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        sum_t     add_i;
        sum_t     add_q;
        sum_t     sum_i;
        sum_t     sum_q;
        sts_tap_t head;
        logic     add;
        logic     negate;

        // A negative pulse adds the inverted sample plus one.
        head = (acc_valid && acc_first) ? '0 : taps[k][0][l];
        add = acc_valid && row_valid[k];
        negate = add && !row_pol[k];
        add_i = add ? sum_t'(acc_sample[l].i) ^ {SUM_W{negate}} : '0;
        add_q = add ? sum_t'(acc_sample[l].q) ^ {SUM_W{negate}} : '0;
        sum_i = ripple_add(sum_t'(head.i), add_i, negate);
        sum_q = ripple_add(sum_t'(head.q), add_q, negate);
        lane_next[k][l] = '{q: saturate(sum_q), i: saturate(sum_i)};
        lane_sat[k*LANES+l] = (sum_i[SUM_W-1] != sum_i[SUM_W-2]) ||
            (sum_q[SUM_W-1] != sum_q[SUM_W-2]);
      end
    end
  end

  // The rings turn in every cycle, so no tap flop needs a hold multiplexer.
  // A lane without a quad adds zero and the tap only moves on.
  always_ff @(posedge clk) begin
    for (int k = 0; k < ROWS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        taps[k][0][l] <= taps[k][1][l];
        taps[k][1][l] <= spacing8 ? taps[k][2][l] : lane_next[k][l];
        taps[k][2][l] <= taps[k][3][l];
        taps[k][3][l] <= lane_next[k][l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat <= 1'b0;
    end else begin
      sat <= acc_valid && (|lane_sat);
    end
  end

  // HEADS OF ONE ROW
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      head_taps[l] = taps[head_row][0][l];
    end
  end

endmodule

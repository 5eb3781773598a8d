// STS tap rings with their 64 complex accumulate lanes.
module eu_sts_corr_acc
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic spacing8,

    // ACCUMULATE, at the ring head
    input  logic                           clearing,    // lanes write zero, one ring turn clears
    input  logic                           acc_valid,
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

  // The lane adders are written as ripple carries, because plain additions
  // are mapped to parallel-prefix adders with more cells.
  function automatic sum_t ripple_add(sum_t a, sum_t b);
    sum_t sum;
    logic carry;

    carry = 1'b0;
    for (int n = 0; n < SUM_W; n++) begin
      sum[n] = a[n] ^ b[n] ^ carry;
      carry  = (a[n] & b[n]) | (carry & (a[n] ^ b[n]));
    end
    return sum;
  endfunction

  // The clear goes through the multiplexer of the saturation rather than a
  // gate of its own on every tap bit.
  function automatic part_t saturate(sum_t sum, logic zero);
    part_t fill;

    fill = zero ? '0 : sum[SUM_W-1] ? PART_MIN : PART_MAX;
    return (zero || sum[SUM_W-1] != sum[SUM_W-2]) ? fill : part_t'(sum);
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
  sts_tap_t [ROWS-1:0][PHASES-1:0][LANES-1:0] taps;

  // ACCUMULATE
  typedef logic signed [SAMPLE_W:0] addend_t;

  addend_t [LANES-1:0] plus_i;
  addend_t [LANES-1:0] plus_q;
  addend_t [LANES-1:0] minus_i;
  addend_t [LANES-1:0] minus_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      plus_i[l]  = addend_t'(acc_sample[l].i);
      plus_q[l]  = addend_t'(acc_sample[l].q);
      minus_i[l] = -addend_t'(acc_sample[l].i);
      minus_q[l] = -addend_t'(acc_sample[l].q);
    end
  end

  sts_tap_t [      ROWS-1:0][LANES-1:0] lane_next;
  logic     [ROWS*LANES-1:0]            lane_sat;

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        addend_t add_i;
        addend_t add_q;
        sum_t    sum_i;
        sum_t    sum_q;
        logic    add;

        add = acc_valid && row_valid[k];
        add_i = !add ? '0 : row_pol[k] ? plus_i[l] : minus_i[l];
        add_q = !add ? '0 : row_pol[k] ? plus_q[l] : minus_q[l];
        sum_i = ripple_add(sum_t'(taps[k][0][l].i), sum_t'(add_i));
        sum_q = ripple_add(sum_t'(taps[k][0][l].q), sum_t'(add_q));
        lane_next[k][l] = '{q: saturate(sum_q, clearing), i: saturate(sum_i, clearing)};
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
      sat <= acc_valid && !clearing && (|lane_sat);
    end
  end

  // HEADS OF ONE ROW
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      head_taps[l] = taps[head_row][0][l];
    end
  end

endmodule

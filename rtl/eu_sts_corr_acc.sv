// STS tap rings with their 64 complex accumulate lanes.
module eu_sts_corr_acc
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    eu_sts_ring_if.ring ring
);

  localparam int unsigned PHASES = 4;  // quads per pulse period at spacing 8
  localparam int unsigned ADDEND_W = SAMPLE_W + 1;

  typedef logic signed [STS_TAP_W-1:0] part_t;
  typedef logic [ADDEND_W-1:0] addend_t;

  // Only the low bits see the sample. The high bits step up or down by one
  // with the low carry, and their runs of ones and zeros come from the tap
  // alone, so they settle before the carry arrives. A step that would
  // overflow is dropped, which leaves the high bits equal to those of the
  // limit, and only the low bits are forced.
  function automatic part_t lane_add(part_t tap, addend_t addend, logic carry_in,
                                     output logic overflow);
    part_t sum;
    logic  carry;
    logic  step_up;
    logic  step_down;
    logic  ones;
    logic  zeros;
    logic  over;
    logic  under;

    carry = carry_in;
    for (int n = 0; n < ADDEND_W; n++) begin
      sum[n] = tap[n] ^ addend[n] ^ carry;
      carry  = (tap[n] & addend[n]) | (carry & (tap[n] ^ addend[n]));
    end

    ones  = 1'b1;
    zeros = 1'b1;
    for (int n = ADDEND_W; n < STS_TAP_W - 1; n++) begin
      ones  = ones && tap[n];
      zeros = zeros && !tap[n];
    end
    step_up   = carry && !addend[ADDEND_W-1];
    step_down = !carry && addend[ADDEND_W-1];
    over      = step_up && ones && !tap[STS_TAP_W-1];
    under     = step_down && zeros && tap[STS_TAP_W-1];
    step_up   = step_up && !over;
    step_down = step_down && !under;

    ones      = 1'b1;
    zeros     = 1'b1;
    for (int n = ADDEND_W; n < STS_TAP_W; n++) begin
      sum[n] = tap[n] ^ ((step_up && ones) || (step_down && zeros));
      ones   = ones && tap[n];
      zeros  = zeros && !tap[n];
    end
    for (int n = 0; n < ADDEND_W; n++) begin
      sum[n] = (sum[n] || over) && !under;
    end

    overflow = over || under;
    return sum;
  endfunction

  // RING PHASE
  logic [1:0] ring_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_phase <= '0;
    end else begin
      ring_phase <= (ring_phase >= (ring.spacing8 ? 2'(PHASES - 1) : 2'(PHASES / 2 - 1))) ? '0 :
          ring_phase + 2'd1;
    end
  end

  // TAPS, ring position j of row k and lane l holds residue 4*(ring_phase + j) + l
  sts_tap_t [STS_ROWS-1:0][PHASES-1:0][LANES-1:0] taps;

  // ROW CONTROL
  // A negated sample is added as its complement with a carry in.
  logic [STS_ROWS-1:0] row_plus;
  logic [STS_ROWS-1:0] row_negate;

  always_comb begin
    for (int k = 0; k < STS_ROWS; k++) begin
      row_plus[k]   = ring.acc_valid && ring.row_valid[k] && ring.row_pol[k];
      row_negate[k] = ring.acc_valid && ring.row_valid[k] && !ring.row_pol[k];
    end
  end

  function automatic addend_t operand(sample_t x, logic plus, logic negate);
    return (ADDEND_W'(x) & {ADDEND_W{plus}}) | (~ADDEND_W'(x) & {ADDEND_W{negate}});
  endfunction

  // LANE SUMS
  sts_tap_t [      STS_ROWS-1:0][LANES-1:0] lane_next;
  logic     [STS_ROWS*LANES-1:0]            lane_sat;

  for (genvar k = 0; k < STS_ROWS; k++) begin : g_row
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      addend_t addend_i;
      addend_t addend_q;
      logic    over_i;
      logic    over_q;

      assign addend_i = operand(ring.acc_sample[l].i, row_plus[k], row_negate[k]);
      assign addend_q = operand(ring.acc_sample[l].q, row_plus[k], row_negate[k]);

      always_comb begin
        lane_next[k][l].i = lane_add(taps[k][0][l].i, addend_i, row_negate[k], over_i);
        lane_next[k][l].q = lane_add(taps[k][0][l].q, addend_q, row_negate[k], over_q);
      end

      assign lane_sat[k*LANES+l] = over_i || over_q;
    end
  end

  // RING SHIFT
  // The rings turn in every cycle, so no tap flop needs a hold multiplexer.
  // A lane without a quad adds zero and the tap only moves on. The second
  // position takes the lane sum at spacing 4 and passes the ring on at
  // spacing 8. Every tap passes the second position once a turn, so the
  // clear is applied there alone.
  logic take_ring;
  logic take_lane;

  assign take_ring = ring.spacing8 && !ring.clearing;
  assign take_lane = !ring.spacing8 && !ring.clearing;

  always_ff @(posedge clk) begin
    for (int k = 0; k < STS_ROWS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        taps[k][0][l] <= taps[k][1][l];
        taps[k][1][l] <= (taps[k][2][l] & {2 * STS_TAP_W{take_ring}}) |
            (lane_next[k][l] & {2 * STS_TAP_W{take_lane}});
        taps[k][2][l] <= taps[k][3][l];
        taps[k][3][l] <= lane_next[k][l];
      end
    end
  end

  logic sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat <= 1'b0;
    end else begin
      sat <= ring.acc_valid && !ring.clearing && (|lane_sat);
    end
  end

  // HEADS OF ONE ROW
  // The row choice is registered, so that no path returns to the read engine
  // in the cycle it leaves.
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      ring.head_taps[l] <= taps[ring.head_row][0][l];
    end
  end

  assign ring.ring_phase = ring_phase;
  assign ring.sat        = sat;

endmodule

// Chip sums, chip delay line and ternary correlator, two complex outputs a cycle.
module eu_acq_corr
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic               clk,
          eu_stream_if.snk    stream,
          eu_acq_corr_if.corr corr
);

  localparam int unsigned RAILS = 2;
  localparam int unsigned LEAF_GROUPS = CORR_TAPS / 4;  // 32 sums after two levels
  localparam int unsigned MID_GROUPS = LEAF_GROUPS / 4;  // 8 sums after four levels
  localparam int unsigned TOP_GROUPS = MID_GROUPS / 4;  // 2 sums after six levels
  localparam int unsigned LEAF_W = CHIP_SUM_W + 2;
  localparam int unsigned MID_W = LEAF_W + 2;
  localparam int unsigned TOP_W = MID_W + 2;
  localparam int unsigned COUNT_GROUP_TAPS = 16;
  localparam int unsigned COUNT_GROUPS = CORR_TAPS / COUNT_GROUP_TAPS;
  localparam int unsigned GROUP_COUNT_W = $clog2(COUNT_GROUP_TAPS + 1);
  localparam int unsigned COUNT_W = $clog2(CORR_TAPS + 1);
  localparam int unsigned TERM_OFFSET = 2 ** (CHIP_SUM_W - 1);
  localparam int unsigned CODE_BITS = 2 * CORR_TAPS;

  // CHIP SUMS
  chip_t       [     CHIP_LANES-1:0] chip;
  logic signed [CHIP_RAIL_SUM_W-1:0] rail_sums[CHIP_LANES][RAILS];

  function automatic logic clamped(logic signed [CHIP_RAIL_SUM_W-1:0] rail_sum, logic [3:0] shift);
    logic signed [CHIP_RAIL_SUM_W-1:0] rounded;
    logic                              above;
    logic                              below;
    rounded = rail_sum;
    if (shift != '0) begin
      rounded = rounded + (CHIP_RAIL_SUM_W'(1) <<< (shift - 1'b1));
    end
    rounded = rounded >>> shift;
    above   = rounded > $signed(CHIP_RAIL_SUM_W'(CHIP_MAX));
    below   = rounded < -$signed(CHIP_RAIL_SUM_W'(CHIP_MAX));
    return above || below;
  endfunction

  function automatic logic signed [CHIP_SUM_W-1:0] requantize(
      logic signed [CHIP_RAIL_SUM_W-1:0] rail_sum, logic [2:0] shift);
    logic signed [CHIP_RAIL_SUM_W-1:0] rounded;
    rounded = rail_sum;
    if (shift != '0) begin
      rounded = rounded + (CHIP_RAIL_SUM_W'(1) <<< (shift - 1'b1));
    end
    rounded = rounded >>> shift;
    if (rounded > $signed(CHIP_RAIL_SUM_W'(CHIP_MAX))) begin
      return CHIP_SUM_W'(CHIP_MAX);
    end else if (rounded < -$signed(CHIP_RAIL_SUM_W'(CHIP_MAX))) begin
      return -CHIP_SUM_W'(CHIP_MAX);
    end
    return CHIP_SUM_W'(rounded);
  endfunction

  // Lanes as taken, an invalid one as a zero sample, with lane 3 of the
  // cycle before in front for the pairing at phase 1.
  csample_t [  LANES:0] taken;
  csample_t             last_taken;  // lane 3 of the cycle before
  logic     [LANES-1:0] lane_slip;

  always_comb begin
    taken[0] = last_taken;
    for (int l = 0; l < LANES; l++) begin
      taken[l+1]   = (stream.valid && stream.lane_valid[l]) ? stream.sample[l] : '0;
      lane_slip[l] = !(stream.valid && stream.lane_valid[l]) || stream.skip[l];
    end
  end

  always_ff @(posedge clk) begin
    last_taken <= taken[LANES];
  end

  // PAIR PHASE
  // While tracking, every slip flips the pairing from the next stream cycle
  // on, so that the chips stay on the frame's sample pairs. The timebase
  // ignores the skip of lane 0 in the detection cycle. The slips are
  // registered here and the phase is formed from flops, so that no output of
  // the correlator depends on the stream in its own cycle. A low pair_track,
  // as in every cycle of reset, clears the phase.
  logic slip_odd;  // stream cycle before
  logic first_skip;
  logic pair_phase_q;  // phase of the cycle before
  logic pair_phase;

  always_ff @(posedge clk) begin
    slip_odd     <= ^lane_slip;
    first_skip   <= stream.valid && stream.lane_valid[0] && stream.skip[0];
    pair_phase_q <= pair_phase;
  end

  assign pair_phase = corr.pair_track &&
      (pair_phase_q ^ slip_odd ^ (first_skip && corr.pair_detect));
  assign corr.pair_phase = pair_phase_q;

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      csample_t                          first;
      csample_t                          second;
      logic signed [CHIP_RAIL_SUM_W-1:0] sum_i;
      logic signed [CHIP_RAIL_SUM_W-1:0] sum_q;
      first = pair_phase ? taken[2*c] : taken[2*c+1];
      second = pair_phase ? taken[2*c+1] : taken[2*c+2];
      sum_i = CHIP_RAIL_SUM_W'(first.i) + CHIP_RAIL_SUM_W'(second.i);
      sum_q = CHIP_RAIL_SUM_W'(first.q) + CHIP_RAIL_SUM_W'(second.q);
      chip[c].i = requantize(sum_i, corr.chip_shift);
      chip[c].q = requantize(sum_q, corr.chip_shift);
      rail_sums[c][0] = sum_i;
      rail_sums[c][1] = sum_q;
    end
  end

  // CLAMP LEVELS
  // The level compares work on the rail sums beside the requantizer and are
  // registered, so they add nothing to the path into the delay line.
  logic [CHIP_LANES-1:0][RAILS-1:0][LEVELS-1:0] over;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int level = 0; level < LEVELS; level++) begin
          logic [3:0] shift;
          shift = 4'(corr.search_shift) + 4'(level);
          if (shift > 4'(SHIFT_MAX)) begin
            shift = 4'(SHIFT_MAX);
          end
          over[c][rail][level] <= clamped(rail_sums[c][rail], shift);
        end
      end
    end
  end

  assign corr.over = over;

  // CODE
  // Tap r weighs the chip r delta older with trit L - 1 - r of the code.
  trit_t [CORR_TAPS-1:0] coef;
  logic  [CODE_BITS-1:0] code_reversed;

  always_comb begin
    for (int r = 0; r < CORR_TAPS; r++) begin
      code_reversed[2*r+:2] = corr.code[CORR_TAPS-1-r];
    end
    coef = code_reversed >> (2 * (CORR_TAPS - int'(corr.code_len)));
  end

  // DELAY LINE
  // Entry 0 holds the latest chip. Datapath only, so it is not reset.
  chip_t [DELAY_CHIPS-1:0] line;

  always_ff @(posedge clk) begin
    line <= {line[DELAY_CHIPS-3:0], chip[0], chip[1]};
  end

  // TAP SELECTION
  // Output o belongs to the chip at line[o], so the later chip (line[0]) is
  // lane 1, and each lane reads every other entry of the line. Term t of a
  // lane reads the lane's chip t cycles back, or, for an odd t at a spacing
  // above 2, the chip 127 + t cycles back, which covers every position that
  // some spacing needs with at most two sources a term. The code trit of
  // each term is chosen by the spacing and registered, because the code is
  // static while it is used.
  localparam int unsigned SPACINGS = DELTA_LOG2_MAX - DELTA_LOG2_MIN + 1;  // delta = 2 to 32
  localparam int unsigned HISTORY = DELAY_CHIPS / CHIP_LANES;
  localparam int unsigned FAR_BASE = CORR_TAPS - 1;

  trit_t [CORR_TAPS-1:0] trit;
  logic  [CORR_TAPS-1:0] near_on;
  logic  [CORR_TAPS-1:0] far_on;
  logic  [CORR_TAPS-1:0] flip;

  for (genvar t = 0; t < CORR_TAPS; t++) begin : g_trit
    always_comb begin
      trit[t] = TRIT_ZERO;
      for (int k = 0; k < SPACINGS; k++) begin
        int unsigned cycles;
        int unsigned back;
        cycles = 1 << k;
        back   = (k > 0 && t % 2 == 1) ? FAR_BASE + t : t;
        if (corr.delta_log2 == DELTA_LOG2_W'(k + DELTA_LOG2_MIN) && back % cycles == 0
            && back / cycles < CORR_TAPS && back < HISTORY) begin
          trit[t] = coef[back/cycles];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < CORR_TAPS; t++) begin
      logic far;
      far = corr.delta_log2 > DELTA_LOG2_W'(DELTA_LOG2_MIN) && t % 2 == 1;
      flip[t]    <= trit[t] == TRIT_NEG;
      near_on[t] <= (trit[t] == TRIT_POS || trit[t] == TRIT_NEG) && !far;
      far_on[t]  <= (trit[t] == TRIT_POS || trit[t] == TRIT_NEG) && far;
    end
  end

  // A negative trit takes the ones' complement of its chip, and the count of
  // negative trits added at the output completes the negation. Every term
  // enters the tree with its sign bit inverted, as an unsigned value 8 too
  // high, so the tree needs no sign extension. The output takes 8 off for
  // every term.
  logic [CHIP_SUM_W-1:0] term[CHIP_LANES][RAILS][CORR_TAPS];

  for (genvar o = 0; o < CHIP_LANES; o++) begin : g_out
    for (genvar t = 0; t < CORR_TAPS; t++) begin : g_tap
      localparam int unsigned Pos = CHIP_LANES - 1 - o;
      localparam int unsigned Far = (t % 2 == 1) ? FAR_BASE + t : t;

      chip_t tap;

      always_comb begin
        tap = (line[Pos+2*t] & {$bits(chip_t) {near_on[t]}}) |
            (line[Pos+2*Far] & {$bits(chip_t) {far_on[t]}});
        term[o][0][t] = tap.i ^ {!flip[t], {(CHIP_SUM_W - 1) {flip[t]}}};
        term[o][1][t] = tap.q ^ {!flip[t], {(CHIP_SUM_W - 1) {flip[t]}}};
      end
    end
  end

  // OUTPUT OFFSET
  // The count of negative trits less the offset of the terms. The code is
  // static while it is used, so the offset needs no alignment with the tree.
  logic [GROUP_COUNT_W-1:0] group_count     [COUNT_GROUPS];
  logic [GROUP_COUNT_W-1:0] group_count_next[COUNT_GROUPS];
  logic [      COUNT_W-1:0] count_next;
  logic [       CORR_W-1:0] bias;

  always_comb begin
    for (int g = 0; g < COUNT_GROUPS; g++) begin
      group_count_next[g] = '0;
      for (int k = 0; k < COUNT_GROUP_TAPS; k++) begin
        group_count_next[g] = group_count_next[g]
            + GROUP_COUNT_W'(coef[COUNT_GROUP_TAPS*g+k] == TRIT_NEG);
      end
    end

    count_next = '0;
    for (int g = 0; g < COUNT_GROUPS; g++) begin
      count_next = count_next + COUNT_W'(group_count[g]);
    end
  end

  always_ff @(posedge clk) begin
    group_count <= group_count_next;
    bias <= CORR_W'(count_next) - CORR_W'(TERM_OFFSET * CORR_TAPS);
  end

  // ADDER TREE, TWO LEVELS A STAGE
  logic [LEAF_W-1:0] leaf[CHIP_LANES][RAILS][LEAF_GROUPS];
  logic [ MID_W-1:0] mid [CHIP_LANES][RAILS][ MID_GROUPS];
  logic [ TOP_W-1:0] top [CHIP_LANES][RAILS][ TOP_GROUPS];

  always_ff @(posedge clk) begin
    for (int o = 0; o < CHIP_LANES; o++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int g = 0; g < LEAF_GROUPS; g++) begin
          leaf[o][rail][g] <= LEAF_W'(term[o][rail][4*g]) + LEAF_W'(term[o][rail][4*g+1])
              + LEAF_W'(term[o][rail][4*g+2]) + LEAF_W'(term[o][rail][4*g+3]);
        end
        for (int g = 0; g < MID_GROUPS; g++) begin
          mid[o][rail][g] <= MID_W'(leaf[o][rail][4*g]) + MID_W'(leaf[o][rail][4*g+1])
              + MID_W'(leaf[o][rail][4*g+2]) + MID_W'(leaf[o][rail][4*g+3]);
        end
        for (int g = 0; g < TOP_GROUPS; g++) begin
          top[o][rail][g] <= TOP_W'(mid[o][rail][4*g]) + TOP_W'(mid[o][rail][4*g+1])
              + TOP_W'(mid[o][rail][4*g+2]) + TOP_W'(mid[o][rail][4*g+3]);
        end
      end
    end
  end

  // COMMON OUTPUT
  corr_t common;

  eu_acq_common u_common (
      .clk       (clk),
      .restart   (corr.window_restart),
      .code      (coef),
      .code_len  (corr.code_len),
      .delta_log2(corr.delta_log2),
      .chip      ({line[0], line[1]}),
      .common    (common)
  );

  // OUTPUT
  // A tracked output is taken less the common output and clamped to the
  // range of the correlator.
  localparam int signed CORR_MAX = CORR_TAPS * CHIP_MAX;

  corr_t [CHIP_LANES-1:0] y;

  function automatic logic signed [CORR_W-1:0] less_common(logic signed [CORR_W-1:0] sum,
                                                           logic signed [CORR_W-1:0] part);
    logic signed [CORR_W:0] less;
    less = (CORR_W + 1)'(sum) - (CORR_W + 1)'(part);
    if (less > (CORR_W + 1)'(CORR_MAX)) begin
      return CORR_W'(CORR_MAX);
    end else if (less < -(CORR_W + 1)'(CORR_MAX)) begin
      return -CORR_W'(CORR_MAX);
    end
    return CORR_W'(less);
  endfunction

  corr_t common_taken;

  assign common_taken = corr.common_enable ? common : '0;

  always_ff @(posedge clk) begin
    for (int o = 0; o < CHIP_LANES; o++) begin
      if (corr.out_enable) begin
        y[o].i <= less_common(CORR_W'(top[o][0][0]) + CORR_W'(top[o][0][1]) + bias, common_taken.i);
        y[o].q <= less_common(CORR_W'(top[o][1][0]) + CORR_W'(top[o][1][1]) + bias, common_taken.q);
      end else begin
        y[o] <= '0;
      end
    end
  end

  assign corr.y = y;

endmodule

// Assertions on the window sums and the common output of the correlator.
module eu_acq_common_checker
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic                               clk,
    input logic                               restart,
    input trit_t       [ CORR_TAPS-1:0]       code,
    input code_len_t                          code_len,
    input delta_log2_t                        delta_log2,
    input chip_t       [CHIP_LANES-1:0]       chip,
    input logic        [           1:0][12:0] window_sum,
    input logic signed [          20:0]       coef,
    input corr_t                              common
);

  localparam int HISTORY = DELAY_CHIPS / CHIP_LANES;
  localparam int RAILS = 2;
  localparam int CODE_SETTLE = 4;  // cycles from a code change to the product stage

  // REFERENCE WINDOW SUMS
  // Kept by stream cycle rather than by slot, with the leaving pair sum taken
  // from a plain history.
  int pair_history[RAILS][HISTORY];
  int position;
  int count;  // cycles since the restart, saturating
  int symbol_cycles;
  int reference_sum[RAILS];
  int reference_delayed[RAILS];
  logic same_length;  // K unchanged since the restart
  logic restarted = 1'b0;
  logic sum_checked = 1'b0;
  logic sum_checked_delayed = 1'b0;

  always_ff @(posedge clk) begin
    int cycles;
    int counted;
    cycles  = (int'(code_len) << delta_log2) >> 1;
    counted = restart ? 0 : count;
    for (int rail = 0; rail < RAILS; rail++) begin
      int pair;
      int leaving;
      pair = (rail == 0) ? int'(chip[0].i) + int'(chip[1].i) : int'(chip[0].q) + int'(chip[1].q);
      leaving = (counted >= cycles) ? pair_history[rail][(position-cycles+HISTORY)%HISTORY] : 0;
      pair_history[rail][position] <= pair;
      reference_sum[rail] <= (restart ? 0 : reference_sum[rail]) + pair - leaving;
      reference_delayed[rail] <= reference_sum[rail];
    end
    position <= (position + 1) % HISTORY;
    count <= (counted < HISTORY) ? counted + 1 : HISTORY;
    symbol_cycles <= cycles;
    restarted <= restarted || restart;
    same_length <= restart || (same_length && cycles == symbol_cycles);
    sum_checked <= (restarted || restart) && (restart || same_length) && cycles == symbol_cycles
        && cycles >= int'(CODE_LEN_MIN) && cycles <= HISTORY;
    sum_checked_delayed <= sum_checked;
  end

  // The window sum of stream cycle t stands in cycle t + 3.
  logic signed [12:0] rail_sum  [RAILS];
  logic               sum_match;

  assign rail_sum[0] = window_sum[0];
  assign rail_sum[1] = window_sum[1];
  assign sum_match = int'(rail_sum[0]) == reference_delayed[0]
      && int'(rail_sum[1]) == reference_delayed[1];

  assert property (@(posedge clk) sum_checked_delayed |-> sum_match)
  else
    $error(
        "window sums %0d %0d, expected %0d %0d",
        rail_sum[0],
        rail_sum[1],
        reference_delayed[0],
        reference_delayed[1]
    );

  // REFERENCE COMMON OUTPUT
  // The coefficient follows the code, its length and the spacing three
  // cycles late, so it is checked once they have held for four cycles.
  int          code_sum;
  int          code_sum_last;
  code_len_t   length_last;
  delta_log2_t spacing_last;
  logic        changed;
  int          stable_cycles = 0;
  logic        settled;
  logic        length_legal;
  longint      table_value;
  longint      coef_expected;
  longint      expected              [RAILS];
  logic        common_checked = 1'b0;
  logic        common_match;

  always_comb begin
    code_sum = 0;
    for (int m = 0; m < CORR_TAPS; m++) begin
      code_sum += int'(trit_value(code[m]));
    end
  end

  assign changed = code_sum != code_sum_last || code_len != length_last
      || delta_log2 != spacing_last;
  assign settled = !changed && stable_cycles >= CODE_SETTLE;
  assign length_legal = code_len >= code_len_t'(CODE_LEN_MIN)
      && code_len <= code_len_t'(CODE_LEN_MAX);
  assign table_value = length_legal ?
      (2 * (longint'(1) << 19) + longint'(code_len)) / (2 * longint'(code_len)) : 0;
  assign coef_expected = longint'(code_sum) * table_value;

  always_ff @(posedge clk) begin
    longint scale;
    code_sum_last <= code_sum;
    length_last <= code_len;
    spacing_last <= delta_log2;
    stable_cycles <= changed ? 0 : (stable_cycles < CODE_SETTLE) ? stable_cycles + 1 : stable_cycles;
    scale = longint'(1) << (19 + int'(delta_log2));
    for (int rail = 0; rail < RAILS; rail++) begin
      // truncation of the quotient rounds toward zero
      expected[rail] <= coef_expected * longint'(reference_delayed[rail]) / scale;
    end
    common_checked <= sum_checked_delayed && settled && length_legal;
  end

  // The rails go through ints, which print as their values.
  int common_rail[RAILS];

  assign common_rail[0] = int'(common.i);
  assign common_rail[1] = int'(common.q);
  assign common_match   = common_rail[0] == expected[0] && common_rail[1] == expected[1];

  assert property (@(posedge clk) common_checked && !changed |-> common_match)
  else
    $error(
        "common output %0d %0d, expected %0d %0d",
        common_rail[0],
        common_rail[1],
        expected[0],
        expected[1]
    );

  // The coefficient is the code sum times the table, within 21 bits.
  assert property (@(posedge clk) settled && length_legal |-> longint'(coef) == coef_expected)
  else $error("coefficient %0d, expected %0d for L %0d", coef, coef_expected, code_len);

endmodule

bind eu_acq_common eu_acq_common_checker u_checker (
    .clk       (clk),
    .restart   (restart),
    .code      (code),
    .code_len  (code_len),
    .delta_log2(delta_log2),
    .chip      (chip),
    .window_sum(window_sum),
    .coef      (coef),
    .common    (common)
);

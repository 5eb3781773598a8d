// Sum of the chips of the last symbol and the correlator output common to every chip offset.
module eu_acq_common
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input  logic                         clk,
    input  logic                         restart,     // rise cycle a cycle late, or reset
    input  trit_t       [ CORR_TAPS-1:0] code,        // aligned, zero from element L on
    input  code_len_t                    code_len,
    input  delta_log2_t                  delta_log2,
    input  chip_t       [CHIP_LANES-1:0] chip,        // stream cycle t in cycle t + 1
    output corr_t                        common       // stream cycle t in cycle t + 4
);

  localparam int unsigned RAILS = 2;
  localparam int unsigned PAIR_SUM_W = CHIP_SUM_W + 1;
  localparam int unsigned WINDOW_SUM_W = $clog2(DELAY_CHIPS * CHIP_MAX + 1) + 1;
  localparam int unsigned CODE_GROUP_TAPS = 16;
  localparam int unsigned CODE_GROUPS = CORR_TAPS / CODE_GROUP_TAPS;
  localparam int unsigned GROUP_SUM_W = $clog2(CODE_GROUP_TAPS + 1) + 1;
  localparam int unsigned CODE_SUM_W = $clog2(CORR_TAPS + 1) + 1;
  localparam int unsigned COEF_W = 21;  // code sum times 2^19/L, at most 15 * 34,953
  localparam int unsigned COEF_FRAC_W = 19;
  localparam int unsigned COMMON_PRODUCT_W = 32;
  localparam int unsigned SLOTS = DELAY_CHIPS / CHIP_LANES;  // stream cycles of the longest symbol
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ROW_SLOTS = 4;
  localparam int unsigned ROW_LANE_W = $clog2(ROW_SLOTS);
  localparam int unsigned ROWS = SLOTS / ROW_SLOTS;
  localparam int unsigned SLOT_BITS = RAILS * PAIR_SUM_W;
  localparam int unsigned STORE_W = ROW_SLOTS * SLOT_BITS;
  localparam int unsigned SYM_CHIPS_W = $bits(code_len_t) + DELTA_LOG2_MAX;

  typedef logic signed [PAIR_SUM_W-1:0] pair_sum_t;

  typedef logic signed [WINDOW_SUM_W-1:0] window_sum_t;

  // CODE SUM AND COEFFICIENT
  // The code is static while it is used, so the three stages need no
  // alignment with the chips.
  logic signed [GROUP_SUM_W-1:0] group_sum[CODE_GROUPS];
  logic signed [ CODE_SUM_W-1:0] code_sum;
  logic        [    RECIP_W-1:0] recip;
  logic        [    RECIP_W-1:0] recip_q;
  logic signed [     COEF_W-1:0] coef;

  eu_acq_recip u_recip (
      .code_len(code_len),
      .recip   (recip)
  );

  always_ff @(posedge clk) begin
    for (int g = 0; g < CODE_GROUPS; g++) begin
      logic signed [GROUP_SUM_W-1:0] sum;
      sum = '0;
      for (int k = 0; k < CODE_GROUP_TAPS; k++) begin
        sum = sum + GROUP_SUM_W'(trit_value(code[CODE_GROUP_TAPS*g+k]));
      end
      group_sum[g] <= sum;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [CODE_SUM_W-1:0] sum;
    sum = '0;
    for (int g = 0; g < CODE_GROUPS; g++) begin
      sum = sum + CODE_SUM_W'(group_sum[g]);
    end
    code_sum <= sum;
    recip_q  <= recip;
    coef     <= COEF_W'(code_sum * $signed({1'b0, recip_q}));
  end

  // SLOTS
  // Slot s of the pair-sum store holds the pair sum of the stream cycle
  // (s modulo K) cycles after the restart, so the slot being written still
  // holds the pair sum that leaves the window.
  logic [SLOT_W-1:0] last_slot;  // K - 1
  logic [SLOT_W-1:0] slot;
  logic [SLOT_W-1:0] slot_q;
  logic              wrap;
  logic              full;
  logic              full_q;

  always_ff @(posedge clk) begin
    last_slot <= SLOT_W'((SYM_CHIPS_W'(code_len) << delta_log2) >> 1) - 1'b1;
  end

  assign wrap = slot_q >= last_slot;
  assign slot = (restart || wrap) ? '0 : slot_q + 1'b1;
  assign full = !restart && (full_q || wrap);

  always_ff @(posedge clk) begin
    slot_q <= slot;
    full_q <= full;
  end

  // PAIR SUMS
  pair_sum_t [RAILS-1:0] pair_sum;

  always_comb begin
    pair_sum[0] = PAIR_SUM_W'(chip[0].i) + PAIR_SUM_W'(chip[1].i);
    pair_sum[1] = PAIR_SUM_W'(chip[0].q) + PAIR_SUM_W'(chip[1].q);
  end

  // PAIR-SUM STORE
  logic [STORE_W-1:0] store_mask;
  logic [STORE_W-1:0] store_read;

  assign store_mask = STORE_W'({SLOT_BITS{1'b1}}) << (SLOT_BITS * slot[ROW_LANE_W-1:0]);

  eu_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(STORE_W)
  ) u_store (
      .clk         (clk),
      .write_enable(1'b1),
      .write_addr  (slot[SLOT_W-1:ROW_LANE_W]),
      .write_data  ({ROW_SLOTS{pair_sum}}),
      .write_mask  (store_mask),
      .read_enable (1'b1),
      .read_addr   (slot[SLOT_W-1:ROW_LANE_W]),
      .read_data   (store_read)
  );

  // WINDOW SUMS
  pair_sum_t   [     RAILS-1:0] entering;
  logic                         leave;
  logic                         first;
  logic        [ROW_LANE_W-1:0] lane;
  window_sum_t [     RAILS-1:0] window_sum;

  always_ff @(posedge clk) begin
    entering <= pair_sum;
    leave    <= full;
    first    <= restart;
    lane     <= slot[ROW_LANE_W-1:0];
  end

  always_ff @(posedge clk) begin
    logic [SLOT_BITS-1:0] stored;
    stored = store_read[SLOT_BITS*lane+:SLOT_BITS];
    for (int rail = 0; rail < RAILS; rail++) begin
      pair_sum_t leaving;
      leaving = leave ? stored[PAIR_SUM_W*rail+:PAIR_SUM_W] : '0;
      window_sum[rail] <= (first ? '0 : window_sum[rail]) + WINDOW_SUM_W'(entering[rail])
          - WINDOW_SUM_W'(leaving);
    end
  end

  // COMMON OUTPUT
  // A negative product takes 2^shift - 1 before the arithmetic shift, which
  // rounds it toward zero.
  logic [4:0] shift;
  logic signed [COMMON_PRODUCT_W-1:0] product[RAILS];

  assign shift = 5'(COEF_FRAC_W) + 5'(delta_log2);

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      logic signed [COMMON_PRODUCT_W-1:0] bias;
      bias = (coef[COEF_W-1] ^ window_sum[rail][WINDOW_SUM_W-1]) ?
          (COMMON_PRODUCT_W'(1'b1) << shift) - 1'b1 : '0;
      product[rail] <= COMMON_PRODUCT_W'(coef) * COMMON_PRODUCT_W'(window_sum[rail]) + bias;
    end
  end

  assign common.i = CORR_W'(product[0] >>> shift);
  assign common.q = CORR_W'(product[1] >>> shift);

endmodule

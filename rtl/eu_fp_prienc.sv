// Pipelined priority encoder for the lowest candidate at or above a limit.
module eu_fp_prienc
  import eu_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic     [FP_MAP_TAPS-1:0] crossings,   // window tap index modulo 256
    input  logic     [FP_MAP_TAPS-1:0] floor_pass,
    input  cir_idx_t                   low_limit,
    input  cir_idx_t                   peak,
    input  cir_len_t                   size,
    input  logic                       wrap,        // search modulo N, only with N up to 256
    output logic                       done,
    output logic                       found,
    output cir_idx_t                   first
);

  localparam int unsigned GROUP_W = 32;
  localparam int unsigned GROUPS = FP_MAP_TAPS / GROUP_W;
  localparam int unsigned BIT_SEL_W = $clog2(GROUP_W);
  localparam int unsigned GROUP_SEL_W = $clog2(GROUPS);
  localparam int unsigned SLOT_W = $clog2(FP_MAP_TAPS);

  typedef logic [SLOT_W-1:0] slot_t;

  function automatic logic [BIT_SEL_W-1:0] lowest_bit(logic [GROUP_W-1:0] bits);
    logic [BIT_SEL_W-1:0] position;
    position = '0;
    for (int j = GROUP_W - 1; j >= 0; j--) if (bits[j]) position = BIT_SEL_W'(j);
    return position;
  endfunction

  function automatic logic [GROUP_SEL_W-1:0] lowest_group(logic [GROUPS-1:0] bits);
    logic [GROUP_SEL_W-1:0] position;
    position = '0;
    for (int g = GROUPS - 1; g >= 0; g--) if (bits[g]) position = GROUP_SEL_W'(g);
    return position;
  endfunction

  logic [2:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[1:0], start};
  end

  assign done = stage_valid[2];

  // GROUP MASK AND ENCODE
  // The window spans at most 256 indices, so from the slot of the limit on the
  // slots hold the indices from the limit up in cyclic order. Slots at or above
  // it are searched first, and the wrapped slots below it next.
  logic     [GROUP_SEL_W-1:0] limit_group;
  logic     [    GROUP_W-1:0] edge_mask;
  logic     [     GROUPS-1:0] upper_any;
  logic     [     GROUPS-1:0] lower_any;
  logic     [  BIT_SEL_W-1:0] upper_low    [GROUPS];
  logic     [  BIT_SEL_W-1:0] lower_low    [GROUPS];
  cir_idx_t                   stage1_limit;
  cir_idx_t                   stage1_peak;

  assign limit_group = low_limit[SLOT_W-1:BIT_SEL_W];
  assign edge_mask   = '1 << low_limit[BIT_SEL_W-1:0];

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_W-1:0] candidates;
      logic [GROUP_W-1:0] upper;
      candidates = crossings[g*GROUP_W+:GROUP_W] & floor_pass[g*GROUP_W+:GROUP_W];
      if (GROUP_SEL_W'(g) > limit_group) upper = candidates;
      else if (GROUP_SEL_W'(g) == limit_group) upper = candidates & edge_mask;
      else upper = '0;
      upper_any[g] <= |upper;
      upper_low[g] <= lowest_bit(upper);
      lower_any[g] <= |candidates;
      lower_low[g] <= lowest_bit(candidates);
    end
    stage1_limit <= low_limit;
    stage1_peak  <= peak;
  end

  // GROUP SELECT
  // In a wrapped search the slots from N to 255 are empty, so a slot found
  // below the limit lies 256 - N taps closer to it than the slot count says.
  logic                          any_candidate;
  cir_len_t                      distance;
  cir_len_t                      span;
  cir_idx_t                      stage2_limit;
  cir_idx_t                      stage2_peak;
  logic        [GROUP_SEL_W-1:0] upper_group;
  logic        [GROUP_SEL_W-1:0] lower_group;
  slot_t                         slot;
  slot_t                         slot_distance;
  logic signed [    CIR_LEN_W:0] peak_distance;

  assign upper_group = lowest_group(upper_any);
  assign lower_group = lowest_group(lower_any);
  assign slot = |upper_any ? {upper_group, upper_low[upper_group]} :
      {lower_group, lower_low[lower_group]};
  assign slot_distance = slot - stage1_limit[SLOT_W-1:0];
  assign peak_distance = (CIR_LEN_W + 1)'(stage1_peak) - (CIR_LEN_W + 1)'(stage1_limit);

  always_ff @(posedge clk) begin
    any_candidate <= |lower_any;
    if (wrap && !(|upper_any))
      distance <= CIR_LEN_W'(slot_distance) + size - CIR_LEN_W'(FP_MAP_TAPS);
    else distance <= CIR_LEN_W'(slot_distance);
    span <= peak_distance < 0 ? CIR_LEN_W'(peak_distance) + size : CIR_LEN_W'(peak_distance);
    stage2_limit <= stage1_limit;
    stage2_peak <= stage1_peak;
  end

  // LIMIT AT THE PEAK
  // A candidate further from the limit than the peak lies beyond it.
  cir_len_t lowest;
  logic     in_reach;

  assign lowest   = CIR_LEN_W'(stage2_limit) + distance;
  assign in_reach = any_candidate && distance <= span;

  always_ff @(posedge clk) begin
    found <= in_reach;
    if (!in_reach) first <= stage2_peak;
    else if (lowest >= size) first <= CIR_IDX_W'(lowest - size);
    else first <= CIR_IDX_W'(lowest);
  end

endmodule

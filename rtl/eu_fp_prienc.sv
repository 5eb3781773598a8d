// Pipelined priority encoder for the lowest crossing at or above a limit.
module eu_fp_prienc
  import eu_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic     [ CIR_TAPS_MAX-1:0] crossings,
    input  logic     [FP_COVER_TAPS-1:0] floor_pass,
    input  cir_idx_t                     cover_start,
    input  cir_idx_t                     low_limit,
    input  cir_idx_t                     peak,
    output logic                         done,
    output logic                         found,
    output cir_idx_t                     first
);

  localparam int unsigned GROUP_W = 32;
  localparam int unsigned GROUPS = CIR_TAPS_MAX / GROUP_W;
  localparam int unsigned BIT_SEL_W = $clog2(GROUP_W);
  localparam int unsigned GROUP_SEL_W = $clog2(GROUPS);
  localparam int unsigned COVER_GROUPS = FP_COVER_TAPS / GROUP_W;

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
  logic     [GROUP_SEL_W-1:0] limit_group;
  logic     [  BIT_SEL_W-1:0] limit_bit;
  logic     [    GROUP_W-1:0] edge_mask;
  logic     [     GROUPS-1:0] group_any;
  logic     [  BIT_SEL_W-1:0] group_low   [GROUPS];
  cir_idx_t                   stage1_peak;

  assign limit_group = low_limit[CIR_IDX_W-1:BIT_SEL_W];
  assign limit_bit   = low_limit[BIT_SEL_W-1:0];
  assign edge_mask   = '1 << limit_bit;

  // Taps below the covered span are held to the threshold only.
  logic [GROUP_SEL_W-1:0] cover_group;
  logic [    GROUP_W-1:0] cover_mask;

  assign cover_group = cover_start[CIR_IDX_W-1:BIT_SEL_W];
  assign cover_mask  = '1 << cover_start[BIT_SEL_W-1:0];

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_W-1:0] masked;
      logic [GROUP_W-1:0] floored;
      floored = floor_pass[(g%COVER_GROUPS)*GROUP_W+:GROUP_W];
      if (GROUP_SEL_W'(g) == cover_group) floored = floored | ~cover_mask;
      else if (GROUP_SEL_W'(g) < cover_group) floored = '1;
      if (GROUP_SEL_W'(g) > limit_group) masked = crossings[g*GROUP_W+:GROUP_W] & floored;
      else if (GROUP_SEL_W'(g) == limit_group)
        masked = crossings[g*GROUP_W+:GROUP_W] & edge_mask & floored;
      else masked = '0;
      group_any[g] <= |masked;
      group_low[g] <= lowest_bit(masked);
    end
    stage1_peak <= peak;
  end

  // GROUP SELECT
  logic                       any_crossing;
  cir_idx_t                   lowest;
  cir_idx_t                   stage2_peak;
  logic     [GROUP_SEL_W-1:0] group;

  assign group = lowest_group(group_any);

  always_ff @(posedge clk) begin
    any_crossing <= |group_any;
    lowest       <= {group, group_low[group]};
    stage2_peak  <= stage1_peak;
  end

  // LIMIT AT THE PEAK
  always_ff @(posedge clk) begin
    found <= any_crossing && lowest <= stage2_peak;
    first <= any_crossing && lowest <= stage2_peak ? lowest : stage2_peak;
  end

endmodule

// STS timing of the frame timer: window positions counted from the reference RMARKER.
module eu_sfd_sts
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION AND CONTROL
    input  logic     arm,
    input  sts_cfg_t sts_cfg,
    input  logic     set,
    input  logic     begin_sts,   // boundary passed with an STS to follow
    input  logic     halt,        // frame ended early in RX_STS
    output logic     sts_enable,
    output logic     sts_end,

    // EARLY FIRST PATH
    input logic                   early_valid,
    input logic [CHIP_ADDR_W-1:0] early_chips,

    // STREAM AND TIMEBASE
    input logic                  in_valid,
    input logic      [LANES-1:0] in_lane_valid,
    input logic      [LANES-1:0] in_skip,
    input sym_addr_t [LANES-1:0] out_addr,

    eu_sts_time_if.timer sts_time
);

  localparam int unsigned POS_W = STS_POS_W;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned LEAD_W = CHIP_ADDR_W + 2;
  localparam int unsigned CHIPS_W = POS_W - 1;
  localparam int unsigned KCHIP_LSB = 10;  // a segment block is 1,024 chips

  typedef logic [POS_W-1:0] pos_t;

  // CONFIGURATION
  sts_cfg_t cfg_q;
  logic [STS_GAP_W-1:0] gap0;
  logic [STS_GAP_W-1:0] gap;
  logic [STS_SEGS_W+STS_SEG_KCHIPS_W-1:0] seg_blocks_q;
  logic [CHIPS_W-1:0] gap_chips_q;
  logic [CHIPS_W-1:0] end_chips_q;  // chips from RMARKER to one pulse after the last

  assign gap0 = {cfg_q.gap0[STS_GAP_W-1:STS_GAP_ALIGN], STS_GAP_ALIGN'(0)};
  assign gap  = {cfg_q.gap[STS_GAP_W-1:STS_GAP_ALIGN], STS_GAP_ALIGN'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (arm) begin
      cfg_q <= sts_cfg;
    end
  end

  always_ff @(posedge clk) begin
    seg_blocks_q <= cfg_q.segs * cfg_q.seg_kchips;
    gap_chips_q  <= (cfg_q.segs == '0) ? '0 : (CHIPS_W'(cfg_q.segs) - CHIPS_W'(1)) * CHIPS_W'(gap);
    end_chips_q  <= CHIPS_W'(gap0) + {seg_blocks_q, KCHIP_LSB'(0)} + gap_chips_q;
  end

  assign sts_enable = cfg_q.segs != '0;

  // EARLY ESTIMATE
  logic [CHIP_ADDR_W-1:0] early_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_q <= '0;
    end else if (early_valid) begin
      early_q <= early_chips;
    end else if (set) begin
      early_q <= '0;
    end
  end

  // STREAM AT THE TIMEBASE OUTPUT
  logic [LANES-1:0] d1_valid;
  logic [LANES-1:0] d1_skip;
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid   <= '0;
      d1_skip    <= '0;
      lane_valid <= '0;
      lane_skip  <= '0;
    end else begin
      d1_valid   <= in_valid ? in_lane_valid : '0;
      d1_skip    <= in_valid ? (in_lane_valid & in_skip) : '0;
      lane_valid <= d1_valid;
      lane_skip  <= d1_skip;
    end
  end

  // LANE OFFSETS from the position of the next timebase address
  pos_t                             pos_q;
  logic [SYM_LEN_W-1:0]             next_addr_q;
  logic [SYM_LEN_W-1:0]             next_addr;
  logic [    LANES-1:0][STEP_W-1:0] offset;
  logic [   STEP_W-1:0]             steps;

  always_comb begin
    next_addr = next_addr_q;
    steps     = '0;
    for (int l = 0; l < LANES; l++) begin
      steps = steps + STEP_W'(lane_valid[l]) + STEP_W'(lane_skip[l]);
      offset[l] = steps - STEP_W'(1);
      if (lane_valid[l]) begin
        next_addr = SYM_LEN_W'(out_addr[l]) + SYM_LEN_W'(1);
      end
    end
  end

  // The timebase address counts positions from B until its first wrap, which
  // is at least 15 cycles after B, so the start position is taken from it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_addr_q <= '0;
    end else begin
      next_addr_q <= next_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (begin_sts) begin
      pos_q <= POS_W'(D0_SAMPLES) + POS_W'(next_addr);
    end
  end

  // WINDOW SPAN, as distances from the next address to its first and last positions
  typedef logic signed [POS_W:0] distance_t;

  logic      [       LEAD_W-1:0] lead_full;
  logic      [       LEAD_W-1:0] lead_max;
  logic      [STS_TAP_IDX_W-1:0] lead_q;
  distance_t                     to_first_q;
  distance_t                     to_final_q;
  logic                          setup_q;
  logic                          live_q;

  assign lead_full = {early_q, 1'b0} + LEAD_W'(cfg_q.margin);
  assign lead_max  = cfg_q.spacing8 ? LEAD_W'(STS_TAPS_MAX - 1) : LEAD_W'(STS_TAPS_MAX / 2 - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_q <= '0;
    end else if (begin_sts) begin
      lead_q <= STS_TAP_IDX_W'((lead_full > lead_max) ? lead_max : lead_full);
    end
  end

  always_ff @(posedge clk) begin
    if (setup_q) begin
      to_first_q <= distance_t'({gap0, 1'b0}) - distance_t'(lead_q) - distance_t'(pos_q) -
          distance_t'(steps);
      to_final_q <= distance_t'({end_chips_q, 1'b0}) - distance_t'(lead_q) -
          distance_t'(pos_q) - distance_t'(steps) +
          (cfg_q.spacing8 ? distance_t'(STS_TAPS_MAX - 17) : distance_t'(STS_TAPS_MAX / 2 - 9));
    end else begin
      to_first_q <= to_first_q - distance_t'(steps);
      to_final_q <= to_final_q - distance_t'(steps);
    end
  end

  // Offset compares against a distance that may be far off or already passed
  function automatic logic reached(logic [STEP_W-1:0] lane_offset, distance_t distance);
    return distance[POS_W] ||
        (distance[POS_W-1:STEP_W] == '0 && distance[STEP_W-1:0] <= lane_offset);
  endfunction

  function automatic logic not_past(logic [STEP_W-1:0] lane_offset, distance_t distance);
    return !distance[POS_W] &&
        (distance[POS_W-1:STEP_W] != '0 || distance[STEP_W-1:0] >= lane_offset);
  endfunction

  logic [LANES-1:0] in_span;
  logic [LANES-1:0] skip_in_span;
  logic             passed;

  // A lane with skip has an offset of at least 1, and its passed-over position is one less.
  always_comb begin
    passed = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      in_span[l] = lane_valid[l] && reached(offset[l], to_first_q) &&
          not_past(offset[l], to_final_q);
      skip_in_span[l] = lane_skip[l] && reached(offset[l] - STEP_W'(1), to_first_q) &&
          not_past(offset[l] - STEP_W'(1), to_final_q);
      passed = passed || (lane_valid[l] && reached(offset[l], to_final_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q             <= 1'b0;
      live_q              <= 1'b0;
      sts_time.start      <= 1'b0;
      sts_time.stop       <= 1'b0;
      sts_time.lane_valid <= '0;
      sts_time.skip       <= '0;
      sts_time.last       <= 1'b0;
    end else begin
      setup_q             <= begin_sts;
      sts_time.start      <= setup_q && !halt;
      sts_time.stop       <= halt && live_q;
      sts_time.lane_valid <= live_q ? in_span : '0;
      sts_time.skip       <= live_q ? skip_in_span : '0;
      sts_time.last       <= live_q && passed && !halt;
      if (arm || halt || (live_q && passed)) begin
        live_q <= 1'b0;
      end else if (setup_q) begin
        live_q <= 1'b1;
      end
    end
  end

  assign sts_end       = sts_time.last;
  assign sts_time.cfg  = cfg_q;
  assign sts_time.lead = lead_q;

endmodule

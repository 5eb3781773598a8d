// Neighbourhood reads around the crossing and the walk up to the path top.
module eu_fp_nbr
  import eu_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  cir_idx_t                 first,
    input  cir_idx_t                 peak,
    input  cir_len_t                 size,
    input  logic                     cyclic,
    output logic                     rd_valid,
    input  logic                     rd_ready,
    output cir_idx_t                 rd_addr,
    input  logic                     rd_data_valid,
    output logic                     power_request,
    output logic     [FP_SLOT_W-1:0] power_request_slot,
    input  logic                     slot_valid,
    input  power_t                   slot_power,
    input  logic     [FP_SLOT_W-1:0] slot,
    output logic                     done,
    output cir_idx_t                 top,
    output power_t                   power_before,
    output power_t                   power_top,
    output power_t                   power_after
);

  localparam int unsigned READS = FP_READS;  // first-1 to first+5
  localparam int unsigned WALK_MAX = 4;
  localparam int unsigned SLOT_W = FP_SLOT_W;
  localparam int unsigned COUNT_W = $clog2(READS + 1);
  localparam int unsigned STEP_W = $clog2(WALK_MAX + 1);
  localparam int unsigned LO_W = POWER_W / 2;
  localparam int unsigned BACK_NEAR = 2;  // taps before the top, first take-back
  localparam int unsigned BACK_FAR = 3;  // taps before the top, second take-back
  localparam int unsigned NEAR_SHIFT = 2;
  localparam int unsigned FAR_SHIFT = 4;
  localparam int unsigned NEAR_CASES = WALK_MAX - BACK_NEAR + 1;
  localparam int unsigned FAR_CASES = WALK_MAX - BACK_FAR + 1;
  localparam int unsigned BACK_W = POWER_W + FAR_SHIFT;
  localparam int unsigned BACK_LO_W = BACK_W / 2;

  typedef logic [BACK_W-1:0] back_t;

  // READ ISSUE
  logic                   active;
  logic     [COUNT_W-1:0] issued;
  logic     [COUNT_W-1:0] answered;
  logic     [COUNT_W-1:0] stored;
  logic     [  READS-1:0] outside;  // STS taps beyond either end read as zero
  cir_idx_t               first_reg;
  logic     [ STEP_W-1:0] walk_limit;
  logic                   rd_accept;
  cir_len_t               span;

  assign rd_valid = active && issued != COUNT_W'(READS);
  assign rd_accept = rd_valid && rd_ready;
  assign span = first > peak ? CIR_LEN_W'(peak) + size - CIR_LEN_W'(first) :
      CIR_LEN_W'(peak) - CIR_LEN_W'(first);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active   <= 1'b0;
      issued   <= '0;
      answered <= '0;
    end else if (start) begin
      active   <= 1'b1;
      issued   <= '0;
      answered <= '0;
    end else begin
      if (rd_accept) issued <= issued + 1'b1;
      if (active && rd_data_valid) answered <= answered + 1'b1;
      if (stored == COUNT_W'(READS)) active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rd_addr    <= first == '0 ? CIR_IDX_W'(size - 1'b1) : first - 1'b1;
      first_reg  <= first;
      walk_limit <= span > CIR_LEN_W'(WALK_MAX) ? STEP_W'(WALK_MAX) : STEP_W'(span);
      for (int j = 0; j < READS; j++)
      outside[j] <= !cyclic && (CIR_LEN_W'(first) + CIR_LEN_W'(j) < 1 ||
                                  CIR_LEN_W'(first) + CIR_LEN_W'(j) > size);
    end else if (rd_accept) begin
      rd_addr <= CIR_LEN_W'(rd_addr) == size - 1'b1 ? '0 : rd_addr + 1'b1;
    end
  end

  // POWERS
  power_t powers[READS];

  assign power_request      = active && rd_data_valid;
  assign power_request_slot = answered[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || start) stored <= '0;
    else if (slot_valid) stored <= stored + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (slot_valid) powers[slot] <= outside[slot] ? '0 : slot_power;
  end

  // WALK COMPARES
  // Step s goes from tap first+s (slot s+1) to tap first+s+1 (slot s+2).
  logic                walk_start;
  logic [WALK_MAX-1:0] rise_hi_gt;
  logic [WALK_MAX-1:0] rise_hi_eq;
  logic [WALK_MAX-1:0] rise_lo_gt;
  logic                rise_valid;

  assign walk_start = active && stored == COUNT_W'(READS);

  always_ff @(posedge clk) begin
    for (int s = 0; s < WALK_MAX; s++) begin
      rise_hi_gt[s] <= powers[s+2][POWER_W-1:LO_W] > powers[s+1][POWER_W-1:LO_W];
      rise_hi_eq[s] <= powers[s+2][POWER_W-1:LO_W] == powers[s+1][POWER_W-1:LO_W];
      rise_lo_gt[s] <= powers[s+2][LO_W-1:0] > powers[s+1][LO_W-1:0];
    end
  end

  // TAKE-BACK COMPARES
  // Case c covers a climb of c + BACK_NEAR (BACK_FAR) steps, whose top sits in
  // slot c + BACK_NEAR + 1 (BACK_FAR + 1).
  logic  [NEAR_CASES-1:0] near_hi_gt;
  logic  [NEAR_CASES-1:0] near_hi_eq;
  logic  [NEAR_CASES-1:0] near_lo_gt;
  logic  [ FAR_CASES-1:0] far_hi_gt;
  logic  [ FAR_CASES-1:0] far_hi_eq;
  logic  [ FAR_CASES-1:0] far_lo_gt;
  back_t                  near_edge  [NEAR_CASES];
  back_t                  near_top   [NEAR_CASES];
  back_t                  far_edge   [ FAR_CASES];
  back_t                  far_top    [ FAR_CASES];

  always_comb begin
    for (int c = 0; c < NEAR_CASES; c++) begin
      near_edge[c] = back_t'(powers[c+1]) << NEAR_SHIFT;
      near_top[c]  = back_t'(powers[c+BACK_NEAR+1]);
    end
    for (int c = 0; c < FAR_CASES; c++) begin
      far_edge[c] = back_t'(powers[c+1]) << FAR_SHIFT;
      far_top[c]  = back_t'(powers[c+BACK_FAR+1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NEAR_CASES; c++) begin
      near_hi_gt[c] <= near_edge[c][BACK_W-1:BACK_LO_W] > near_top[c][BACK_W-1:BACK_LO_W];
      near_hi_eq[c] <= near_edge[c][BACK_W-1:BACK_LO_W] == near_top[c][BACK_W-1:BACK_LO_W];
      near_lo_gt[c] <= near_edge[c][BACK_LO_W-1:0] > near_top[c][BACK_LO_W-1:0];
    end
    for (int c = 0; c < FAR_CASES; c++) begin
      far_hi_gt[c] <= far_edge[c][BACK_W-1:BACK_LO_W] > far_top[c][BACK_W-1:BACK_LO_W];
      far_hi_eq[c] <= far_edge[c][BACK_W-1:BACK_LO_W] == far_top[c][BACK_W-1:BACK_LO_W];
      far_lo_gt[c] <= far_edge[c][BACK_LO_W-1:0] > far_top[c][BACK_LO_W-1:0];
    end
  end

  // WALK LENGTH
  // A tap two or three before the top that holds more than the rising edge of
  // the top's own pulse can is the top of an earlier path, and the walk goes
  // back to it.
  logic [  WALK_MAX-1:0] rises;
  logic [NEAR_CASES-1:0] near_back;
  logic [ FAR_CASES-1:0] far_back;
  logic [    STEP_W-1:0] climb;
  logic [    STEP_W-1:0] steps;
  logic [    STEP_W-1:0] steps_reg;
  logic                  steps_valid;

  assign rises     = rise_hi_gt | (rise_hi_eq & rise_lo_gt);
  assign near_back = near_hi_gt | (near_hi_eq & near_lo_gt);
  assign far_back  = far_hi_gt | (far_hi_eq & far_lo_gt);

  always_comb begin
    climb = '0;
    for (int s = WALK_MAX - 1; s >= 0; s--) begin
      if (!rises[s] || STEP_W'(s) >= walk_limit) climb = STEP_W'(s);
    end
    if (&rises && walk_limit == STEP_W'(WALK_MAX)) climb = STEP_W'(WALK_MAX);

    steps = climb;
    for (int c = FAR_CASES - 1; c >= 0; c--) begin
      if (climb == STEP_W'(c + BACK_FAR) && far_back[c]) steps = STEP_W'(c);
    end
    for (int c = NEAR_CASES - 1; c >= 0; c--) begin
      if (climb == STEP_W'(c + BACK_NEAR) && near_back[c]) steps = STEP_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_valid  <= 1'b0;
      steps_valid <= 1'b0;
      done        <= 1'b0;
    end else begin
      rise_valid  <= walk_start;
      steps_valid <= rise_valid;
      done        <= steps_valid;
    end
  end

  always_ff @(posedge clk) steps_reg <= steps;

  // TOP AND ITS NEIGHBOURS
  cir_len_t top_sum;

  assign top_sum = CIR_LEN_W'(first_reg) + CIR_LEN_W'(steps_reg);

  always_ff @(posedge clk) begin
    top          <= top_sum >= size ? CIR_IDX_W'(top_sum - size) : CIR_IDX_W'(top_sum);
    power_before <= powers[steps_reg];
    power_top    <= powers[steps_reg+1];
    power_after  <= powers[steps_reg+2];
  end

endmodule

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
    output cir_idx_t                 power_request_idx,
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

  // ANSWER ADDRESS
  // Answers come in read order, so the address of each one follows the reads.
  always_ff @(posedge clk) begin
    if (start) power_request_idx <= first == '0 ? CIR_IDX_W'(size - 1'b1) : first - 1'b1;
    else if (power_request)
      power_request_idx <= CIR_LEN_W'(power_request_idx) == size - 1'b1 ? '0 :
          power_request_idx + 1'b1;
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

  // WALK LENGTH
  logic [WALK_MAX-1:0] rises;
  logic [  STEP_W-1:0] steps;
  logic [  STEP_W-1:0] steps_reg;
  logic                steps_valid;

  assign rises = rise_hi_gt | (rise_hi_eq & rise_lo_gt);

  always_comb begin
    steps = '0;
    for (int s = WALK_MAX - 1; s >= 0; s--) begin
      if (!rises[s] || STEP_W'(s) >= walk_limit) steps = STEP_W'(s);
    end
    if (&rises && walk_limit == STEP_W'(WALK_MAX)) steps = STEP_W'(WALK_MAX);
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

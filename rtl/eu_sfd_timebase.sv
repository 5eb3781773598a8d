// Frame timebase: the stream delayed two cycles with frame addresses and frame count.
module eu_sfd_timebase
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic      arm,
    input sym_len_t  sym_samples,
    input logic      set,
    input sym_addr_t origin_addr,

    // STREAM
    input logic                 in_valid,
    input csample_t [LANES-1:0] in_sample,
    input logic     [LANES-1:0] in_lane_valid,
    input logic     [LANES-1:0] in_skip,
    input frac_t    [LANES-1:0] in_phase,

    // TIMEBASE
    output logic                  out_valid,
    output csample_t  [LANES-1:0] out_sample,
    output logic      [LANES-1:0] out_lane_valid,
    output sym_addr_t [LANES-1:0] out_addr,
    output logic      [LANES-1:0] out_sym_start,
    output sym_cnt_t              out_sym_count,
    output logic                  out_detect,

    // FRAME START AT THE OUTPUT
    output logic     start_valid,
    output lane_t    start_lane,
    output frac_t    start_phase,
    output logic     start_gap,    // address 0 was passed over
    output sym_cnt_t start_count
);

  localparam int unsigned RAW_W = SYM_LEN_W + 2;
  localparam int unsigned STEP_W = 4;

  typedef logic signed [RAW_W-1:0] raw_t;

  // STATE
  sym_len_t               len_q;
  sym_len_t               base_q;  // last address given out plus one, 0 to N
  sym_cnt_t               count_q;  // frame of the last address

  // LANE ARITHMETIC
  sym_len_t               base;
  sym_cnt_t               count_base;
  logic      [ LANES-1:0] lane_valid;
  logic      [ LANES-1:0] lane_skip;
  logic      [STEP_W-1:0] steps                                              [LANES];
  raw_t                   raw                                                [LANES];
  raw_t                   raw_len;
  logic      [ LANES-1:0] wrapped;
  logic      [ LANES-1:0] first;
  sym_addr_t [ LANES-1:0] addr;
  logic      [ LANES-1:0] sym_start;
  raw_t                   raw_next;
  sym_len_t               base_next;
  lane_t                  first_lane;

  always_comb begin
    logic [STEP_W-1:0] running;
    logic              seen;

    base       = set ? sym_len_t'(origin_addr) : base_q;
    count_base = set ? '0 : count_q;
    raw_len    = raw_t'({1'b0, len_q});
    running    = '0;
    seen       = 1'b0;
    first_lane = '0;

    for (int l = 0; l < LANES; l++) begin
      lane_valid[l] = in_valid && in_lane_valid[l];
      lane_skip[l]  = lane_valid[l] && in_skip[l] && !(set && l == 0);
      running       = running + STEP_W'(lane_valid[l]) + STEP_W'(lane_skip[l]);
      steps[l]      = running;
      raw[l]        = raw_t'({1'b0, base}) + raw_t'({1'b0, steps[l]}) - raw_t'(1);
      wrapped[l]    = lane_valid[l] && (raw[l] >= raw_len);
      addr[l]       = wrapped[l] ? SYM_ADDR_W'(raw[l] - raw_len) : SYM_ADDR_W'(raw[l]);
      sym_start[l]  = lane_valid[l] && (addr[l] == '0);
      first[l]      = wrapped[l] && !seen;
      if (first[l]) begin
        first_lane = lane_t'(l);
      end
      seen = seen || wrapped[l];
    end

    raw_next  = raw[LANES-1] + raw_t'(1);
    base_next = (raw[LANES-1] >= raw_len) ? sym_len_t'(raw_next - raw_len) : sym_len_t'(raw_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_q   <= sym_len_t'(SYM_SAMPLES_MAX);
      base_q  <= '0;
      count_q <= '0;
    end else if (arm) begin
      len_q   <= sym_samples;
      base_q  <= '0;
      count_q <= '0;
    end else begin
      base_q  <= base_next;
      count_q <= count_base + sym_cnt_t'(|first);
    end
  end

  // STAGE 1
  logic                  s1_valid;
  csample_t  [LANES-1:0] s1_sample;
  logic      [LANES-1:0] s1_lane_valid;
  sym_addr_t [LANES-1:0] s1_addr;
  logic      [LANES-1:0] s1_sym_start;
  sym_cnt_t              s1_sym_count;
  logic                  s1_detect;
  logic                  s1_start_valid;
  lane_t                 s1_start_lane;
  frac_t                 s1_start_phase;
  logic                  s1_start_gap;
  sym_cnt_t              s1_start_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid       <= 1'b0;
      s1_lane_valid  <= '0;
      s1_sym_start   <= '0;
      s1_sym_count   <= '0;
      s1_detect      <= 1'b0;
      s1_start_valid <= 1'b0;
    end else begin
      s1_valid       <= in_valid;
      s1_lane_valid  <= lane_valid;
      s1_sym_start   <= sym_start;
      s1_sym_count   <= count_base + sym_cnt_t'(first[0]);
      s1_detect      <= set;
      s1_start_valid <= |first;
    end
  end

  always_ff @(posedge clk) begin
    s1_sample      <= in_sample;
    s1_addr        <= addr;
    s1_start_lane  <= first_lane;
    s1_start_phase <= in_phase[first_lane];
    s1_start_gap   <= addr[first_lane] != '0;
    s1_start_count <= count_base + sym_cnt_t'(1);
  end

  // STAGE 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid      <= 1'b0;
      out_lane_valid <= '0;
      out_sym_start  <= '0;
      out_sym_count  <= '0;
      out_detect     <= 1'b0;
      start_valid    <= 1'b0;
    end else begin
      out_valid      <= s1_valid;
      out_lane_valid <= s1_lane_valid;
      out_sym_start  <= s1_sym_start;
      out_sym_count  <= s1_sym_count;
      out_detect     <= s1_detect;
      start_valid    <= s1_start_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_sample  <= s1_sample;
    out_addr    <= s1_addr;
    start_lane  <= s1_start_lane;
    start_phase <= s1_start_phase;
    start_gap   <= s1_start_gap;
    start_count <= s1_start_count;
  end

endmodule

// Worst periodic-autocorrelation sidelobe of the loaded preamble code.
module eu_fp_code_sidelobe
  import eu_pkg::*;
#(
    parameter int unsigned SPREAD_W = 5
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  code_table_t                code,
    input  code_len_t                  code_len,
    output logic                       busy,
    output logic                       valid,
    output logic                       ideal,     // no sidelobe at any shift
    output logic        [SPREAD_W-1:0] spread     // floor(log2(R(0)^2 / max R(k)^2))
);

  localparam int unsigned CORR_W = CODE_IDX_W + 2;  // R(k) from -128 to 128
  localparam int unsigned MAG_W = CODE_IDX_W + 1;
  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned LEVEL_W = $clog2(SQUARE_W);
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = CODE_LEN_MAX / GROUP_W;
  localparam int unsigned PART_W = $clog2(GROUP_W) + 2;

  function automatic logic [LEVEL_W-1:0] top_bit(logic [SQUARE_W-1:0] value);
    logic [LEVEL_W-1:0] position;
    position = '0;
    for (int b = 0; b < SQUARE_W; b++) if (value[b]) position = LEVEL_W'(b);
    return position;
  endfunction

  // SHIFT SEQUENCE
  // The rotated copy steps one element a cycle, so shift k is formed in cycle
  // k after the start. Elements from L on are never used.
  code_table_t                    rotated;
  logic        [CODE_LEN_MAX-1:0] used;
  logic        [CODE_LEN_MAX-1:0] wraps;
  logic                           stepping;
  code_len_t                      shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepping <= 1'b0;
      shift    <= '0;
    end else if (start) begin
      stepping <= 1'b1;
      shift    <= '0;
    end else if (stepping) begin
      shift <= shift + 1'b1;
      if ({1'b0, shift} + 1'b1 >= {1'b0, code_len}) stepping <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rotated <= code;
      for (int i = 0; i < CODE_LEN_MAX; i++) begin
        used[i]  <= CODE_LEN_W'(i) < code_len;
        wraps[i] <= CODE_LEN_W'(i + 1) == code_len;
      end
    end else if (stepping) begin
      for (int i = 0; i < CODE_LEN_MAX; i++) begin
        if (wraps[i]) rotated[i] <= rotated[0];
        else if (i < CODE_LEN_MAX - 1) rotated[i] <= rotated[(i+1)%CODE_LEN_MAX];
      end
    end
  end

  // PRODUCTS AND GROUP SUMS
  logic                     part_valid;
  logic                     part_zero;
  logic signed [PART_W-1:0] parts      [GROUPS];

  always_ff @(posedge clk) begin
    if (!rst_n) part_valid <= 1'b0;
    else part_valid <= stepping;
  end

  always_ff @(posedge clk) begin
    part_zero <= shift == '0;
    for (int g = 0; g < GROUPS; g++) begin
      logic signed [PART_W-1:0] sum;
      sum = '0;
      for (int j = 0; j < GROUP_W; j++) begin
        if (used[g*GROUP_W+j]) begin
          sum = sum + PART_W'(trit_value(code[g*GROUP_W+j]) * trit_value(rotated[g*GROUP_W+j]));
        end
      end
      parts[g] <= sum;
    end
  end

  // CORRELATION
  logic                     corr_valid;
  logic                     corr_zero;
  logic signed [CORR_W-1:0] corr;

  always_ff @(posedge clk) begin
    if (!rst_n) corr_valid <= 1'b0;
    else corr_valid <= part_valid;
  end

  always_ff @(posedge clk) begin
    logic signed [CORR_W-1:0] sum;
    sum = '0;
    for (int g = 0; g < GROUPS; g++) sum = sum + CORR_W'(parts[g]);
    corr      <= sum;
    corr_zero <= part_zero;
  end

  // PEAK AND WORST SIDELOBE
  logic [MAG_W-1:0] zero_lag;
  logic [MAG_W-1:0] worst;
  logic [MAG_W-1:0] magnitude;
  logic             sweep_end;

  assign magnitude = corr < 0 ? MAG_W'(-corr) : MAG_W'(corr);

  always_ff @(posedge clk) begin
    if (start) begin
      zero_lag <= '0;
      worst    <= '0;
    end else if (corr_valid) begin
      if (corr_zero) zero_lag <= magnitude;
      else if (magnitude > worst) worst <= magnitude;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) sweep_end <= 1'b0;
    else sweep_end <= corr_valid && !part_valid;
  end

  // SPREAD IN OCTAVES
  // The exponent difference of the two squares can be one too high, which a
  // shifted compare of the squares settles.
  logic [  SQUARE_W-1:0] zero_square;
  logic [  SQUARE_W-1:0] worst_square;
  logic [   LEVEL_W-1:0] level_gap;
  logic                  square_valid;
  logic                  gap_valid;
  logic [2*SQUARE_W-1:0] shifted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      gap_valid    <= 1'b0;
    end else begin
      square_valid <= sweep_end;
      gap_valid    <= square_valid;
    end
  end

  always_ff @(posedge clk) begin
    zero_square  <= zero_lag * zero_lag;
    worst_square <= worst * worst;
    level_gap    <= top_bit(zero_square) - top_bit(worst_square);
  end

  assign shifted = (2 * SQUARE_W)'(worst_square) << level_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid  <= 1'b0;
      ideal  <= 1'b1;
      spread <= '0;
    end else if (start) begin
      valid <= 1'b0;
    end else if (gap_valid) begin
      valid <= 1'b1;
      ideal <= worst == '0;
      spread <= shifted > (2 * SQUARE_W)'(zero_square) ? SPREAD_W'(level_gap - 1'b1) :
          SPREAD_W'(level_gap);
    end
  end

  assign busy = stepping || part_valid || corr_valid || sweep_end || square_valid || gap_valid;

endmodule

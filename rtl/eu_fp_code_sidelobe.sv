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
    output logic                       equal,     // the same R(k) at every shift k from 1
    output logic        [SPREAD_W-1:0] spread     // floor(log2(R(0)^2 / max R(k)^2))
);

  localparam int unsigned SLICE_W = 32;  // code elements multiplied per cycle
  localparam int unsigned SLICES = CODE_LEN_MAX / SLICE_W;
  localparam int unsigned SLICE_SEL_W = $clog2(SLICES);
  localparam int unsigned AUTOCORR_W = CODE_IDX_W + 2;  // R(k) from -128 to 128
  localparam int unsigned PART_W = $clog2(SLICE_W) + 2;
  localparam int unsigned COUNT_W = $clog2(SLICE_W) + 1;
  localparam int unsigned MAG_W = CODE_IDX_W + 1;
  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned LEVEL_W = $clog2(SQUARE_W);

  typedef trit_t [SLICE_W-1:0] slice_t;

  function automatic logic [LEVEL_W-1:0] top_bit(logic [SQUARE_W-1:0] value);
    logic [LEVEL_W-1:0] position;
    position = '0;
    for (int b = 0; b < SQUARE_W; b++) if (value[b]) position = LEVEL_W'(b);
    return position;
  endfunction

  // ELEMENT MASK AND WRAP POINT
  // Elements from L on are zeroed when the rotated copy is loaded, so every
  // product beyond L is zero and the table may hold anything there. The table
  // is read while the sweep runs and must stay unchanged. The wrap point and
  // the sweep end take L as held from the start, to keep a length written
  // after an abort out of a sweep that is still running. Each mask comes from
  // a split decode of L - 1, which keeps it to one gate per element.
  localparam int unsigned LOW_W = 3;
  localparam int unsigned LOWS = 2 ** LOW_W;
  localparam int unsigned HIGHS = CODE_LEN_MAX / LOWS;

  code_len_t                    length;  // L of the sweep under way
  logic      [  CODE_IDX_W-1:0] load_last;
  logic      [  CODE_IDX_W-1:0] sweep_last;
  logic      [        LOWS-1:0] load_low_from;
  logic      [       HIGHS-1:0] load_high_is;
  logic      [       HIGHS-1:0] load_high_above;
  logic      [        LOWS-1:0] sweep_low_is;
  logic      [       HIGHS-1:0] sweep_high_is;
  logic      [CODE_LEN_MAX-1:0] used;
  logic      [CODE_LEN_MAX-1:0] wraps;

  always_ff @(posedge clk) begin
    if (!rst_n) length <= '0;
    else if (start) length <= code_len;
  end

  assign load_last  = CODE_IDX_W'(code_len - 1'b1);
  assign sweep_last = CODE_IDX_W'(length - 1'b1);

  always_comb begin
    for (int j = 0; j < LOWS; j++) begin
      load_low_from[j] = load_last[LOW_W-1:0] >= LOW_W'(j);
      sweep_low_is[j]  = sweep_last[LOW_W-1:0] == LOW_W'(j);
    end
    for (int h = 0; h < HIGHS; h++) begin
      load_high_is[h]    = load_last[CODE_IDX_W-1:LOW_W] == (CODE_IDX_W - LOW_W)'(h);
      load_high_above[h] = load_last[CODE_IDX_W-1:LOW_W] > (CODE_IDX_W - LOW_W)'(h);
      sweep_high_is[h]   = sweep_last[CODE_IDX_W-1:LOW_W] == (CODE_IDX_W - LOW_W)'(h);
    end
    for (int i = 0; i < CODE_LEN_MAX; i++) begin
      used[i]  = load_high_above[i/LOWS] || (load_high_is[i/LOWS] && load_low_from[i%LOWS]);
      wraps[i] = sweep_high_is[i/LOWS] && sweep_low_is[i%LOWS];
    end
  end

  // SHIFT SEQUENCE
  // Shift k takes SLICES cycles, one slice a cycle, and then the rotated copy
  // steps one element. A start can come while an earlier sweep still runs,
  // for example after an abort, so it clears the valid flag of every stage
  // behind the stepping as well. Otherwise a correlation of the earlier sweep
  // reaches the worst sidelobe after its clear.
  code_table_t                   rotated;
  logic                          stepping;
  code_len_t                     shift;
  logic        [SLICE_SEL_W-1:0] slice;
  logic                          last_slice;
  logic                          last_shift;

  assign last_slice = slice == SLICE_SEL_W'(SLICES - 1);
  assign last_shift = {1'b0, shift} + 1'b1 >= {1'b0, length};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepping <= 1'b0;
      shift    <= '0;
      slice    <= '0;
    end else if (start) begin
      stepping <= 1'b1;
      shift    <= '0;
      slice    <= '0;
    end else if (stepping) begin
      slice <= slice + 1'b1;
      if (last_slice) begin
        shift <= shift + 1'b1;
        if (last_shift) stepping <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int i = 0; i < CODE_LEN_MAX; i++) rotated[i] <= used[i] ? code[i] : TRIT_ZERO;
    end else if (stepping && last_slice) begin
      for (int i = 0; i < CODE_LEN_MAX; i++) begin
        if (wraps[i]) rotated[i] <= rotated[0];
        else if (i < CODE_LEN_MAX - 1) rotated[i] <= rotated[i+1];
      end
    end
  end

  // SLICE PRODUCTS
  slice_t                   base_slice;
  slice_t                   rotated_slice;
  logic                     part_valid;
  logic                     part_first;
  logic                     part_last;
  logic                     part_zero;
  logic signed [PART_W-1:0] part;

  // Slices are picked from arrays, so each element sees a four-way mux
  // rather than a shifter over the whole table.
  slice_t                   code_slices   [SLICES];
  slice_t                   rotated_slices[SLICES];

  always_comb begin
    for (int n = 0; n < SLICES; n++) begin
      for (int j = 0; j < SLICE_W; j++) begin
        code_slices[n][j]    = code[n*SLICE_W+j];
        rotated_slices[n][j] = rotated[n*SLICE_W+j];
      end
    end
  end

  assign base_slice    = code_slices[slice];
  assign rotated_slice = rotated_slices[slice];

  always_ff @(posedge clk) begin
    if (!rst_n || start) part_valid <= 1'b0;
    else part_valid <= stepping;
  end

  // A product of two trits is nonzero when both are, and negative when their
  // signs differ, so the slice sum is a count of each without a multiplier.
  logic [SLICE_W-1:0] product_pos;
  logic [SLICE_W-1:0] product_neg;

  always_comb begin
    for (int j = 0; j < SLICE_W; j++) begin
      product_pos[j] = base_slice[j][0] && rotated_slice[j][0] &&
          base_slice[j][1] == rotated_slice[j][1];
      product_neg[j] = base_slice[j][0] && rotated_slice[j][0] &&
          base_slice[j][1] != rotated_slice[j][1];
    end
  end

  // Pairwise tree, so each level adds only as many bits as it needs
  function automatic logic [COUNT_W-1:0] count_ones(logic [SLICE_W-1:0] bits);
    logic [1:0] pairs[SLICE_W/2];
    logic [2:0] quads[SLICE_W/4];
    logic [3:0] octets[SLICE_W/8];
    logic [4:0] halves[2];
    for (int n = 0; n < SLICE_W / 2; n++) pairs[n] = 2'(bits[2*n]) + 2'(bits[2*n+1]);
    for (int n = 0; n < SLICE_W / 4; n++) quads[n] = 3'(pairs[2*n]) + 3'(pairs[2*n+1]);
    for (int n = 0; n < SLICE_W / 8; n++) octets[n] = 4'(quads[2*n]) + 4'(quads[2*n+1]);
    for (int n = 0; n < 2; n++) halves[n] = 5'(octets[2*n]) + 5'(octets[2*n+1]);
    return COUNT_W'(halves[0]) + COUNT_W'(halves[1]);
  endfunction

  always_ff @(posedge clk) begin
    logic signed [PART_W-1:0] sum;
    sum = PART_W'(count_ones(product_pos)) - PART_W'(count_ones(product_neg));
    part       <= sum;
    part_first <= slice == '0;
    part_last  <= last_slice;
    part_zero  <= shift == '0;
  end

  // CORRELATION
  logic signed [AUTOCORR_W-1:0] corr;
  logic                         corr_valid;
  logic                         corr_zero;
  logic signed [AUTOCORR_W-1:0] total;

  assign total = (part_first ? AUTOCORR_W'(0) : corr) + AUTOCORR_W'(part);

  always_ff @(posedge clk) begin
    if (!rst_n || start) corr_valid <= 1'b0;
    else corr_valid <= part_valid && part_last;
  end

  always_ff @(posedge clk) begin
    if (part_valid) begin
      corr      <= total;
      corr_zero <= part_zero;
    end
  end

  // PEAK AND WORST SIDELOBE
  logic [MAG_W-1:0] zero_lag;
  logic [MAG_W-1:0] worst;
  logic [MAG_W-1:0] magnitude;
  logic             sweep_end;

  assign magnitude = corr < 0 ? MAG_W'(-corr) : MAG_W'(corr);

  // EQUAL SIDELOBES
  logic signed [AUTOCORR_W-1:0] first_side;
  logic                         side_seen;
  logic                         unequal;

  always_ff @(posedge clk) begin
    if (start) begin
      side_seen <= 1'b0;
      unequal   <= 1'b0;
    end else if (corr_valid && !corr_zero) begin
      side_seen <= 1'b1;
      if (!side_seen) first_side <= corr;
      else if (corr != first_side) unequal <= 1'b1;
    end
  end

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
    if (!rst_n || start) sweep_end <= 1'b0;
    else sweep_end <= corr_valid && !stepping && !part_valid;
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
    if (!rst_n || start) begin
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
      equal  <= 1'b0;
      spread <= '0;
    end else if (start) begin
      valid <= 1'b0;
    end else if (gap_valid) begin
      valid <= 1'b1;
      ideal <= worst == '0;
      equal <= !unequal;
      spread <= shifted > (2 * SQUARE_W)'(zero_square) ? SPREAD_W'(level_gap - 1'b1) :
          SPREAD_W'(level_gap);
    end
  end

  assign busy = stepping || part_valid || corr_valid || sweep_end || square_valid || gap_valid;

endmodule

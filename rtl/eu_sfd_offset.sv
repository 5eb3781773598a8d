// Differential SFD search at each chip offset after the reference path.
module eu_sfd_offset
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic                         arm,
    input logic         [SFD_LEN_W-1:0] sfd_len,
    input sfd_pattern_t                 sfd_pattern,  // read in the cycles after arm
    input logic                         search_en,
    input logic         [          7:0] search_frac,
    input sym_len_t                     sym_samples,
    input delta_log2_t                  delta_log2,

    input logic clear,  // detection, drop or abort

    // FRAME TIMEBASE
    input logic      [LANES-1:0] lane_valid,
    input sym_addr_t [LANES-1:0] addr,
    input sym_cnt_t              sym_count,
    input rx_state_e             frame_state,
    input logic                  pair_phase,   // chip 0 takes lane 3 of the cycle before

    // ACQUISITION, correlator outputs four cycles after the timebase
    input corr_t [CHIP_LANES-1:0] y,
    input logic  [   NOISE_W-1:0] noise,

    // SFD FOUND
    output logic                        hit,
    output sym_cnt_t                    hit_sym,
    output logic     [SFD_OFFSET_W-1:0] hit_offset
);

  localparam int unsigned HISTORY = 16;  // differential positions scored
  localparam int unsigned MIN_POSITIONS = 8;
  localparam int unsigned HIST_IDX_W = $clog2(HISTORY);
  localparam int unsigned SCORE_W = HIST_IDX_W + 2;
  localparam int unsigned DIFF_W = 2 * CORR_W + 1;
  localparam int unsigned NOISE_LEVEL_W = 2 * (NOISE_W - NOISE_FRAC_W) + 1;
  localparam int unsigned ADDR_DIFF_W = SYM_LEN_W + 1;
  localparam int unsigned DELAY_STAGES = 4;  // timebase to correlator output
  localparam int unsigned WALK_W = SFD_IDX_W + 1;
  localparam int unsigned THRESH_PRODUCT_W = 8 + HIST_IDX_W + 1;
  localparam int unsigned BANKS = 2;
  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned STAMP_W = 5;  // symbol of the last capture, modulo 32
  localparam int unsigned STRENGTH_W = ABS_W + 2;  // |y| + |z|, both rails
  localparam int unsigned BALANCE_LOG2 = 2;  // rail sums of a valid entry within a factor of 4
  localparam int unsigned EDGE_LEVEL_LOG2 = 3;  // edge height of at least 8 noise estimates
  localparam int unsigned EDGE_GROUPS = 4;  // first stage of the reduction of earlier edges
  localparam int unsigned EDGE_LEVEL_W = NOISE_W - NOISE_FRAC_W + EDGE_LEVEL_LOG2;
  localparam int unsigned BALANCE_W = STRENGTH_W + BALANCE_LOG2;

  typedef logic signed [SCORE_W-1:0] score_t;

  typedef struct packed {
    logic valid;
    logic negative;
  } entry_t;

  typedef entry_t [HISTORY-1:0] history_t;

  typedef logic [STAMP_W-1:0] stamp_t;

  typedef logic [STRENGTH_W-1:0] strength_t;

  typedef logic [STRENGTH_W:0] twice_t;

  typedef struct packed {
    stamp_t   stamp;
    history_t history;
    corr_t    y;
  } record_t;

  typedef struct packed {
    logic                    valid;
    logic [SFD_OFFSET_W-1:0] offset;
  } lane_tag_t;

  typedef struct packed {
    logic has;  // address known, frame in RX_PREAMBLE, offset not a repeat
    logic in_span;
    logic at_end;  // offset span - 1
    logic [SFD_OFFSET_W-1:0] offset;
  } chip_class_t;

  // SETUP
  logic      [SFD_OFFSET_W:0] span_q;
  sym_addr_t                  ref_addr_q;
  sym_len_t                   modulus_q;
  logic                       en_q;
  logic      [           7:0] frac_q;
  logic      [ SFD_LEN_W-1:0] len_q;
  sym_addr_t                  ref_addr;
  logic      [SFD_OFFSET_W:0] span;

  // Taken modulo 2^10, which gives the right address also for N = 1,024.
  assign ref_addr = SYM_ADDR_W'(sym_samples) - SYM_ADDR_W'(D0_SAMPLES) -
      (SYM_ADDR_W'(2) << delta_log2);
  assign span = ((sym_samples >> 2) < sym_len_t'(SFD_OFFSETS)) ?
      (SFD_OFFSET_W + 1)'(sym_samples >> 2) : (SFD_OFFSET_W + 1)'(SFD_OFFSETS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_q     <= (SFD_OFFSET_W + 1)'(SFD_OFFSETS);
      ref_addr_q <= '0;
      modulus_q  <= sym_len_t'(SYM_SAMPLES_MAX);
      en_q       <= 1'b0;
      frac_q     <= '0;
      len_q      <= SFD_LEN_W'(SFD_LEN_MAX);
    end else if (arm) begin
      span_q     <= span;
      ref_addr_q <= ref_addr;
      modulus_q  <= sym_samples;
      en_q       <= search_en;
      frac_q     <= search_frac;
      if (sfd_len < SFD_LEN_W'(SFD_LEN_MIN)) begin
        len_q <= SFD_LEN_W'(SFD_LEN_MIN);
      end else if (sfd_len > SFD_LEN_W'(SFD_LEN_MAX)) begin
        len_q <= SFD_LEN_W'(SFD_LEN_MAX);
      end else begin
        len_q <= sfd_len;
      end
    end
  end

  // DIFFERENTIAL PATTERN
  // One pattern value a cycle after arm. Position a of the history meets
  // p_{S-1-a} p_{S-2-a}, with p_{-1} = +1 for the last preamble symbol.
  logic   [          WALK_W-1:0] walk_q;
  logic                          walking_q;
  trit_t                         walk_prev_q;
  entry_t [         HISTORY-1:0] diff_q;
  trit_t                         walk_trit;
  entry_t                        walk_entry;
  logic   [        HIST_IDX_W:0] nonzero;
  logic   [        HIST_IDX_W:0] nonzero_q;
  logic   [THRESH_PRODUCT_W-1:0] thresh_product_q;
  score_t                        thresh_q;

  function automatic logic trit_nonzero(trit_t value);
    return value == TRIT_POS || value == TRIT_NEG;
  endfunction

  assign walk_trit = sfd_pattern[SFD_IDX_W'(walk_q)];

  assign walk_entry.valid = trit_nonzero(walk_trit) && trit_nonzero(walk_prev_q);
  assign walk_entry.negative = (walk_trit == TRIT_NEG) != (walk_prev_q == TRIT_NEG);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      walk_q    <= '0;
    end else if (arm) begin
      walking_q   <= 1'b1;
      walk_q      <= '0;
      walk_prev_q <= TRIT_POS;
      diff_q      <= '0;
    end else if (walking_q) begin
      walking_q   <= walk_q + 1'b1 < len_q;
      walk_q      <= walk_q + 1'b1;
      walk_prev_q <= walk_trit;
      diff_q      <= {diff_q[HISTORY-2:0], walk_entry};
    end
  end

  always_comb begin
    nonzero = '0;
    for (int a = 0; a < HISTORY; a++) begin
      nonzero = nonzero + (HIST_IDX_W + 1)'(diff_q[a].valid);
    end
  end

  // A zero threshold never detects. A zero fraction switches the search off,
  // and so does a pattern with fewer than MIN_POSITIONS differential positions,
  // where two noise products that happen to match would already pass.
  always_ff @(posedge clk) begin
    nonzero_q        <= nonzero;
    thresh_product_q <= THRESH_PRODUCT_W'(frac_q) * THRESH_PRODUCT_W'(nonzero_q);
    if (nonzero_q < (HIST_IDX_W + 1)'(MIN_POSITIONS)) begin
      thresh_q <= '0;
    end else begin
      thresh_q <= SCORE_W'((thresh_product_q + THRESH_PRODUCT_W'(255)) >> 8);
    end
  end

  // NOISE LEVEL
  logic        [NOISE_W-NOISE_FRAC_W-1:0] noise_mag;
  logic        [       NOISE_LEVEL_W-1:0] level_q;
  logic signed [         NOISE_LEVEL_W:0] level_high_q;
  logic signed [         NOISE_LEVEL_W:0] level_low_q;
  logic        [        EDGE_LEVEL_W-1:0] edge_level_q;

  logic                                   unused_noise_frac;

  assign noise_mag = noise[NOISE_W-1:NOISE_FRAC_W];
  assign unused_noise_frac = ^noise[NOISE_FRAC_W-1:0];

  // Both signs of the level are kept, so the test of |d| takes two compares
  // side by side instead of a negation followed by a compare.
  always_ff @(posedge clk) begin
    level_q      <= NOISE_LEVEL_W'(noise_mag) * NOISE_LEVEL_W'(noise_mag) << 1;
    level_high_q <= $signed({1'b0, level_q});
    level_low_q  <= -$signed({1'b0, level_q});
    edge_level_q <= EDGE_LEVEL_W'(noise_mag) << EDGE_LEVEL_LOG2;
  end

  // CHIP OFFSETS
  chip_class_t [ CHIP_LANES-1:0] class_in;
  logic        [CHIP_ADDR_W-1:0] last_u_q;
  logic                          last_known_q;
  logic        [CHIP_ADDR_W-1:0] last_u;
  logic                          last_known;
  logic                          lane3_valid_q;  // lane 3 of the timebase cycle before
  sym_addr_t                     lane3_addr_q;

  always_ff @(posedge clk) begin
    lane3_valid_q <= lane_valid[LANES-1];
    lane3_addr_q  <= addr[LANES-1];
  end

  // Chips take their addresses by the pairing that acquisition used.
  always_comb begin
    last_u     = last_u_q;
    last_known = last_known_q;
    for (int c = 0; c < CHIP_LANES; c++) begin
      sym_addr_t                     chip_addr;
      logic signed [ADDR_DIFF_W-1:0] diff;
      logic        [CHIP_ADDR_W-1:0] u;
      logic                          known;
      {known, chip_addr} =
          chip_address(c, pair_phase, lane_valid, addr, lane3_valid_q, lane3_addr_q);
      diff = $signed(ADDR_DIFF_W'(chip_addr)) - $signed(ADDR_DIFF_W'(ref_addr_q));
      if (diff < 0) begin
        diff = diff + $signed(ADDR_DIFF_W'(modulus_q));
      end
      u = CHIP_ADDR_W'(diff >>> 1);
      class_in[c].has = known && frame_state == RX_PREAMBLE && !(last_known && u == last_u);
      class_in[c].in_span = u < CHIP_ADDR_W'(span_q);
      class_in[c].at_end = u == CHIP_ADDR_W'(span_q - 1'b1);
      class_in[c].offset = SFD_OFFSET_W'(u);
      if (known) begin
        last_u     = u;
        last_known = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_known_q <= 1'b0;
      last_u_q     <= '0;
    end else begin
      last_known_q <= last_known;
      last_u_q     <= last_u;
    end
  end

  chip_class_t [CHIP_LANES-1:0] class_pipe[DELAY_STAGES];
  sym_cnt_t                     sym_pipe  [DELAY_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int k = 0; k < DELAY_STAGES; k++) begin
        class_pipe[k] <= '0;
      end
    end else begin
      class_pipe[0] <= class_in;
      for (int k = 1; k < DELAY_STAGES; k++) begin
        class_pipe[k] <= class_pipe[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    sym_pipe[0] <= sym_count;
    for (int k = 1; k < DELAY_STAGES; k++) begin
      sym_pipe[k] <= sym_pipe[k-1];
    end
  end

  // WINDOWS
  chip_class_t [CHIP_LANES-1:0] chip;
  logic                         open_q;
  logic                         open_next;
  logic        [CHIP_LANES-1:0] capture;
  logic                         close;
  sym_cnt_t                     window_sym_q;
  logic                         opening;

  assign chip = class_pipe[DELAY_STAGES-1];

  always_comb begin
    open_next = open_q;
    capture   = '0;
    close     = 1'b0;
    opening   = 1'b0;
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (chip[c].has) begin
        if (chip[c].in_span) begin
          opening    = opening || !open_next;
          capture[c] = 1'b1;
          open_next  = !chip[c].at_end;
          close      = close || chip[c].at_end;
        end else if (open_next) begin
          open_next = 1'b0;
          close     = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_next;
    end
  end

  // The symbol holds for the whole pipeline of the window, because the next
  // window opens at least seven cycles after the last chip of this one.
  always_ff @(posedge clk) begin
    if (opening) begin
      window_sym_q <= sym_pipe[DELAY_STAGES-1];
    end
  end

  // OFFSET RECORDS
  // Two banks by offset parity, so the two chips of a cycle, which normally
  // hold consecutive offsets, each find their own read and write port.
  logic    [ CHIP_LANES-1:0] accept;
  logic    [SFD_OFFSETS-1:0] seen_q;
  logic    [      BANKS-1:0] ram_read;
  logic    [ RAM_ADDR_W-1:0] ram_read_addr  [BANKS];
  record_t [      BANKS-1:0] ram_data;
  logic    [      BANKS-1:0] ram_write;
  logic    [ RAM_ADDR_W-1:0] ram_write_addr [BANKS];
  record_t [      BANKS-1:0] ram_write_data;

  // A chip that meets the bank of the chip before it in the same cycle is not
  // accepted. Only a slip that passes over an offset can cause this.
  always_comb begin
    accept = capture;
    if (capture[0] && capture[1] && chip[0].offset[0] == chip[1].offset[0]) begin
      accept[1] = 1'b0;
    end
  end

  always_comb begin
    ram_read = '0;
    for (int b = 0; b < BANKS; b++) begin
      ram_read_addr[b] = '0;
    end
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (accept[c]) begin
        ram_read[chip[c].offset[0]] = 1'b1;
        ram_read_addr[chip[c].offset[0]] = RAM_ADDR_W'(chip[c].offset[SFD_OFFSET_W-1:1]);
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    eu_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH($bits(record_t))
    ) u_records (
        .clk         (clk),
        .write_enable(ram_write[b]),
        .write_addr  (ram_write_addr[b]),
        .write_data  (ram_write_data[b]),
        .write_mask  ('1),
        .read_enable (ram_read[b]),
        .read_addr   (ram_read_addr[b]),
        .read_data   (ram_data[b])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      seen_q <= '0;
    end else begin
      for (int c = 0; c < CHIP_LANES; c++) begin
        if (accept[c]) begin
          seen_q[chip[c].offset] <= 1'b1;
        end
      end
    end
  end

  // FETCH
  lane_tag_t [CHIP_LANES-1:0] fetch_tag;
  corr_t     [CHIP_LANES-1:0] fetch_y;
  logic      [CHIP_LANES-1:0] fetch_seen;
  logic                       fetch_close;
  record_t   [CHIP_LANES-1:0] fetch_record;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch_tag   <= '0;
      fetch_close <= 1'b0;
    end else begin
      for (int c = 0; c < CHIP_LANES; c++) begin
        fetch_tag[c] <= '{valid: accept[c], offset: chip[c].offset};
      end
      fetch_close <= close;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      fetch_y[c]    <= y[c];
      fetch_seen[c] <= seen_q[chip[c].offset];
    end
  end

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      fetch_record[c] = ram_data[fetch_tag[c].offset[0]];
    end
  end

  // PRODUCTS
  logic signed [  2*CORR_W-1:0] prod_i       [CHIP_LANES];
  logic signed [  2*CORR_W-1:0] prod_q       [CHIP_LANES];
  lane_tag_t   [CHIP_LANES-1:0] prod_tag;
  corr_t       [CHIP_LANES-1:0] prod_y;
  logic        [CHIP_LANES-1:0] prod_seen;
  stamp_t      [CHIP_LANES-1:0] prod_gap;
  history_t    [CHIP_LANES-1:0] prod_history;
  strength_t   [CHIP_LANES-1:0] prod_now;
  strength_t   [CHIP_LANES-1:0] prod_before;
  logic                         prod_close;

  function automatic strength_t rail_sum(corr_t value);
    logic [ABS_W-1:0] mag_i;
    logic [ABS_W-1:0] mag_q;
    mag_i = ABS_W'(value.i[CORR_W-1] ? -value.i : value.i);
    mag_q = ABS_W'(value.q[CORR_W-1] ? -value.q : value.q);
    return STRENGTH_W'(mag_i) + STRENGTH_W'(mag_q);
  endfunction

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      prod_i[c]       <= (2 * CORR_W)'(fetch_y[c].i) * (2 * CORR_W)'(fetch_record[c].y.i);
      prod_q[c]       <= (2 * CORR_W)'(fetch_y[c].q) * (2 * CORR_W)'(fetch_record[c].y.q);
      prod_gap[c]     <= STAMP_W'(window_sym_q) - fetch_record[c].stamp;
      prod_history[c] <= fetch_record[c].history;
      prod_now[c]     <= rail_sum(fetch_y[c]);
      prod_before[c]  <= rail_sum(fetch_record[c].y);
    end
    prod_y    <= fetch_y;
    prod_seen <= fetch_seen;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      prod_tag   <= '0;
      prod_close <= 1'b0;
    end else begin
      prod_tag   <= fetch_tag;
      prod_close <= fetch_close;
    end
  end

  // DIFFERENTIAL VALUE
  logic signed [    DIFF_W-1:0] diff_value    [CHIP_LANES];
  lane_tag_t   [CHIP_LANES-1:0] diff_tag;
  corr_t       [CHIP_LANES-1:0] diff_y;
  logic        [CHIP_LANES-1:0] diff_seen;
  stamp_t      [CHIP_LANES-1:0] diff_gap;
  history_t    [CHIP_LANES-1:0] diff_history;
  strength_t   [CHIP_LANES-1:0] diff_strength;
  logic        [CHIP_LANES-1:0] diff_balanced;
  logic        [CHIP_LANES-1:0] diff_strong;
  strength_t   [CHIP_LANES-1:0] diff_height;
  logic                         diff_close;
  strength_t   [CHIP_LANES-1:0] prod_rail_z;

  // The record's output counts only when the offset was captured since the
  // last clear, because the record itself is never cleared.
  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      prod_rail_z[c] = prod_seen[c] ? prod_before[c] : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      diff_value[c] <= DIFF_W'(prod_i[c]) + DIFF_W'(prod_q[c]);
      diff_strength[c] <= prod_now[c] + prod_rail_z[c];
      diff_balanced[c] <= (BALANCE_W'(prod_now[c]) << BALANCE_LOG2) >= BALANCE_W'(prod_rail_z[c]) &&
          (BALANCE_W'(prod_rail_z[c]) << BALANCE_LOG2) >= BALANCE_W'(prod_now[c]);
      diff_strong[c]   <= EDGE_LEVEL_W'(prod_now[c]) >= edge_level_q ||
          EDGE_LEVEL_W'(prod_rail_z[c]) >= edge_level_q;
      diff_height[c] <= prod_now[c] > prod_rail_z[c] ? prod_now[c] : prod_rail_z[c];
    end
    diff_y       <= prod_y;
    diff_seen    <= prod_seen;
    diff_gap     <= prod_gap;
    diff_history <= prod_history;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      diff_tag   <= '0;
      diff_close <= 1'b0;
    end else begin
      diff_tag   <= prod_tag;
      diff_close <= prod_close;
    end
  end

  // QUANTIZED HISTORY
  // The history moves by one place per symbol since the last capture, and the
  // places of symbols without a capture stay empty. An offset that was not
  // seen since the last clear starts from an empty history. A pair whose rail
  // sums lie more than a factor of 4 apart holds a path that starts or ends,
  // so it gives an empty entry, and above the edge level it marks an edge.
  history_t  [CHIP_LANES-1:0] new_history;
  strength_t [CHIP_LANES-1:0] new_edge;
  history_t  [CHIP_LANES-1:0] score_history;
  lane_tag_t [CHIP_LANES-1:0] score_tag;
  strength_t [CHIP_LANES-1:0] score_strength;
  strength_t [CHIP_LANES-1:0] score_edge;
  logic                       score_close;

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      logic     outside;
      logic     adjacent;
      entry_t   entry;
      history_t moved;
      outside = (NOISE_LEVEL_W + 1)'(diff_value[c]) > level_high_q ||
          (NOISE_LEVEL_W + 1)'(diff_value[c]) < level_low_q;
      adjacent = diff_seen[c] && diff_gap[c] == stamp_t'(1);
      entry.valid = adjacent && outside && diff_balanced[c];
      entry.negative = diff_value[c] < 0;
      new_edge[c] = (adjacent && !diff_balanced[c] && diff_strong[c]) ? diff_height[c] : '0;
      moved = '0;
      if (diff_seen[c] && diff_gap[c] != '0 && diff_gap[c] < stamp_t'(HISTORY)) begin
        moved = diff_history[c] << (2 * int'(diff_gap[c]));
      end
      new_history[c] = moved;
      new_history[c][0] = entry;
    end
  end

  always_comb begin
    ram_write = '0;
    for (int b = 0; b < BANKS; b++) begin
      ram_write_addr[b] = '0;
      ram_write_data[b] = '0;
    end
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (diff_tag[c].valid) begin
        ram_write[diff_tag[c].offset[0]] = 1'b1;
        ram_write_addr[diff_tag[c].offset[0]] = RAM_ADDR_W'(diff_tag[c].offset[SFD_OFFSET_W-1:1]);
        ram_write_data[diff_tag[c].offset[0]] = '{
            stamp: STAMP_W'(window_sym_q),
            history: new_history[c],
            y: diff_y[c]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    score_history  <= new_history;
    score_strength <= diff_strength;
    score_edge     <= new_edge;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      score_tag   <= '0;
      score_close <= 1'b0;
    end else begin
      score_tag   <= diff_tag;
      score_close <= diff_close;
    end
  end

  // SCORES
  // An empty entry at a pattern place counts against the offset. Otherwise a
  // code sidelobe, which only carries energy where the SFD changes sign, would
  // pass on its few valid entries.
  score_t    [CHIP_LANES-1:0] score;
  score_t    [CHIP_LANES-1:0] best_score;
  strength_t [CHIP_LANES-1:0] best_strength;
  strength_t [CHIP_LANES-1:0] best_edge;
  lane_tag_t [CHIP_LANES-1:0] best_tag;
  logic                       best_close;

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      score[c] = '0;
      for (int a = 0; a < HISTORY; a++) begin
        if (diff_q[a].valid) begin
          if (score_history[c][a].valid && score_history[c][a].negative == diff_q[a].negative) begin
            score[c] = score[c] + score_t'(1);
          end else begin
            score[c] = score[c] - score_t'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    best_score    <= score;
    best_strength <= score_strength;
    best_edge     <= score_edge;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      best_tag   <= '0;
      best_close <= 1'b0;
    end else begin
      best_tag   <= score_tag;
      best_close <= score_close;
    end
  end

  // BEST OFFSET OF THE WINDOW
  // The highest score wins, then the larger strength, then the earlier
  // offset. The precursors of a strong path score as fully as the path
  // itself, so without the strength the search placed the path up to two
  // chips early.
  logic                         found_q;
  score_t                       top_q;
  strength_t                    top_strength_q;
  logic      [SFD_OFFSET_W-1:0] top_offset_q;
  logic                         found_next;
  score_t                       top_next;
  strength_t                    top_strength_next;
  logic      [SFD_OFFSET_W-1:0] top_offset_next;

  always_comb begin
    found_next        = found_q;
    top_next          = top_q;
    top_strength_next = top_strength_q;
    top_offset_next   = top_offset_q;
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (best_tag[c].valid && thresh_q != '0 && best_score[c] >= thresh_q &&
          (!found_next || best_score[c] > top_next ||
           (best_score[c] == top_next && best_strength[c] > top_strength_next))) begin
        found_next        = 1'b1;
        top_next          = best_score[c];
        top_strength_next = best_strength[c];
        top_offset_next   = best_tag[c].offset;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || best_close) begin
      found_q <= 1'b0;
    end else begin
      found_q <= found_next;
    end
  end

  always_ff @(posedge clk) begin
    top_q          <= top_next;
    top_strength_q <= top_strength_next;
    top_offset_q   <= top_offset_next;
  end

  // PATH EDGES
  // A window is barred when an edge at least half as high as the best
  // offset's strength lies in it or in an earlier window that still meets a
  // nonzero pattern place below S - 1. The neighbours and code sidelobes of a
  // strong path end with it, and their ends often stay balanced in noise.
  // Each slot holds the edge height of the last window whose symbol falls on
  // it modulo 16, with that symbol modulo 32. The earlier windows are reduced
  // to one height while the window runs, so the close adds only two compares.
  strength_t                   edge_q;
  strength_t                   edge_next;
  logic      [    HISTORY-1:0] bar_place_q;
  strength_t [    HISTORY-1:0] edge_slot_q;
  stamp_t    [    HISTORY-1:0] edge_stamp_q;
  strength_t [    HISTORY-1:0] edge_older_q;
  strength_t [EDGE_GROUPS-1:0] edge_group_q;
  strength_t                   edge_earlier_q;
  logic                        barred;

  always_comb begin
    edge_next = edge_q;
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (best_tag[c].valid && best_edge[c] > edge_next) begin
        edge_next = best_edge[c];
      end
    end
  end

  // Places below min(S - 1, 16) with a nonzero pattern value
  always_ff @(posedge clk) begin
    for (int a = 0; a < HISTORY; a++) begin
      bar_place_q[a] <= diff_q[a].valid && SFD_LEN_W'(a + 1) < len_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      edge_q <= '0;
    end else if (best_close) begin
      edge_q <= '0;
    end else begin
      edge_q <= edge_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      edge_slot_q <= '0;
    end else if (best_close) begin
      edge_slot_q[window_sym_q[HIST_IDX_W-1:0]] <= edge_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_stamp_q <= '0;
    end else if (best_close) begin
      edge_stamp_q[window_sym_q[HIST_IDX_W-1:0]] <= STAMP_W'(window_sym_q);
    end
  end

  // EARLIER WINDOWS
  // The height is ready four cycles after the opening chip of a window, and
  // the window closes at the earliest five cycles after that chip.
  function automatic strength_t edge_group_max(strength_t [EDGE_GROUPS-1:0] heights);
    strength_t top;
    top = '0;
    for (int g = 0; g < EDGE_GROUPS; g++) begin
      if (heights[g] > top) begin
        top = heights[g];
      end
    end
    return top;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      edge_older_q   <= '0;
      edge_group_q   <= '0;
      edge_earlier_q <= '0;
    end else begin
      for (int i = 0; i < HISTORY; i++) begin
        stamp_t back;
        back = STAMP_W'(window_sym_q) - edge_stamp_q[i];
        edge_older_q[i] <= (back != '0 && back < stamp_t'(HISTORY) &&
                            bar_place_q[back[HIST_IDX_W-1:0]]) ? edge_slot_q[i] : '0;
      end
      for (int g = 0; g < EDGE_GROUPS; g++) begin
        strength_t group;
        group = '0;
        for (int i = 0; i < HISTORY / EDGE_GROUPS; i++) begin
          if (edge_older_q[g*(HISTORY/EDGE_GROUPS)+i] > group) begin
            group = edge_older_q[g*(HISTORY/EDGE_GROUPS)+i];
          end
        end
        edge_group_q[g] <= group;
      end
      edge_earlier_q <= edge_group_max(edge_group_q);
    end
  end

  assign barred = (bar_place_q[0] && {edge_next, 1'b0} >= twice_t'(top_strength_next)) ||
      (|bar_place_q[HISTORY-1:1] && {edge_earlier_q, 1'b0} >= twice_t'(top_strength_next));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hit <= 1'b0;
    end else begin
      hit <= best_close && found_next && en_q && !barred;
    end
  end

  always_ff @(posedge clk) begin
    if (best_close) begin
      hit_sym    <= window_sym_q;
      hit_offset <= top_offset_next;
    end
  end

endmodule

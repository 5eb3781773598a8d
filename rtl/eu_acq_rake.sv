// Rake windows around the reference path: channel estimate, soft values and amplitude.
module eu_acq_rake
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,  // detection, clears the estimate
    input sym_len_t sym_samples,
    input logic [CHIP_ADDR_W:0] sym_chips,
    input sym_addr_t ref_addr,
    input logic [RAKE_W-1:0] rake_before,
    input logic [RAKE_W-1:0] rake_after,
    input logic [EARLY_W-1:0] early_span,
    input logic [CFO_PAIRS_W-1:0] cfo_pairs,
    input logic [WINDOW_W-1:0] first_window,  // window of the first paired output
    input logic [7:0] settle_syms,  // the estimate freezes after this symbol
    input logic freeze_enable,  // the carrier loop tracks
    eu_frame_if.snk frame,
    input logic pair_phase,  // with the timebase, chip 0 takes lane 3 of the cycle before
    input logic chip_ok,  // tracked stream cycle at the correlator output
    input corr_t [CHIP_LANES-1:0] y,

    // SOFT VALUES
    output logic     soft_valid,
    output sym_cnt_t soft_sym,
    output soft_t    soft_re,
    output soft_t    soft_im,
    output soft_t    amplitude,
    output logic     frozen,      // later soft values share the final estimate

    // TO THE CARRIER OFFSET, near classes with the correlator output, the
    // close one cycle later
    output logic [CHIP_LANES-1:0]      near_hit,
    output logic [CHIP_LANES-1:0][1:0] near_index,
    output logic                       cfo_close,
    output logic [  WINDOW_W-1:0]      cfo_window,

    // TO THE EARLY SUMS, with the correlator output
    output logic [CHIP_LANES-1:0]                 early_hit,
    output logic [CHIP_LANES-1:0][SPAN_IDX_W-1:0] early_slot,  // e - 1
    output logic [CHIP_LANES-1:0]                 ref_hit
);

  localparam int unsigned ADDR_DIFF_W = SYM_LEN_W + 1;
  localparam int unsigned LANESUM_W = TERM_W + 1;
  localparam int unsigned WEIGHT_DIFF_W = WEIGHT_W + 1;
  localparam int unsigned UPDATE_LANES = 2;  // offsets updated per cycle, one row
  localparam int unsigned LANE_IDX_W = $clog2(UPDATE_LANES);
  localparam int unsigned ROW_W = SPAN_IDX_W - LANE_IDX_W;
  localparam int unsigned ROWS = SPAN_SLOTS / UPDATE_LANES;
  localparam int unsigned ESTIMATE_COPIES = CHIP_LANES + 1;
  localparam int unsigned SWEEP_COPY = CHIP_LANES;
  localparam int unsigned ESTIMATE_DEPTH = 64;  // register file shape, rows 32 to 63 unused
  localparam int unsigned ESTIMATE_ADDR_W = $clog2(ESTIMATE_DEPTH);
  localparam int unsigned ESTIMATE_ROW_W = UPDATE_LANES * $bits(weight_t);
  localparam int unsigned KEPT_ROW_W = UPDATE_LANES * $bits(corr_t);

  typedef struct packed {
    logic has;  // the chip has a frame address
    logic in_span;
    logic at_end;  // j = rake_after
    logic [SPAN_IDX_W-1:0] slot;
    logic early;
    logic [SPAN_IDX_W-1:0] early_slot;  // e - 1
    logic ref_chip;
    logic near_ref;  // offset -1, 0 or +1, for the carrier offset
    logic [1:0] near_index;
  } chip_class_t;

  // CHIP ADDRESS AND OFFSET
  logic        [ CHIP_LANES-1:0][CHIP_ADDR_W-1:0] half_offset;
  logic        [ CHIP_LANES-1:0]                  has_addr;
  sym_cnt_t                                       sym_a;
  sym_addr_t                                      chip_addr   [CHIP_LANES];
  logic signed [ADDR_DIFF_W-1:0]                  addr_diff   [CHIP_LANES];
  logic        [ CHIP_LANES-1:0]                  addr_known;
  logic                                           lane3_valid;
  sym_addr_t                                      lane3_addr;

  always_ff @(posedge clk) begin
    lane3_valid <= frame.lane_valid[LANES-1];
    lane3_addr  <= frame.addr[LANES-1];
  end

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      {addr_known[c], chip_addr[c]} =
          chip_address(c, pair_phase, frame.lane_valid, frame.addr, lane3_valid, lane3_addr);
      addr_diff[c] = $signed(ADDR_DIFF_W'(chip_addr[c])) - $signed(ADDR_DIFF_W'(ref_addr));
      if (addr_diff[c] < 0) begin
        addr_diff[c] = addr_diff[c] + $signed(ADDR_DIFF_W'(sym_samples));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      has_addr[c]    <= addr_known[c];
      half_offset[c] <= CHIP_ADDR_W'(addr_diff[c] >>> 1);
    end
    sym_a <= frame.sym_count;
  end

  // CLASSIFICATION
  chip_class_t [CHIP_LANES-1:0] class_a;
  chip_class_t [CHIP_LANES-1:0] class_b;
  chip_class_t [CHIP_LANES-1:0] class_c;
  sym_cnt_t                     sym_b;
  sym_cnt_t                     sym_c;

  // Bounds of the classes, from the static configuration
  logic        [ CHIP_ADDR_W:0] before_from;  // first u of the span ahead of the path
  logic        [ CHIP_ADDR_W:0] early_from;  // first u of the early span
  logic        [ CHIP_ADDR_W:0] last_chip;  // L delta - 1
  logic        [SPAN_IDX_W-1:0] ahead_base;  // slot of u = 0 seen from the next path

  always_ff @(posedge clk) begin
    before_from <= sym_chips - (CHIP_ADDR_W + 1)'(rake_before);
    early_from  <= sym_chips - (CHIP_ADDR_W + 1)'(early_span);
    last_chip   <= sym_chips - 1'b1;
    ahead_base  <= SPAN_IDX_W'(SPAN_CENTRE) - SPAN_IDX_W'(sym_chips);
  end

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      logic [CHIP_ADDR_W:0] u;
      logic late_side;
      logic early_side;
      u = (CHIP_ADDR_W + 1)'(half_offset[c]);
      late_side = u <= (CHIP_ADDR_W + 1)'(rake_after);
      early_side = u >= before_from;
      class_a[c].has = has_addr[c];
      class_a[c].in_span = has_addr[c] && (late_side || early_side);
      class_a[c].at_end = u == (CHIP_ADDR_W + 1)'(rake_after);
      class_a[c].slot = SPAN_IDX_W'(u) + (late_side ? SPAN_IDX_W'(SPAN_CENTRE) : ahead_base);
      class_a[c].early = has_addr[c] && u != '0 && u >= early_from;
      class_a[c].early_slot = SPAN_IDX_W'(last_chip - u);
      class_a[c].ref_chip = has_addr[c] && u == '0;
      class_a[c].near_ref = has_addr[c] && (u <= (CHIP_ADDR_W + 1)'(1) || u == last_chip);
      class_a[c].near_index = (u == '0) ? 2'd1 : (u == (CHIP_ADDR_W + 1)'(1)) ? 2'd2 : 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    class_b <= class_a;
    sym_b   <= sym_a;
    class_c <= class_b;
    sym_c   <= sym_b;
  end

  // CHANNEL ESTIMATE
  // Every chip lane and the update sweep read their own copy, and all copies
  // take the same row writes. A row flag stands in for the clear at detection.
  logic                                            estimate_write;
  logic    [          ROW_W-1:0]                   estimate_write_row;
  weight_t [   UPDATE_LANES-1:0]                   estimate_write_data;
  logic    [           ROWS-1:0]                   row_set;
  logic    [ESTIMATE_COPIES-1:0]                   estimate_read;
  logic    [ESTIMATE_COPIES-1:0][       ROW_W-1:0] estimate_read_row;
  logic    [ESTIMATE_COPIES-1:0]                   estimate_read_set;
  weight_t [ESTIMATE_COPIES-1:0][UPDATE_LANES-1:0] estimate_read_data;

  for (genvar k = 0; k < ESTIMATE_COPIES; k++) begin : g_estimate
    eu_ram_1r1w #(
        .DEPTH(ESTIMATE_DEPTH),
        .WIDTH(ESTIMATE_ROW_W)
    ) u_ram (
        .clk         (clk),
        .write_enable(estimate_write),
        .write_addr  (ESTIMATE_ADDR_W'(estimate_write_row)),
        .write_data  (estimate_write_data),
        .write_mask  ('1),
        .read_enable (estimate_read[k]),
        .read_addr   (ESTIMATE_ADDR_W'(estimate_read_row[k])),
        .read_data   (estimate_read_data[k])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      row_set <= '0;
    end else if (estimate_write) begin
      row_set[estimate_write_row] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < ESTIMATE_COPIES; k++) begin
      if (estimate_read[k]) begin
        estimate_read_set[k] <= row_set[estimate_read_row[k]];
      end
    end
  end

  // WEIGHT SELECTION
  logic    [CHIP_LANES-1:0] weight_odd;
  weight_t [CHIP_LANES-1:0] weight_sel;

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      estimate_read[c]     = class_b[c].in_span;
      estimate_read_row[c] = class_b[c].slot[SPAN_IDX_W-1:LANE_IDX_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      weight_odd[c] <= class_b[c].slot[0];
    end
  end

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      weight_sel[c] = estimate_read_set[c] ? estimate_read_data[c][weight_odd[c]] : '0;
    end
  end

  // WINDOWS
  logic                  armed;
  logic                  open;
  logic [  WINDOW_W-1:0] window;
  logic [CHIP_LANES-1:0] capture;
  logic                  close;
  logic                  armed_next;
  logic                  open_next;

  always_comb begin
    armed_next = armed;
    open_next  = open;
    capture    = '0;
    close      = 1'b0;
    if (chip_ok) begin
      for (int c = 0; c < CHIP_LANES; c++) begin
        if (class_c[c].has) begin
          if (!armed_next) begin
            armed_next = !class_c[c].in_span;
          end else if (class_c[c].in_span) begin
            // Disarm on ra, so that a slip repeating ra cannot open a one-chip window.
            capture[c] = 1'b1;
            open_next  = !class_c[c].at_end;
            armed_next = !class_c[c].at_end;
            close      = close || class_c[c].at_end;
          end else if (open_next) begin
            open_next = 1'b0;
            close     = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      armed  <= 1'b0;
      open   <= 1'b0;
      window <= '0;
    end else begin
      armed <= armed_next;
      open  <= open_next;
      if (close && window != '1) begin
        window <= window + 1'b1;
      end
    end
  end

  // KEPT OUTPUTS
  // Each chip lane writes its own store. Per offset, one flag marks an output
  // kept since detection and another names the lane that wrote it last.
  logic  [SPAN_SLOTS-1:0]                   kept_set;
  logic  [SPAN_SLOTS-1:0]                   kept_lane;
  logic  [CHIP_LANES-1:0][  KEPT_ROW_W-1:0] kept_write_mask;
  corr_t [CHIP_LANES-1:0][UPDATE_LANES-1:0] kept_read_data;
  logic                                     row_go;
  logic  [     ROW_W-1:0]                   row;

  for (genvar c = 0; c < CHIP_LANES; c++) begin : g_kept
    always_comb begin
      for (int b = 0; b < UPDATE_LANES; b++) begin
        kept_write_mask[c][b*$bits(corr_t)+:$bits(corr_t)] = {
            $bits(corr_t) {class_c[c].slot[LANE_IDX_W-1:0] == LANE_IDX_W'(b)}};
      end
    end

    eu_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(KEPT_ROW_W)
    ) u_ram (
        .clk         (clk),
        .write_enable(capture[c]),
        .write_addr  (class_c[c].slot[SPAN_IDX_W-1:LANE_IDX_W]),
        .write_data  ({UPDATE_LANES{y[c]}}),
        .write_mask  (kept_write_mask[c]),
        .read_enable (row_go),
        .read_addr   (row),
        .read_data   (kept_read_data[c])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      kept_set <= '0;
    end else begin
      for (int c = 0; c < CHIP_LANES; c++) begin
        if (capture[c]) begin
          kept_set[class_c[c].slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (capture[c]) begin
        kept_lane[class_c[c].slot] <= 1'(c);
      end
    end
  end

  // EARLY CLASSES
  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      early_hit[c]  = class_c[c].early;
      early_slot[c] = class_c[c].early_slot;
      ref_hit[c]    = class_c[c].ref_chip;
      near_hit[c]   = class_c[c].near_ref;
      near_index[c] = class_c[c].near_index;
    end
  end

  // PRODUCTS
  // The chips are weighed with the integer part of the estimate, floor(H / 16).
  // A square sums only the partial products on and above the diagonal. It
  // works on m = |w| - 1 for a negative rail, the ones' complement of w, and
  // adds 2m + 1 to complete the square.
  function automatic logic [POWER_PRODUCT_W-1:0] power_of(rake_weight_t w);
    logic [POWER_PRODUCT_W-1:0] sum;
    logic [  RAKE_WEIGHT_W-1:0] rail[2];
    rail[0] = w.i;
    rail[1] = w.q;
    sum = '0;
    for (int k = 0; k < 2; k++) begin
      logic negative;
      logic [RAKE_WEIGHT_W-2:0] m;
      negative = rail[k][RAKE_WEIGHT_W-1];
      m = rail[k][RAKE_WEIGHT_W-2:0] ^ {(RAKE_WEIGHT_W - 1) {negative}};
      sum = sum + (POWER_PRODUCT_W'({m, 1'b1}) & {POWER_PRODUCT_W{negative}});
      for (int a = 0; a < RAKE_WEIGHT_W - 1; a++) begin
        sum = sum + (POWER_PRODUCT_W'(m[a]) << (2 * a));
        for (int b = a + 1; b < RAKE_WEIGHT_W - 1; b++) begin
          sum = sum + (POWER_PRODUCT_W'(m[a] & m[b]) << (a + b + 1));
        end
      end
    end
    return sum;
  endfunction

  rake_weight_t [CHIP_LANES-1:0] rake_weight;

  always_comb begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      rake_weight[c].i = weight_sel[c].i[WEIGHT_W-2:WEIGHT_FRAC_W];
      rake_weight[c].q = weight_sel[c].q[WEIGHT_W-2:WEIGHT_FRAC_W];
    end
  end

  logic signed [ PRODUCT_W-1:0] prod_re   [CHIP_LANES];
  logic signed [ PRODUCT_W-1:0] prod_im   [CHIP_LANES];
  logic        [CHIP_LANES-1:0] capture_d;
  logic                         close_d;
  logic        [  WINDOW_W-1:0] window_d;
  sym_cnt_t                     sym_d;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CHIP_LANES; c++) begin
      prod_re[c] <= PRODUCT_W'(y[c].i) * PRODUCT_W'(rake_weight[c].i)
          + PRODUCT_W'(y[c].q) * PRODUCT_W'(rake_weight[c].q);
      prod_im[c] <= PRODUCT_W'(y[c].q) * PRODUCT_W'(rake_weight[c].i)
          - PRODUCT_W'(y[c].i) * PRODUCT_W'(rake_weight[c].q);
    end
    window_d <= window;
    sym_d    <= sym_c;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      capture_d <= '0;
      close_d   <= 1'b0;
    end else begin
      capture_d <= capture;
      close_d   <= close;
    end
  end

  assign cfo_close  = close_d;
  assign cfo_window = window_d;

  // LANE SUMS
  logic signed [LANESUM_W-1:0] re_sum;
  logic signed [LANESUM_W-1:0] im_sum;
  logic signed [LANESUM_W-1:0] lane_re;
  logic signed [LANESUM_W-1:0] lane_im;
  logic                        close_e;
  logic        [ WINDOW_W-1:0] window_e;
  sym_cnt_t                    sym_e;

  always_comb begin
    re_sum = '0;
    im_sum = '0;
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (capture_d[c]) begin
        re_sum = re_sum + LANESUM_W'(prod_re[c]);
        im_sum = im_sum + LANESUM_W'(prod_im[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_re  <= re_sum;
    lane_im  <= im_sum;
    window_e <= window_d;
    sym_e    <= sym_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      close_e <= 1'b0;
    end else begin
      close_e <= close_d;
    end
  end

  // WINDOW SUMS
  localparam logic signed [SOFT_SUM_W-1:0] SOFT_HIGH = 2 ** (SOFT_W - 1) - 1;
  localparam logic signed [SOFT_SUM_W-1:0] SOFT_LOW = -(2 ** (SOFT_W - 1));

  function automatic soft_t saturate_soft(logic signed [SOFT_SUM_W-1:0] value);
    if (value > SOFT_HIGH) begin
      return soft_t'(SOFT_HIGH);
    end else if (value < SOFT_LOW) begin
      return soft_t'(SOFT_LOW);
    end
    return soft_t'(value);
  endfunction

  soft_t                        span_amplitude;  // power of the weights in use
  logic signed [SOFT_SUM_W-1:0] sum_re;
  logic signed [SOFT_SUM_W-1:0] sum_im;
  logic signed [SOFT_SUM_W-1:0] total_re;
  logic signed [SOFT_SUM_W-1:0] total_im;
  logic        [  WINDOW_W-1:0] soft_window;

  assign total_re = sum_re + SOFT_SUM_W'(lane_re);
  assign total_im = sum_im + SOFT_SUM_W'(lane_im);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      sum_re     <= '0;
      sum_im     <= '0;
      soft_valid <= 1'b0;
      soft_sym   <= '0;
      soft_re    <= '0;
      soft_im    <= '0;
      amplitude  <= '0;
    end else begin
      soft_valid <= close_e;
      if (close_e) begin
        sum_re    <= '0;
        sum_im    <= '0;
        soft_sym  <= sym_e;
        soft_re   <= saturate_soft(total_re);
        soft_im   <= saturate_soft(total_im);
        amplitude <= span_amplitude;
      end else begin
        sum_re <= total_re;
        sum_im <= total_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_e) begin
      soft_window <= window_e;
    end
  end

  // DECISION
  logic  [UPDATE_COUNT_W-1:0] updates;
  logic                       update_go;
  logic                       update_neg;
  logic  [               2:0] update_gear;
  logic                       update_on;
  logic                       sweep_start;
  soft_t                      dead_zone;

  // The estimate freezes when the preamble CIR starts to accumulate, so that
  // later soft values share one reference that does not follow the carrier
  // phase. It first takes FREEZE_UPDATES updates, which bring it to its full
  // averaging. Without the loop the estimate must keep following the carrier
  // phase, so it never freezes then.
  localparam int unsigned FREEZE_UPDATES = 4;

  logic freeze;

  assign freeze = freeze_enable && soft_sym > SYM_CNT_W'(settle_syms) &&
      updates >= UPDATE_COUNT_W'(FREEZE_UPDATES);
  assign update_on = soft_window >= WINDOW_W'(cfo_pairs) + first_window + WINDOW_W'(HOLD_WINDOWS) && !freeze;
  assign sweep_start = soft_valid && update_on;
  assign dead_zone = amplitude >>> 2;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      frozen <= 1'b0;
    end else if (soft_valid && freeze) begin
      frozen <= 1'b1;
    end
  end

  // The decision holds for the whole sweep and changes only at the next soft value.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      updates     <= '0;
      update_go   <= 1'b0;
      update_neg  <= 1'b0;
      update_gear <= '0;
    end else if (sweep_start) begin
      update_go <= 1'b0;
      update_gear <= (updates >= UPDATE_COUNT_W'(WEIGHT_GEAR_MAX)) ? 3'(WEIGHT_GEAR_MAX)
                                                                  : 3'(updates);
      if (updates == '0 || soft_re > dead_zone) begin
        update_go  <= 1'b1;
        update_neg <= 1'b0;
      end else if (soft_re < -dead_zone) begin
        update_go  <= 1'b1;
        update_neg <= 1'b1;
      end
      if ((updates == '0 || soft_re > dead_zone || soft_re < -dead_zone) && updates != '1) begin
        updates <= updates + 1'b1;
      end
    end
  end

  // UPDATE SWEEP
  // Rows of UPDATE_LANES offsets go through the lanes in offset order from -rb,
  // one row a cycle, so the next window always finds its weights updated.
  logic             reading;
  logic [ROW_W-1:0] next_row;
  logic [ROW_W-1:0] first_row;  // row of -rb
  logic [ROW_W-1:0] last_row;  // row of ra

  assign first_row = ROW_W'((SPAN_IDX_W'(SPAN_CENTRE) - SPAN_IDX_W'(rake_before)) >> LANE_IDX_W);
  assign last_row  = ROW_W'((SPAN_IDX_W'(SPAN_CENTRE) + SPAN_IDX_W'(rake_after)) >> LANE_IDX_W);
  assign row_go    = sweep_start || reading;
  assign row       = sweep_start ? first_row : next_row;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      reading  <= 1'b0;
      next_row <= '0;
    end else if (row_go) begin
      reading  <= row != last_row;
      next_row <= row + 1'b1;
    end
  end

  // LANE READ
  weight_t [UPDATE_LANES-1:0] lane_weight;
  corr_t   [UPDATE_LANES-1:0] lane_kept;
  logic    [UPDATE_LANES-1:0] lane_kept_set;
  logic    [UPDATE_LANES-1:0] lane_kept_lane;
  logic    [       ROW_W-1:0] write_row;
  logic                       write_go;

  assign estimate_read[SWEEP_COPY]     = row_go;
  assign estimate_read_row[SWEEP_COPY] = row;

  always_ff @(posedge clk) begin
    for (int b = 0; b < UPDATE_LANES; b++) begin
      lane_kept_set[b]  <= kept_set[{row, LANE_IDX_W'(b)}];
      lane_kept_lane[b] <= kept_lane[{row, LANE_IDX_W'(b)}];
    end
    write_row <= row;
  end

  always_comb begin
    for (int b = 0; b < UPDATE_LANES; b++) begin
      lane_weight[b] = estimate_read_set[SWEEP_COPY] ? estimate_read_data[SWEEP_COPY][b] : '0;
      lane_kept[b]   = lane_kept_set[b] ? kept_read_data[lane_kept_lane[b]][b] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      write_go <= 1'b0;
    end else begin
      write_go <= row_go;
    end
  end

  // LANE UPDATE
  weight_t [UPDATE_LANES-1:0] lane_next;

  always_comb begin
    for (int b = 0; b < UPDATE_LANES; b++) begin
      logic signed [WEIGHT_DIFF_W-1:0] target_i;
      logic signed [WEIGHT_DIFF_W-1:0] target_q;
      logic signed [WEIGHT_DIFF_W-1:0] step_i;
      logic signed [WEIGHT_DIFF_W-1:0] step_q;
      // A negative decision inverts the target and adds one with the weight
      // difference, so no separate negation sits in the path.
      target_i = (WEIGHT_DIFF_W'(lane_kept[b].i) <<< WEIGHT_FRAC_W) ^ {WEIGHT_DIFF_W{update_neg}};
      target_q = (WEIGHT_DIFF_W'(lane_kept[b].q) <<< WEIGHT_FRAC_W) ^ {WEIGHT_DIFF_W{update_neg}};
      step_i = (target_i + $signed(WEIGHT_DIFF_W'(update_neg)) -
                WEIGHT_DIFF_W'(lane_weight[b].i)) >>> update_gear;
      step_q = (target_q + $signed(WEIGHT_DIFF_W'(update_neg)) -
                WEIGHT_DIFF_W'(lane_weight[b].q)) >>> update_gear;
      lane_next[b].i = WEIGHT_W'(WEIGHT_DIFF_W'(lane_weight[b].i) + step_i);
      lane_next[b].q = WEIGHT_W'(WEIGHT_DIFF_W'(lane_weight[b].q) + step_q);
    end
  end

  // SPAN POWER
  // The amplitude is the power of the weights over the whole span, summed as
  // the sweep writes them, so a slip that repeats or passes over an offset
  // changes the soft value of its window but not its amplitude.
  logic [SPAN_IDX_W:0] span_first;  // slot of -rb
  logic [SPAN_IDX_W:0] span_last;  // slot of ra
  rake_weight_t [UPDATE_LANES-1:0] power_weight;
  logic [UPDATE_LANES-1:0] power_in_span;
  logic power_go;
  logic power_last;
  logic [POWER_PRODUCT_W:0] row_power;
  logic row_power_go;
  logic row_power_last;
  logic signed [SOFT_SUM_W-1:0] power_sum;

  assign span_first = (SPAN_IDX_W + 1)'(SPAN_CENTRE) - (SPAN_IDX_W + 1)'(rake_before);
  assign span_last  = (SPAN_IDX_W + 1)'(SPAN_CENTRE) + (SPAN_IDX_W + 1)'(rake_after);

  always_ff @(posedge clk) begin
    for (int b = 0; b < UPDATE_LANES; b++) begin
      logic [SPAN_IDX_W:0] slot;
      slot = (SPAN_IDX_W + 1)'({write_row, LANE_IDX_W'(b)});
      power_weight[b].i <= lane_next[b].i[WEIGHT_W-2:WEIGHT_FRAC_W];
      power_weight[b].q <= lane_next[b].q[WEIGHT_W-2:WEIGHT_FRAC_W];
      power_in_span[b]  <= slot >= span_first && slot <= span_last;
    end
  end

  always_ff @(posedge clk) begin
    logic [POWER_PRODUCT_W:0] sum;
    sum = '0;
    for (int b = 0; b < UPDATE_LANES; b++) begin
      if (power_in_span[b]) begin
        sum = sum + (POWER_PRODUCT_W + 1)'(power_of(power_weight[b]));
      end
    end
    row_power <= sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      power_go       <= 1'b0;
      power_last     <= 1'b0;
      row_power_go   <= 1'b0;
      row_power_last <= 1'b0;
      power_sum      <= '0;
      span_amplitude <= '0;
    end else begin
      power_go       <= estimate_write;
      power_last     <= estimate_write && write_row == last_row;
      row_power_go   <= power_go;
      row_power_last <= power_last;
      if (row_power_go) begin
        if (row_power_last) begin
          power_sum      <= '0;
          span_amplitude <= saturate_soft(power_sum + SOFT_SUM_W'(row_power));
        end else begin
          power_sum <= power_sum + SOFT_SUM_W'(row_power);
        end
      end
    end
  end

  // Whole rows are written, also where a row holds an offset just outside the
  // span. No chip reads that weight while the span stands, and a mask there
  // would fan out from the span compare to every copy.
  assign estimate_write      = write_go && update_go;
  assign estimate_write_row  = write_row;
  assign estimate_write_data = lane_next;

endmodule

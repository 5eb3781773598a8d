// Tap stream scan: tail noise, threshold, window peak, sidelobe guard and crossing map.
module eu_fp_scan
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input cir_len_t size,
    input logic cyclic,
    input cir_idx_t tail_start,
    input logic [3:0] tail_log2,
    input logic [1:0] lag_log2,  // tail difference lag, 0 for the plain mean
    input logic copy_cancel,  // take the class mean off every tap, at the same lag
    input cir_idx_t window_start,
    input logic [7:0] thresh_mult,
    input logic side_on,  // STS: add the sidelobe level of the peak to the noise
    input logic [FP_LEVEL_W-1:0] pulses_level,
    input logic [3:0] sidelobe_shift,
    input logic in_valid,
    input cir_idx_t in_idx,
    input tap_t in_tap,
    input logic in_last,
    input logic read_valid,  // neighbourhood taps after the stream
    input tap_t read_tap,
    input logic [FP_SLOT_W-1:0] read_slot,
    input cir_idx_t read_idx,
    output logic read_power_valid,
    output power_t read_power,
    output logic [FP_SLOT_W-1:0] read_power_slot,
    output logic done,
    output power_t noise,
    output logic peak_valid,
    output power_t peak_power,
    output cir_idx_t peak_idx,
    output logic [FP_MAP_TAPS-1:0] crossings,  // window tap index modulo 256
    output logic level_valid,
    output logic [FP_MAP_SEL_W-1:0] level_slot,
    output logic [FP_LEVEL_W-1:0] level,
    output logic [FP_LEVEL_W-1:0] thresh_level
);

  // Window taps wait this many cycles after the noise adder, so the threshold
  // already holds the last tail tap when the first window tap is compared.
  localparam int unsigned THRESH_DELAY = 7;
  localparam int unsigned CMP_W = POWER_W + 1;
  localparam int unsigned CMP_LO_W = CMP_W / 2;
  localparam int unsigned OFFSET_W = CIR_LEN_W + 1;

  // A crossing is dropped when one of the next three window taps is more than
  // 2^sidelobe_shift stronger, or the fourth more than 2^(sidelobe_shift + 4).
  // The 1.5-chip sidelobe always lies three taps before its path top. The
  // fourth tap only has to catch the 2.5-chip sidelobe, 35 dB down, and the
  // plain ratio there would drop a genuine path two chips ahead of a stronger
  // one.
  localparam int unsigned GUARD_TAPS = 4;
  localparam int unsigned FAR_SHIFT = 4;
  localparam int unsigned RUNS = 3;  // index runs a stream may have
  localparam int unsigned PARKED_RUNS = RUNS - 1;
  localparam int unsigned RUN_W = $clog2(RUNS + 1);
  localparam int unsigned FILL_W = $clog2(GUARD_TAPS + 1);
  localparam int unsigned PARKED_TAPS = PARKED_RUNS * GUARD_TAPS;
  localparam int unsigned DRAIN_TAPS = GUARD_TAPS + 1 + PARKED_TAPS;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_TAPS + 1);
  localparam int unsigned DIST_W = CIR_LEN_W + 1;
  localparam int unsigned HALF_W = POWER_W / 2;
  localparam int unsigned SHIFT_MAX = 15;
  localparam int unsigned WIDE_W = POWER_W + SHIFT_MAX;
  localparam logic signed [DIST_W-1:0] GUARD_SPAN = DIST_W'(GUARD_TAPS);

  typedef struct packed {
    cir_idx_t idx;
    logic     tail;
    logic     lower;   // lower tail half, the reference of the tail difference
    logic     window;
    logic     last;
  } tag_t;

  typedef struct packed {
    logic   valid;
    tag_t   tag;
    power_t power;
  } delayed_t;

  typedef struct packed {
    logic   big;    // power << shift reached 2^57
    power_t value;
  } scaled_t;

  // A window tap that crossed and may still be dropped
  typedef struct packed {
    logic     cand;
    logic     veto;
    cir_idx_t idx;
    scaled_t  scaled;
  } pending_t;

  // One of the first taps of a run, kept to guard taps that arrive later
  typedef struct packed {
    logic     window;
    cir_idx_t idx;
    power_t   power;
  } head_t;

  typedef struct packed {
    logic hi_gt;
    logic hi_eq;
    logic lo_gt;
  } order_t;

  function automatic order_t split_compare(power_t a, power_t b);
    order_t o;
    o.hi_gt = a[POWER_W-1:HALF_W] > b[POWER_W-1:HALF_W];
    o.hi_eq = a[POWER_W-1:HALF_W] == b[POWER_W-1:HALF_W];
    o.lo_gt = a[HALF_W-1:0] > b[HALF_W-1:0];
    return o;
  endfunction

  function automatic logic [FP_LEVEL_W-1:0] level_of(logic [CMP_W-1:0] value);
    logic [FP_LEVEL_W-1:0] position;
    position = '0;
    for (int b = 0; b < CMP_W; b++) if (value[b]) position = FP_LEVEL_W'(b);
    return position;
  endfunction

  function automatic logic greater(order_t o);
    return o.hi_gt | (o.hi_eq & o.lo_gt);
  endfunction

  // True when tap `later` lies 1 to GUARD_TAPS taps after tap `earlier`,
  // counted modulo N when `wrap` is set.
  function automatic logic follows(cir_idx_t earlier, cir_idx_t later, logic wrap,
                                   logic signed [DIST_W-1:0] limit);
    logic signed [DIST_W-1:0] distance;
    distance = DIST_W'(later) - DIST_W'(earlier);
    return (distance >= 1 && distance <= GUARD_SPAN) || (wrap && distance <= limit);
  endfunction

  // True when tap `later` lies exactly GUARD_TAPS taps after tap `earlier`
  function automatic logic last_guard(cir_idx_t earlier, cir_idx_t later, logic wrap,
                                      logic signed [DIST_W-1:0] limit);
    logic signed [DIST_W-1:0] separation;
    separation = DIST_W'(later) - DIST_W'(earlier);
    return separation == GUARD_SPAN || (wrap && separation == limit);
  endfunction

  // The scaled power of the earlier tap against the last guard tap
  function automatic scaled_t far_of(scaled_t scaled);
    scaled_t far;
    far.big   = scaled.big | (|scaled.value[POWER_W-1:POWER_W-FAR_SHIFT]);
    far.value = scaled.value << FAR_SHIFT;
    return far;
  endfunction

  function automatic scaled_t pick(logic far, scaled_t scaled);
    return far ? far_of(scaled) : scaled;
  endfunction

  // CLASSIFICATION
  localparam int unsigned CLASS_W = 3;

  logic signed [OFFSET_W-1:0] tail_offset;
  logic        [OFFSET_W-1:0] tail_distance;
  logic        [ CLASS_W-1:0] class_mask;
  logic        [ CLASS_W-1:0] in_class;
  logic        [ CLASS_W-1:0] read_class;
  logic                       upper_half;
  tag_t                       in_tag;

  assign tail_offset   = OFFSET_W'(in_idx) - OFFSET_W'(tail_start);
  assign tail_distance = tail_offset < 0 ? tail_offset + OFFSET_W'(size) : tail_offset;
  assign upper_half    = tail_distance[tail_log2-1'b1];
  assign class_mask    = copy_cancel ? CLASS_W'((1 << lag_log2) - 1) : '0;
  assign in_class      = in_idx[CLASS_W-1:0] & class_mask;
  assign read_class    = read_idx[CLASS_W-1:0] & class_mask;

  logic [CIR_IDX_W-CLASS_W-1:0] unused_read_idx;  // the whole address serves the checker

  assign unused_read_idx = read_idx[CIR_IDX_W-1:CLASS_W];

  always_comb begin
    in_tag.idx    = in_idx;
    in_tag.tail   = (tail_distance >> tail_log2) == '0;
    in_tag.lower  = in_tag.tail && lag_log2 != '0 && !upper_half;
    in_tag.window = !in_tag.tail && in_idx >= window_start;
    in_tag.last   = in_last;
  end

  // COPY CLASS MEANS
  // Taps wait two cycles for the class sums of the last tail tap to settle,
  // then every tap outside the tail loses the mean of its class. Reads join at
  // the mean select, after the stream has passed.
  typedef struct packed {
    logic read;
    tag_t tap;
  } power_tag_t;

  logic                     early_valid;
  tap_t                     early_tap;
  tag_t                     early_tag;
  logic       [CLASS_W-1:0] early_class;
  logic                     early_correct;
  logic       [CLASS_W-1:0] select_class;
  logic                     late_valid;
  tap_t                     late_tap;
  power_tag_t               late_tag;
  logic                     late_correct;
  tap_t                     class_mean;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_valid <= 1'b0;
      late_valid  <= 1'b0;
    end else begin
      early_valid <= in_valid;
      late_valid  <= early_valid || read_valid;
    end
  end

  always_ff @(posedge clk) begin
    early_tap     <= in_tap;
    early_tag     <= in_tag;
    early_class   <= in_class;
    early_correct <= copy_cancel && !in_tag.tail;
  end

  assign select_class = early_valid ? early_class : read_class;

  always_ff @(posedge clk) begin
    if (early_valid) begin
      late_tap      <= early_tap;
      late_tag.read <= 1'b0;
      late_tag.tap  <= early_tag;
      late_correct  <= early_correct;
    end else begin
      late_tap         <= read_tap;
      late_tag.read    <= 1'b1;
      late_tag.tap     <= '0;
      late_tag.tap.idx <= CIR_IDX_W'(read_slot);
      late_correct     <= copy_cancel;
    end
  end

  eu_fp_copy #(
      .CLASS_W(CLASS_W)
  ) u_copy (
      .clk         (clk),
      .clear       (clear),
      .tail_log2   (tail_log2),
      .lag_log2    (lag_log2),
      .add_valid   (in_valid && in_tag.tail && copy_cancel),
      .add_class   (in_class),
      .add_tap     (in_tap),
      .select_class(select_class),
      .mean        (class_mean)
  );

  // TAIL DIFFERENCE AND COPY REMOVAL
  // The tail arrives first and in index order, so the tap LAG taps back in the
  // stream is the tap LAG indices back. Code copies repeat every 2 delta taps
  // when every code sidelobe is equal, so the difference leaves only noise.
  localparam int unsigned LAG_MAX = 8;
  localparam int unsigned DIFF_W = TAP_W + 1;

  typedef logic signed [TAP_W-1:0] part_t;

  // A difference saturates to the 28-bit tap range
  function automatic part_t saturate(logic signed [DIFF_W-1:0] value);
    if (value[DIFF_W-1] != value[DIFF_W-2])
      return {value[DIFF_W-1], {(TAP_W - 1) {!value[DIFF_W-1]}}};
    return part_t'(value);
  endfunction

  tap_t       history        [LAG_MAX];
  tap_t       reference;
  tap_t       difference;
  tap_t       corrected;
  logic       use_difference;
  logic       stream_valid;
  logic       staged_valid;
  tap_t       staged_tap;
  power_tag_t staged_tag;

  assign stream_valid = late_valid && !late_tag.read;

  always_ff @(posedge clk) begin
    if (stream_valid) begin
      history[0] <= late_tap;
      for (int n = 1; n < LAG_MAX; n++) history[n] <= history[n-1];
    end
  end

  always_comb begin
    case (lag_log2)
      2'd1:    reference = history[1];
      2'd2:    reference = history[3];
      default: reference = history[LAG_MAX-1];
    endcase
    difference.i = saturate(DIFF_W'(late_tap.i) - DIFF_W'(reference.i));
    difference.q = saturate(DIFF_W'(late_tap.q) - DIFF_W'(reference.q));
    corrected.i  = saturate(DIFF_W'(late_tap.i) - DIFF_W'(class_mean.i));
    corrected.q  = saturate(DIFF_W'(late_tap.q) - DIFF_W'(class_mean.q));
  end

  assign use_difference = !late_tag.read && lag_log2 != '0 && late_tag.tap.tail &&
      !late_tag.tap.lower;

  always_ff @(posedge clk) begin
    if (!rst_n) staged_valid <= 1'b0;
    else staged_valid <= late_valid;
  end

  always_ff @(posedge clk) begin
    if (use_difference) staged_tap <= difference;
    else if (late_correct) staged_tap <= corrected;
    else staged_tap <= late_tap;
    staged_tag <= late_tag;
  end

  // POWER
  // The neighbourhood reads only start after the stream has left this unit, so
  // they share its squarer.
  logic       power_out_valid;
  logic       power_valid;
  power_t     power;
  power_tag_t power_out_tag;
  tag_t       power_tag;

  eu_fp_power #(
      .TAG_W($bits(power_tag_t))
  ) u_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (staged_valid),
      .in_tap   (staged_tap),
      .in_tag   (staged_tag),
      .out_valid(power_out_valid),
      .out_power(power),
      .out_tag  (power_out_tag)
  );

  assign power_valid      = power_out_valid && !power_out_tag.read;
  assign power_tag        = power_out_tag.tap;
  assign read_power_valid = power_out_valid && power_out_tag.read;
  assign read_power       = power;
  assign read_power_slot  = FP_SLOT_W'(power_out_tag.tap.idx);

  // NOISE AND THRESHOLD
  logic   [POWER_W:0] threshold;
  power_t             copy_bar;

  eu_fp_noise u_noise (
      .clk         (clk),
      .clear       (clear),
      .add_valid   (power_valid && power_tag.tail && !power_tag.lower),
      .add_power   (power),
      .tail_log2   (tail_log2),
      .lag_log2    (lag_log2),
      .copy_cancel (copy_cancel),
      .thresh_mult (thresh_mult),
      .side_on     (side_on),
      .pulses_level(pulses_level),
      .peak_power  (peak_valid ? peak_power : '0),
      .copy_valid  (power_valid && power_tag.lower && copy_cancel),
      .result_noise(noise),
      .threshold   (threshold),
      .copy_bar    (copy_bar)
  );

  // THRESHOLD DELAY
  delayed_t delay_line[THRESH_DELAY];
  delayed_t delayed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < THRESH_DELAY; s++) delay_line[s].valid <= 1'b0;
    end else begin
      delay_line[0].valid <= power_valid;
      for (int s = 1; s < THRESH_DELAY; s++) delay_line[s].valid <= delay_line[s-1].valid;
    end
  end

  always_ff @(posedge clk) begin
    delay_line[0].tag   <= power_tag;
    delay_line[0].power <= power;
    for (int s = 1; s < THRESH_DELAY; s++) begin
      delay_line[s].tag   <= delay_line[s-1].tag;
      delay_line[s].power <= delay_line[s-1].power;
    end
  end

  assign delayed = delay_line[THRESH_DELAY-1];

  // THRESHOLD COMPARE
  logic     [ CMP_W-1:0] compared;
  logic     [WIDE_W-1:0] widened;
  logic                  cmp_valid;
  logic                  cmp_window;
  logic                  cmp_last;
  cir_idx_t              cmp_idx;
  power_t                cmp_power;
  scaled_t               cmp_scaled;
  logic                  cmp_hi_gt;
  logic                  cmp_hi_eq;
  logic                  cmp_lo_ge;
  logic                  cmp_bar_hi_gt;
  logic                  cmp_bar_hi_eq;
  logic                  cmp_bar_lo_ge;
  logic                  cmp_cross;
  logic     [ CMP_W-1:0] bar_wide;

  assign compared = CMP_W'(delayed.power);
  assign bar_wide = CMP_W'(copy_bar);
  assign widened  = WIDE_W'(delayed.power) << sidelobe_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) cmp_valid <= 1'b0;
    else cmp_valid <= delayed.valid;
  end

  always_ff @(posedge clk) begin
    cmp_window       <= delayed.tag.window;
    cmp_last         <= delayed.tag.last;
    cmp_idx          <= delayed.tag.idx;
    cmp_power        <= delayed.power;
    cmp_scaled.big   <= |widened[WIDE_W-1:POWER_W];
    cmp_scaled.value <= widened[POWER_W-1:0];
    cmp_hi_gt        <= compared[CMP_W-1:CMP_LO_W] > threshold[CMP_W-1:CMP_LO_W];
    cmp_hi_eq        <= compared[CMP_W-1:CMP_LO_W] == threshold[CMP_W-1:CMP_LO_W];
    cmp_lo_ge        <= compared[CMP_LO_W-1:0] >= threshold[CMP_LO_W-1:0];
    cmp_bar_hi_gt    <= compared[CMP_W-1:CMP_LO_W] > bar_wide[CMP_W-1:CMP_LO_W];
    cmp_bar_hi_eq    <= compared[CMP_W-1:CMP_LO_W] == bar_wide[CMP_W-1:CMP_LO_W];
    cmp_bar_lo_ge    <= compared[CMP_LO_W-1:0] >= bar_wide[CMP_LO_W-1:0];
  end

  assign cmp_cross = cmp_window && (cmp_hi_gt || (cmp_hi_eq && cmp_lo_ge)) &&
      (cmp_bar_hi_gt || (cmp_bar_hi_eq && cmp_bar_lo_ge));

  // TAP LEVELS
  // The threshold level is taken at the same edge as the compare, so it holds
  // the final threshold by the time the first window tap level leaves.
  always_ff @(posedge clk) begin
    level        <= level_of(compared);
    thresh_level <= level_of(threshold);
  end

  assign level_valid = cmp_valid && cmp_window;
  assign level_slot  = cmp_idx[FP_MAP_SEL_W-1:0];

  // PEAK
  eu_fp_peak u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (delayed.valid && delayed.tag.window),
      .in_power  (delayed.power),
      .in_idx    (delayed.tag.idx),
      .peak_valid(peak_valid),
      .peak_power(peak_power),
      .peak_idx  (peak_idx)
  );

  // GUARD JOB VALUES
  logic                     guard_on;
  logic signed [DIST_W-1:0] wrap_limit;

  assign guard_on   = sidelobe_shift != '0;
  assign wrap_limit = GUARD_SPAN - $signed(DIST_W'(size));

  // RUN TRACKING
  // A tap whose index does not follow the previous one starts a new run. The
  // taps still pending at that point are parked until the stream ends, and the
  // first taps of every run are kept for the taps that precede them by index
  // but arrive later. The last slot of recent holds the tap being written to
  // the map.
  pending_t recent[GUARD_TAPS+1];
  pending_t parked[PARKED_RUNS][GUARD_TAPS];
  head_t heads[RUNS][GUARD_TAPS];

  logic [RUN_W-1:0] runs;
  logic [FILL_W-1:0] head_fill;
  cir_idx_t next_idx;
  logic [DRAIN_W-1:0] drain;
  logic [PARKED_RUNS-1:0] draining;  // parked set retiring into the map
  logic run_break;
  logic new_run;
  pending_t arrival;
  head_t arrival_head;

  assign run_break = cmp_valid && runs != '0 && runs != RUN_W'(RUNS) && cmp_idx != next_idx;
  assign new_run   = cmp_valid && (runs == '0 || run_break);

  always_comb begin
    arrival.cand        = cmp_cross;
    arrival.veto        = 1'b0;
    arrival.idx         = cmp_idx;
    arrival.scaled      = cmp_scaled;
    arrival_head.window = cmp_window;
    arrival_head.idx    = cmp_idx;
    arrival_head.power  = cmp_power;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      runs      <= '0;
      head_fill <= '0;
    end else if (new_run) begin
      runs      <= runs + 1'b1;
      head_fill <= FILL_W'(1);
    end else if (cmp_valid && head_fill != FILL_W'(GUARD_TAPS)) begin
      head_fill <= head_fill + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_valid) next_idx <= CIR_LEN_W'(cmp_idx) == size - 1'b1 ? '0 : cmp_idx + 1'b1;
  end

  // HEAD CAPTURE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int r = 0; r < RUNS; r++) begin
        for (int k = 0; k < GUARD_TAPS; k++) heads[r][k].window <= 1'b0;
      end
    end else if (new_run) begin
      for (int r = 0; r < RUNS; r++) if (runs == RUN_W'(r)) heads[r][0] <= arrival_head;
    end else if (cmp_valid) begin
      for (int r = 0; r < RUNS; r++) begin
        for (int k = 1; k < GUARD_TAPS; k++) begin
          if (runs == RUN_W'(r + 1) && head_fill == FILL_W'(k)) heads[r][k] <= arrival_head;
        end
      end
    end
  end

  // GUARD COMPARE
  // Every arriving window tap is compared with the pending taps before it and
  // with the run heads after it. The 57-bit compares finish a cycle later.
  scaled_t                   recent_bar  [ GUARD_TAPS];
  scaled_t                   parked_bar  [PARKED_RUNS] [GUARD_TAPS];
  scaled_t                   head_bar    [       RUNS] [GUARD_TAPS];
  logic    [ GUARD_TAPS-1:0] recent_ok;
  order_t                    recent_order[ GUARD_TAPS];
  logic    [ GUARD_TAPS-1:0] parked_ok   [PARKED_RUNS];
  order_t                    parked_order[PARKED_RUNS] [GUARD_TAPS];
  logic    [ GUARD_TAPS-1:0] head_ok     [       RUNS];
  order_t                    head_order  [       RUNS] [GUARD_TAPS];
  logic    [PARKED_RUNS-1:0] moved_into;

  logic    [ GUARD_TAPS-1:0] recent_near;
  logic    [ GUARD_TAPS-1:0] parked_near [PARKED_RUNS];
  logic    [ GUARD_TAPS-1:0] head_near   [       RUNS];

  // Slot k lies at least k + 1 taps before or after the arrival, because
  // every index comes once, so the last slot meets it only as the fourth guard
  // tap.
  logic    [ GUARD_TAPS-1:0] recent_far;
  logic    [ GUARD_TAPS-1:0] parked_far  [PARKED_RUNS];
  logic    [ GUARD_TAPS-1:0] head_far    [       RUNS];

  always_comb begin
    for (int k = 0; k < GUARD_TAPS; k++) begin
      recent_near[k] = follows(recent[k].idx, cmp_idx, cyclic, wrap_limit);
      recent_far[k] = k == GUARD_TAPS - 1 || last_guard(recent[k].idx, cmp_idx, cyclic, wrap_limit);
      recent_bar[k] = pick(recent_far[k], recent[k].scaled);
      for (int e = 0; e < PARKED_RUNS; e++) begin
        parked_near[e][k] = follows(parked[e][k].idx, cmp_idx, cyclic, wrap_limit);
        parked_far[e][k] = k == GUARD_TAPS - 1 ||
            last_guard(parked[e][k].idx, cmp_idx, cyclic, wrap_limit);
        parked_bar[e][k] = pick(parked_far[e][k], parked[e][k].scaled);
      end
      for (int r = 0; r < RUNS; r++) begin
        head_near[r][k] = follows(cmp_idx, heads[r][k].idx, cyclic, wrap_limit);
        head_far[r][k] = k == GUARD_TAPS - 1 ||
            last_guard(cmp_idx, heads[r][k].idx, cyclic, wrap_limit);
        head_bar[r][k] = pick(head_far[r][k], cmp_scaled);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < GUARD_TAPS; k++) begin
      recent_ok[k] <= guard_on && cmp_valid && cmp_window && recent[k].cand &&
          !recent_bar[k].big && recent_near[k];
      recent_order[k] <= split_compare(cmp_power, recent_bar[k].value);
    end
    for (int e = 0; e < PARKED_RUNS; e++) begin
      for (int k = 0; k < GUARD_TAPS; k++) begin
        parked_ok[e][k] <= guard_on && cmp_valid && cmp_window && parked[e][k].cand &&
            !parked_bar[e][k].big && parked_near[e][k];
        parked_order[e][k] <= split_compare(cmp_power, parked_bar[e][k].value);
      end
    end
    for (int r = 0; r < RUNS; r++) begin
      for (int k = 0; k < GUARD_TAPS; k++) begin
        head_ok[r][k] <= guard_on && cmp_valid && cmp_cross && heads[r][k].window &&
            !head_bar[r][k].big && head_near[r][k];
        head_order[r][k] <= split_compare(heads[r][k].power, head_bar[r][k].value);
      end
    end
    for (int e = 0; e < PARKED_RUNS; e++) moved_into[e] <= run_break && runs == RUN_W'(e + 1);
  end

  // GUARD HITS
  // The taps compared last cycle have moved since: the recent taps one slot on,
  // or into a parked set if that arrival started a run.
  logic     [GUARD_TAPS-1:0] recent_hit;
  logic     [  GUARD_TAPS:0] slot_hit;
  logic     [GUARD_TAPS-1:0] parked_hit  [ PARKED_RUNS];
  logic                      arrival_hit;
  pending_t                  recent_now  [GUARD_TAPS+1];
  pending_t                  parked_now  [ PARKED_RUNS] [GUARD_TAPS];

  always_comb begin
    arrival_hit = 1'b0;
    for (int r = 0; r < RUNS; r++) begin
      for (int k = 0; k < GUARD_TAPS; k++) begin
        arrival_hit = arrival_hit | (head_ok[r][k] && greater(head_order[r][k]));
      end
    end

    for (int k = 0; k < GUARD_TAPS; k++) recent_hit[k] = recent_ok[k] && greater(recent_order[k]);

    slot_hit[0] = arrival_hit;
    for (int k = 0; k < GUARD_TAPS; k++) slot_hit[k+1] = recent_hit[k] && moved_into == '0;

    for (int j = 0; j <= GUARD_TAPS; j++) begin
      recent_now[j]      = recent[j];
      recent_now[j].veto = recent[j].veto | slot_hit[j];
    end

    for (int e = 0; e < PARKED_RUNS; e++) begin
      for (int k = 0; k < GUARD_TAPS; k++) begin
        parked_hit[e][k] = (parked_ok[e][k] && greater(parked_order[e][k])) ||
            (moved_into[e] && recent_hit[k]);
        parked_now[e][k] = parked[e][k];
        parked_now[e][k].veto = parked[e][k].veto | parked_hit[e][k];
      end
    end
  end

  // PENDING TAPS
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int j = 0; j <= GUARD_TAPS; j++) recent[j].cand <= 1'b0;
      for (int e = 0; e < PARKED_RUNS; e++) begin
        for (int k = 0; k < GUARD_TAPS; k++) parked[e][k].cand <= 1'b0;
      end
    end else if (cmp_valid) begin
      recent[0] <= arrival;
      if (run_break) begin
        for (int j = 1; j <= GUARD_TAPS; j++) recent[j].cand <= 1'b0;
      end else begin
        for (int j = 1; j <= GUARD_TAPS; j++) recent[j] <= recent_now[j-1];
      end
      for (int e = 0; e < PARKED_RUNS; e++) begin
        for (int k = 0; k < GUARD_TAPS; k++) begin
          if (run_break && runs == RUN_W'(e + 1)) parked[e][k] <= recent_now[k];
          else parked[e][k] <= parked_now[e][k];
        end
      end
    end else if (drain != '0) begin
      recent[0].cand <= 1'b0;
      for (int j = 1; j <= GUARD_TAPS; j++) recent[j] <= recent_now[j-1];
      for (int e = 0; e < PARKED_RUNS; e++) begin
        if (draining[e]) begin
          parked[e][0].cand <= 1'b0;
          for (int k = 1; k < GUARD_TAPS; k++) parked[e][k] <= parked_now[e][k-1];
        end else begin
          parked[e] <= parked_now[e];
        end
      end
    end else begin
      for (int j = 0; j < GUARD_TAPS; j++) recent[j] <= recent_now[j];
      recent[GUARD_TAPS].cand <= 1'b0;
      for (int e = 0; e < PARKED_RUNS; e++) parked[e] <= parked_now[e];
    end
  end

  // DRAIN
  // After the last tap the recent taps shift out through the retiring slot, and
  // then each parked set through its end, so the map has a single write port.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) drain <= '0;
    else if (cmp_valid && cmp_last) drain <= DRAIN_W'(DRAIN_TAPS);
    else if (drain != '0) drain <= drain - 1'b1;
  end

  always_comb begin
    for (int e = 0; e < PARKED_RUNS; e++) begin
      draining[e] = drain > DRAIN_W'((PARKED_RUNS - 1 - e) * GUARD_TAPS) &&
          drain <= DRAIN_W'((PARKED_RUNS - e) * GUARD_TAPS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) done <= 1'b0;
    else done <= drain == DRAIN_W'(1);
  end

  // CROSSING MAP
  logic                    retire;
  logic [FP_MAP_SEL_W-1:0] retire_slot;

  always_comb begin
    retire      = recent_now[GUARD_TAPS].cand && !recent_now[GUARD_TAPS].veto;
    retire_slot = recent_now[GUARD_TAPS].idx[FP_MAP_SEL_W-1:0];
    for (int e = 0; e < PARKED_RUNS; e++) begin
      if (draining[e]) begin
        retire      = parked_now[e][GUARD_TAPS-1].cand && !parked_now[e][GUARD_TAPS-1].veto;
        retire_slot = parked_now[e][GUARD_TAPS-1].idx[FP_MAP_SEL_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) crossings <= '0;
    else if (retire) crossings[retire_slot] <= 1'b1;
  end

endmodule

// Non-coherent sums ahead of the reference path, the early first-path estimate and the lock check.
module eu_acq_early
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               start,       // detection, clears the sums
    input logic [EARLY_W-1:0] early_span,
    input logic [NOISE_W-1:0] mu,

    // CHIP CLASSES, with the correlator output
    input logic [CHIP_LANES-1:0]                          early_hit,
    input logic [CHIP_LANES-1:0][$clog2(EARLY_SLOTS)-1:0] early_slot,  // e - 1
    input logic [CHIP_LANES-1:0]                          ref_hit,
    input logic [CHIP_LANES-1:0]                          near_hit,
    input logic [CHIP_LANES-1:0][                    1:0] near_index,  // offset + 1

    // MAGNITUDES, two cycles later
    input logic                             chip_ok,
    input logic [CHIP_LANES-1:0][MAG_W-1:0] mag,

    input  logic                   close,        // soft value out this cycle
    input  logic                   tracking,
    output logic                   early_valid,
    output logic [CHIP_ADDR_W-1:0] early_chips,
    output logic                   lost
);

  localparam int unsigned SLOT_W = $clog2(EARLY_SLOTS);
  localparam int unsigned GROUP_SLOTS = 4;  // slots compared per cycle
  localparam int unsigned GROUPS = EARLY_SLOTS / GROUP_SLOTS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned ROW_SLOTS = 2;
  localparam int unsigned BANKS = GROUP_SLOTS / ROW_SLOTS;
  localparam int unsigned SCAN_DEPTH = 64;  // register file shape, rows 16 to 63 unused
  localparam int unsigned SCAN_ADDR_W = $clog2(SCAN_DEPTH);
  localparam int unsigned SCAN_ROW_W = ROW_SLOTS * EARLY_SUM_W;
  localparam int unsigned RAISED_W = EARLY_SUM_W + 2;
  localparam int unsigned UNITS_W = LEVEL_W - NOISE_FRAC_W;  // ceil(T / 16)
  localparam int unsigned SHARES = CHIP_LANES;
  localparam logic [EARLY_SUM_W-1:0] SUM_MAX = '1;
  localparam logic [FLOOR_W-1:0] FLOOR_MAX = '1;

  function automatic logic [EARLY_SUM_W-1:0] saturate_sum(logic [RAISED_W-1:0] value);
    return (value > RAISED_W'(SUM_MAX)) ? SUM_MAX : EARLY_SUM_W'(value);
  endfunction

  // A sum passes when 16 G >= T, that is G >= ceil(T / 16), so the scan works
  // in sum units. The saturated total of two shares passes exactly when the
  // plain total does and ceil(T / 16) is within the sum range, so the scan
  // never forms the saturated total.
  function automatic logic crosses(logic [EARLY_SUM_W-1:0] share_0, logic [EARLY_SUM_W-1:0] share_1,
                                   logic signed [UNITS_W-1:0] threshold);
    logic signed [UNITS_W:0] margin;
    margin = $signed((UNITS_W + 1)'(share_0)) + $signed((UNITS_W + 1)'(share_1)) -
        (UNITS_W + 1)'(threshold);
    return margin >= 0;
  endfunction

  // ALIGN CLASSES WITH MAGNITUDES
  logic [CHIP_LANES-1:0]             early_a;
  logic [CHIP_LANES-1:0][SLOT_W-1:0] slot_ahead;
  logic [CHIP_LANES-1:0]             ref_a;
  logic [CHIP_LANES-1:0]             early_b;
  logic [CHIP_LANES-1:0][SLOT_W-1:0] slot;  // e - 1
  logic [CHIP_LANES-1:0]             ref_b;
  logic [CHIP_LANES-1:0]             near_a;
  logic [CHIP_LANES-1:0][       1:0] index_a;
  logic [CHIP_LANES-1:0]             near_b;
  logic [CHIP_LANES-1:0][       1:0] index_b;

  always_ff @(posedge clk) begin
    early_a    <= early_hit;
    slot_ahead <= early_slot;
    ref_a      <= ref_hit;
    near_a     <= near_hit;
    index_a    <= near_index;
    early_b    <= early_a;
    ref_b      <= ref_a;
    near_b     <= near_a;
    index_b    <= index_a;
    slot       <= slot_ahead;
  end

  // REFERENCE SUM
  logic [EARLY_SUM_W-1:0] ref_sum;
  logic [   RAISED_W-1:0] ref_next;

  always_comb begin
    ref_next = RAISED_W'(ref_sum);
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (chip_ok && ref_b[c]) begin
        ref_next = ref_next + RAISED_W'(mag[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      ref_sum <= '0;
    end else begin
      ref_sum <= saturate_sum(ref_next);
    end
  end

  // LOCK SUMS
  // Offsets -1 and +1 beside the reference sum, and the total over the early
  // span. A detection on noise leaves all three near sums at the level of the
  // early span, while a tracked path keeps one of them well above it.
  localparam int unsigned LOCK_WINDOWS = 9;  // checked at the close of window 8
  localparam int unsigned NEAR_WEIGHT = 8;
  localparam int unsigned EARLY_WEIGHT = 13;
  localparam int unsigned LOCK_SPAN_MIN = 8;  // offset -1 is a small share of the span
  localparam int unsigned COUNT_W = $clog2(LOCK_WINDOWS + 1);
  localparam int unsigned SPAN_PRODUCT_W = EARLY_SUM_W + EARLY_W;
  localparam int unsigned LOCK_SCALED_W = SPAN_PRODUCT_W + 3;

  logic [EARLY_SUM_W-1:0] minus_sum;
  logic [EARLY_SUM_W-1:0] plus_sum;
  logic [EARLY_SUM_W-1:0] total_sum;
  logic [   RAISED_W-1:0] minus_next;
  logic [   RAISED_W-1:0] plus_next;
  logic [   RAISED_W-1:0] total_next;

  always_comb begin
    minus_next = RAISED_W'(minus_sum);
    plus_next  = RAISED_W'(plus_sum);
    total_next = RAISED_W'(total_sum);
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (chip_ok && near_b[c] && index_b[c] == 2'd0) begin
        minus_next = minus_next + RAISED_W'(mag[c]);
      end
      if (chip_ok && near_b[c] && index_b[c] == 2'd2) begin
        plus_next = plus_next + RAISED_W'(mag[c]);
      end
      if (chip_ok && early_b[c]) begin
        total_next = total_next + RAISED_W'(mag[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      minus_sum <= '0;
      plus_sum  <= '0;
      total_sum <= '0;
    end else begin
      minus_sum <= saturate_sum(minus_next);
      plus_sum  <= saturate_sum(plus_next);
      total_sum <= saturate_sum(total_next);
    end
  end

  // LOCK CHECK
  // Three stages from the close of window 8: the largest near sum, the two
  // weighted sides, the compare.
  logic [      COUNT_W-1:0] closes;
  logic                     check_go;
  logic                     scale_go;
  logic [  EARLY_SUM_W-1:0] near_max;
  logic [  EARLY_SUM_W-1:0] check_total;
  logic [LOCK_SCALED_W-1:0] near_scaled;
  logic [LOCK_SCALED_W-1:0] total_scaled;
  logic                     span_checked;

  assign span_checked = early_span >= EARLY_W'(LOCK_SPAN_MIN);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      closes   <= '0;
      check_go <= 1'b0;
      scale_go <= 1'b0;
      lost     <= 1'b0;
    end else begin
      if (close && closes != COUNT_W'(LOCK_WINDOWS)) begin
        closes <= closes + 1'b1;
      end
      check_go <= close && closes == COUNT_W'(LOCK_WINDOWS - 1) && span_checked;
      scale_go <= check_go;
      lost     <= scale_go && tracking && near_scaled <= total_scaled;
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      if (ref_sum >= minus_sum && ref_sum >= plus_sum) begin
        near_max <= ref_sum;
      end else if (minus_sum >= plus_sum) begin
        near_max <= minus_sum;
      end else begin
        near_max <= plus_sum;
      end
      check_total <= total_sum;
    end
    if (check_go) begin
      near_scaled  <= LOCK_SCALED_W'(SPAN_PRODUCT_W'(near_max) * SPAN_PRODUCT_W'(early_span)) * LOCK_SCALED_W'(NEAR_WEIGHT);
      total_scaled <= LOCK_SCALED_W'(check_total) * LOCK_SCALED_W'(EARLY_WEIGHT);
    end
  end

  // SHARES
  // Each chip lane adds its magnitudes to its own share of every sum, so a
  // share store takes one write a cycle and sits in a register file. A sum is
  // the saturated total of its two shares. Each lane reads its own share of
  // its slot one cycle ahead of the magnitude.
  logic [SHARES-1:0][EARLY_SLOTS-1:0] share_set;
  logic [SHARES-1:0]                  share_write;
  logic [SHARES-1:0][EARLY_SUM_W-1:0] share_new;
  logic [SHARES-1:0][EARLY_SUM_W-1:0] share_read;
  logic [SHARES-1:0]                  share_read_set;
  logic [SHARES-1:0]                  share_bypass;
  logic [SHARES-1:0][EARLY_SUM_W-1:0] share_last;
  logic [SHARES-1:0][EARLY_SUM_W-1:0] share_old;

  for (genvar k = 0; k < SHARES; k++) begin : g_share
    eu_ram_1r1w #(
        .DEPTH(EARLY_SLOTS),
        .WIDTH(EARLY_SUM_W)
    ) u_ram (
        .clk         (clk),
        .write_enable(share_write[k]),
        .write_addr  (slot[k]),
        .write_data  (share_new[k]),
        .write_mask  ('1),
        .read_enable (early_a[k]),
        .read_addr   (slot_ahead[k]),
        .read_data   (share_read[k])
    );
  end

  // A read in the cycle of a write to the same slot returns the old share,
  // so the new share is passed on to the next cycle.
  always_ff @(posedge clk) begin
    for (int k = 0; k < SHARES; k++) begin
      share_read_set[k] <= !start && share_set[k][slot_ahead[k]];
      share_bypass[k]   <= !start && share_write[k] && slot[k] == slot_ahead[k];
    end
    share_last <= share_new;
  end

  always_comb begin
    for (int k = 0; k < SHARES; k++) begin
      if (share_bypass[k]) begin
        share_old[k] = share_last[k];
      end else if (share_read_set[k]) begin
        share_old[k] = share_read[k];
      end else begin
        share_old[k] = '0;
      end
      share_write[k] = chip_ok && early_b[k];
      share_new[k]   = saturate_sum(RAISED_W'(share_old[k]) + RAISED_W'(mag[k]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      share_set <= '0;
    end else begin
      for (int k = 0; k < SHARES; k++) begin
        if (share_write[k]) begin
          share_set[k][slot[k]] <= 1'b1;
        end
      end
    end
  end

  // SCAN COPIES
  // The scan reads four slots a cycle, so each share has a second copy in
  // two banks of two slots a row. The copies take the same writes as the lane
  // copies.
  logic [ SHARES-1:0][     BANKS-1:0]                 scan_write;
  logic [ SHARES-1:0][     BANKS-1:0][SCAN_ROW_W-1:0] scan_read_data;
  logic [ SHARES-1:0][SCAN_ROW_W-1:0]                 scan_write_mask;
  logic                                               scan_read;
  logic [GROUP_W-1:0]                                 scan_group;

  always_comb begin
    for (int k = 0; k < SHARES; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        scan_write[k][b] = share_write[k] && slot[k][1] == 1'(b);
      end
      for (int h = 0; h < ROW_SLOTS; h++) begin
        scan_write_mask[k][h*EARLY_SUM_W+:EARLY_SUM_W] = {EARLY_SUM_W{slot[k][0] == 1'(h)}};
      end
    end
  end

  for (genvar k = 0; k < SHARES; k++) begin : g_scan_share
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      eu_ram_1r1w #(
          .DEPTH(SCAN_DEPTH),
          .WIDTH(SCAN_ROW_W)
      ) u_ram (
          .clk         (clk),
          .write_enable(scan_write[k][b]),
          .write_addr  (SCAN_ADDR_W'(slot[k][SLOT_W-1:2])),
          .write_data  ({ROW_SLOTS{share_new[k]}}),
          .write_mask  (scan_write_mask[k]),
          .read_enable (scan_read),
          .read_addr   (SCAN_ADDR_W'(scan_group)),
          .read_data   (scan_read_data[k][b])
      );
    end
  end

  // NOISE FLOOR
  // floor_ahead is the floor one window ahead, so the threshold needs no extra add.
  logic        [FLOOR_W-1:0] floor_ahead;
  logic        [  FLOOR_W:0] floor_step;
  logic                      level_go;
  logic signed [LEVEL_W-1:0] level_gap;
  logic        [FLOOR_W-1:0] level_floor;
  logic signed [UNITS_W-1:0] level;
  logic                      level_in_reach;

  assign floor_step = (FLOOR_W + 1)'(floor_ahead) + (FLOOR_W + 1)'(mu);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_ahead <= '0;
      level_go    <= 1'b0;
    end else if (start) begin
      floor_ahead <= FLOOR_W'(mu);
      level_go    <= 1'b0;
    end else begin
      level_go <= close;
      if (close) begin
        floor_ahead <= floor_step[FLOOR_W] ? FLOOR_MAX : floor_step[FLOOR_W-1:0];
      end
    end
  end

  // THRESHOLD
  always_ff @(posedge clk) begin
    if (close) begin
      level_gap   <= $signed(LEVEL_W'({ref_sum, 4'h0})) - $signed(LEVEL_W'(floor_ahead));
      level_floor <= floor_ahead;
    end
    if (level_go) begin
      level <= UNITS_W'(($signed(LEVEL_W'(level_floor)) + (level_gap >>> 2) +
                         $signed(LEVEL_W'(15))) >>> NOISE_FRAC_W);
    end
  end

  assign level_in_reach = level <= $signed(UNITS_W'(SUM_MAX));

  // SCAN CONTROL
  // A group of four slots is read in one cycle and compared in the next, from
  // slot 0 up to the group that holds slot E - 1. Each group sees the sums as
  // they stand at its own read.
  logic               reading;
  logic               comparing;
  logic [GROUP_W-1:0] group;  // group compared this cycle
  logic [GROUP_W-1:0] final_group;
  logic               last_read;
  logic               last_group;

  assign final_group = (early_span == '0) ? '0 : GROUP_W'((early_span - 1'b1) >> 2);
  assign last_read   = reading && scan_group == final_group;
  assign last_group  = comparing && group == final_group;
  assign scan_read   = reading;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      reading    <= 1'b0;
      comparing  <= 1'b0;
      scan_group <= '0;
      group      <= '0;
    end else begin
      comparing <= reading;
      group     <= scan_group;
      if (level_go) begin
        reading    <= 1'b1;
        scan_group <= '0;
      end else if (reading) begin
        reading    <= !last_read;
        scan_group <= scan_group + 1'b1;
      end
    end
  end

  // GROUP COMPARE
  logic [SHARES-1:0][GROUP_SLOTS-1:0] scan_set;  // flags as they stood at the read
  logic [SHARES-1:0][GROUP_SLOTS-1:0][EARLY_SUM_W-1:0] group_share;
  logic [GROUP_SLOTS-1:0] passes;
  logic group_hit;
  logic [EARLY_W-1:0] group_best;
  logic [EARLY_W-1:0] best;

  always_ff @(posedge clk) begin
    for (int k = 0; k < SHARES; k++) begin
      for (int n = 0; n < GROUP_SLOTS; n++) begin
        scan_set[k][n] <= share_set[k][{scan_group, 2'(n)}];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < SHARES; k++) begin
      for (int n = 0; n < GROUP_SLOTS; n++) begin
        logic [SCAN_ROW_W-1:0] row;
        row = scan_read_data[k][n/ROW_SLOTS];
        group_share[k][n] = scan_set[k][n] ? row[(n%ROW_SLOTS)*EARLY_SUM_W+:EARLY_SUM_W] : '0;
      end
    end
  end

  always_comb begin
    group_hit  = 1'b0;
    group_best = '0;
    for (int k = 0; k < GROUP_SLOTS; k++) begin
      logic [SLOT_W-1:0] s;
      logic sum_pass;
      s = {group, 2'(k)};
      sum_pass = crosses(group_share[0][k], group_share[1][k], level);
      passes[k] = EARLY_W'(s) < early_span && level_in_reach && sum_pass;
      if (passes[k]) begin
        group_hit  = 1'b1;
        group_best = EARLY_W'(s) + 1'b1;
      end
    end
  end

  // EARLIEST CROSSING
  always_ff @(posedge clk) begin
    if (!rst_n || start || level_go) begin
      best <= '0;
    end else if (comparing && group_hit) begin
      best <= group_best;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      early_valid <= 1'b0;
    end else begin
      early_valid <= last_group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_chips <= '0;
    end else if (last_group) begin
      early_chips <= CHIP_ADDR_W'(group_hit ? group_best : best);
    end
  end

endmodule

// Assertions on the acquisition outputs and its window invariants.
module eu_acq_checker
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input acq_state_e                   state,
    input acq_setup_t                   setup,
    input logic                         search,          // as the unit takes it
    input logic                         rise,
    input rx_state_e                    frame_state,
    input logic                         detect,
    input sym_addr_t                    origin_addr,
    input logic                         lost,
    input logic                         soft_valid,
    input sym_cnt_t                     soft_sym,
    input logic                         early_valid,
    input logic       [CHIP_ADDR_W-1:0] early_chips,
    input logic                         coarse_load,
    input logic                         rake_close,
    input logic                         sweep_busy,
    input logic                         scan_start,
    input logic                         scan_busy,
    input logic       [ CHIP_LANES-1:0] rake_capture,
    input weight_t    [ CHIP_LANES-1:0] rake_weight,
    input logic                         estimate_write,
    input logic       [ SPAN_IDX_W-2:0] estimate_row,

    // TRACKING SHIFT
    input logic [  KAPPA_W-1:0] kappa,
    input logic [  KAPPA_W-1:0] kappa_next,      // window shift of the search
    input logic [          2:0] chip_shift,
    input logic [  KAPPA_W-1:0] chip_excess,
    input logic                 shift_tracked,
    input logic [ WINDOW_W-1:0] pair_first,
    input logic [    RUN_W-1:0] run,
    input logic                 noise_update,
    input logic                 noise_negative,
    input logic                 search_eval,
    input logic [SYM_LEN_W-1:0] origin_offset,

    // PAIR PHASE, with the frame timebase
    input logic                  pair_phase,
    input logic                  pair_tracked,
    input logic      [LANES-1:0] lane_valid,
    input sym_addr_t [LANES-1:0] lane_addr,

    // EARLY SUM LANES
    input logic                                           early_start,
    input logic                                           early_ok,
    input logic [CHIP_LANES-1:0]                          early_lane,
    input logic [CHIP_LANES-1:0][$clog2(EARLY_SLOTS)-1:0] early_slot,
    input logic [CHIP_LANES-1:0][              MAG_W-1:0] early_mag,
    input logic [CHIP_LANES-1:0][        EARLY_SUM_W-1:0] early_shares,

    // EARLY SCAN
    input logic [$clog2(EARLY_SLOTS)-3:0]                       scan_group,
    input logic                                                 scan_compare,
    input logic [         CHIP_LANES-1:0][3:0][EARLY_SUM_W-1:0] scan_shares
);

  // A window closed on the last tracked chip gives its soft value up to seven
  // cycles after the last cycle in track and its early estimate up to ten
  // plus one per group of four early offsets.
  localparam int unsigned SOFT_AFTER_TRACK = 7;
  localparam int unsigned EARLY_AFTER_TRACK = 10;

  logic [EARLY_W-1:0] early_groups;

  assign early_groups = (setup.early_span == '0) ? EARLY_W'(1) : EARLY_W'((setup.early_span + 3) >> 2);

  // Cycles since the state was last track, less one, saturating
  logic [4:0] track_age;

  always_ff @(posedge clk) begin
    if (!rst_n || state == ACQ_TRACK) begin
      track_age <= '0;
    end else if (track_age != '1) begin
      track_age <= track_age + 1'b1;
    end
  end

  logic tracked;  // since reset

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
    end else if (state == ACQ_TRACK) begin
      tracked <= 1'b1;
    end
  end

  // Cycles since the last soft value, saturating
  logic     [3:0] soft_gap;
  logic           soft_seen;
  sym_cnt_t       soft_last;
  logic           load_seen;
  logic     [3:0] soft_count;  // since the detection, saturating
  logic           lost_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || detect) begin
      soft_gap   <= '1;
      soft_seen  <= 1'b0;
      soft_last  <= '0;
      load_seen  <= 1'b0;
      soft_count <= '0;
      lost_seen  <= 1'b0;
    end else begin
      if (soft_valid) begin
        soft_gap  <= '0;
        soft_seen <= 1'b1;
        soft_last <= soft_sym;
      end else if (soft_gap != '1) begin
        soft_gap <= soft_gap + 1'b1;
      end
      if (soft_valid && soft_count != '1) begin
        soft_count <= soft_count + 1'b1;
      end
      if (coarse_load) begin
        load_seen <= 1'b1;
      end
      if (lost) begin
        lost_seen <= 1'b1;
      end
    end
  end

  // DETECTION
  a_detect_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) detect |=> !detect);

  a_detect_from_search :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> state == ACQ_TRACK);

  a_origin_in_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> SYM_LEN_W'(origin_addr) < setup.sym_samples);

  a_origin_even :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> !origin_addr[0]);

  // SAMPLE PAIRS
  // A tracked chip of a timebase cycle that has no slip, after one that had
  // none, starts on an even frame address. Slips show as an invalid lane or
  // an address step of two.
  function automatic sym_addr_t addr_after(sym_addr_t addr);
    return (SYM_LEN_W'(addr) + 1'b1 == setup.sym_samples) ? '0 : addr + 1'b1;
  endfunction

  logic      lane3_valid_q;
  sym_addr_t lane3_addr_q;
  logic      steady;
  logic      steady_q;

  always_comb begin
    steady = lane3_valid_q && (&lane_valid) && lane_addr[0] == addr_after(lane3_addr_q);
    for (int l = 1; l < LANES; l++) begin
      steady = steady && lane_addr[l] == addr_after(lane_addr[l-1]);
    end
  end

  always_ff @(posedge clk) begin
    lane3_valid_q <= lane_valid[LANES-1];
    lane3_addr_q  <= lane_addr[LANES-1];
    steady_q      <= steady;
  end

  a_pair_phase_untracked :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(pair_tracked) |-> !pair_phase);

  a_chip_on_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_tracked && steady && steady_q |->
      !(pair_phase ? lane3_addr_q[0] : lane_addr[0][0]) &&
      !(pair_phase ? lane_addr[1][0] : lane_addr[2][0]));

  // LOCK CHECK
  // One pulse at most per detection, in track, three cycles after the soft
  // value of window 8.
  a_lost_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> state == ACQ_TRACK && !detect);

  a_lost_once :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> !lost_seen);

  a_lost_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> $past(
      soft_valid, 3
  ) && soft_count == 4'd9);

  a_lost_needs_span :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> setup.early_span >= EARLY_W'(8));

  // TRACKING AND SETUP
  // The lock ends with the frame, so tracking must end there too, and the
  // setup must stand until the last soft value and early estimate are out.
  a_track_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACQ_TRACK && frame_state == RX_IDLE |=> state != ACQ_TRACK);

  logic setup_due;  // work on a tracked chip may still be in the unit

  assign setup_due = state == ACQ_TRACK ||
      (tracked && 32'(track_age) < EARLY_AFTER_TRACK + EARLY_SLOTS / 4);

  a_setup_held :
  assert property (@(posedge clk) disable iff (!rst_n) !search && setup_due |=> $stable(setup));

  // TRACKING SHIFT
  logic [3:0] shift_expected;
  logic       rise_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_d <= '0;
    end else begin
      rise_d <= rise;
    end
  end

  assign shift_expected = (4'(setup.chip_shift) + 4'(kappa) > 4'(SHIFT_MAX)) ? 4'(SHIFT_MAX) :
      4'(setup.chip_shift) + 4'(kappa);

  a_kappa_stable :
  assert property (@(posedge clk) disable iff (!rst_n) state == ACQ_TRACK |=> $stable(kappa));

  a_shift_from_detect :
  assert property (@(posedge clk) disable iff (!rst_n) detect && !rise |-> ##2 shift_tracked);

  a_shift_to_search :
  assert property (@(posedge clk) disable iff (!rst_n) rise |-> ##2 !shift_tracked);

  a_shift_held :
  assert property (@(posedge clk) disable iff (!rst_n) shift_tracked && !rise_d |=> shift_tracked);

  // Out of tracking the chips take the window shift chosen a cycle earlier.
  logic [KAPPA_W-1:0] kappa_next_d;
  logic [        3:0] window_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kappa_next_d <= '0;
    end else begin
      kappa_next_d <= kappa_next;
    end
  end

  assign window_expected = (4'(setup.chip_shift) + 4'(kappa_next_d) > 4'(SHIFT_MAX)) ?
      4'(SHIFT_MAX) : 4'(setup.chip_shift) + 4'(kappa_next_d);

  a_shift_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shift_tracked |-> 4'(chip_shift) == window_expected);

  a_excess :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACQ_TRACK || (state == ACQ_SEARCH && !shift_tracked)
      |-> 4'(chip_shift) == 4'(setup.chip_shift) + 4'(chip_excess));

  // The window shift rises only within a run and falls only back to zero.
  logic [RUN_W-1:0] run_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_d <= '0;
    end else begin
      run_d <= run;
    end
  end

  a_window_shift_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_d == '0 |-> kappa_next == '0 || kappa_next == kappa_next_d);

  a_window_shift_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      run != '0 && !rise |=> kappa_next >= kappa_next_d);

  a_window_shift_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      kappa_next < kappa_next_d && !rise_d |-> kappa_next == '0 && run_d == '0);

  a_window_shift_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACQ_TRACK && !rise |=> kappa_next == kappa_next_d);

  // The origin offset of every tested window is reduced modulo N.
  a_origin_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_eval |-> origin_offset < SYM_LEN_W'(setup.sym_samples));

  // The noise limit looks at the upper bits only.
  a_noise_step :
  assert property (@(posedge clk) disable iff (!rst_n) noise_update |-> !noise_negative);

  // A pairing from window 0 needs the shift in force at detection to be the
  // tracking shift already.
  a_pair_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect && pair_first == '0 |-> 4'(chip_shift) == shift_expected);

  a_shift_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_tracked && state == ACQ_TRACK |-> 4'(chip_shift) == shift_expected);

  // SOFT VALUES
  a_soft_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_valid |-> state == ACQ_TRACK || 32'(track_age) < SOFT_AFTER_TRACK);

  a_soft_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) soft_valid |-> soft_gap >= 4'd7);

  a_soft_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_valid && soft_seen |-> soft_sym == soft_last + 1'b1);

  // CARRIER OFFSET
  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_load |-> !load_seen);

  // EARLY FIRST PATH
  a_early_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |-> early_chips <= CHIP_ADDR_W'(setup.early_span));

  a_early_with_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |-> state == ACQ_TRACK || 32'(track_age) < EARLY_AFTER_TRACK + 32'(early_groups));

  // WINDOW INVARIANTS
  a_rake_after_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACQ_TRACK |-> 6'(setup.rake_after) <= 6'(1 << setup.delta_log2) + 6'(RAKE_AFTER_SLACK));

  a_rake_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACQ_TRACK |-> 11'(setup.rake_before) + 11'(setup.rake_after) + 11'(RAKE_GAP)
      <= 11'(setup.sym_chips));

  a_early_below_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACQ_TRACK |-> 11'(setup.early_span) < 11'(setup.sym_chips));

  // The rake drops the top bit of every weight.
  for (genvar c = 0; c < CHIP_LANES; c++) begin : g_rake_weight
    a_weight_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        rake_capture[c] |-> rake_weight[c].i[WEIGHT_W-1] == rake_weight[c].i[WEIGHT_W-2]
        && rake_weight[c].q[WEIGHT_W-1] == rake_weight[c].q[WEIGHT_W-2]);
  end

  a_no_double_close :
  assert property (@(posedge clk) disable iff (!rst_n) rake_close |=> !rake_close);

  // SHARED LANES
  a_sweep_done :
  assert property (@(posedge clk) disable iff (!rst_n) soft_valid |-> !sweep_busy);

  a_scan_done :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> !scan_busy);

  // The sweep writes whole rows, so every row it writes must hold an offset
  // of the span.
  localparam int unsigned SLOT_SUM_W = SPAN_IDX_W + 1;

  a_sweep_row_in_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      estimate_write |-> SLOT_SUM_W'({estimate_row, 1'b1}) + SLOT_SUM_W'(setup.rake_before)
      >= SLOT_SUM_W'(SPAN_CENTRE) && SLOT_SUM_W'({estimate_row, 1'b0})
      <= SLOT_SUM_W'(SPAN_CENTRE) + SLOT_SUM_W'(setup.rake_after));

  // EARLY SUMS
  // The sums are kept here the plain way, one per offset, and every lane
  // must find the total of its two shares equal to the sum of its slot.
  localparam logic [EARLY_SUM_W-1:0] SUM_MAX = '1;

  function automatic logic [EARLY_SUM_W-1:0] add_saturated(logic [EARLY_SUM_W-1:0] a,
                                                           logic [EARLY_SUM_W:0] b);
    logic [EARLY_SUM_W+1:0] sum;
    sum = (EARLY_SUM_W + 2)'(a) + (EARLY_SUM_W + 2)'(b);
    return (sum > (EARLY_SUM_W + 2)'(SUM_MAX)) ? SUM_MAX : EARLY_SUM_W'(sum);
  endfunction

  logic [EARLY_SUM_W-1:0] sum_shadow    [EARLY_SLOTS];
  logic                   both_one_slot;

  assign both_one_slot = early_lane[0] && early_lane[1] && early_slot[0] == early_slot[1];

  always_ff @(posedge clk) begin
    if (!rst_n || early_start) begin
      for (int s = 0; s < EARLY_SLOTS; s++) begin
        sum_shadow[s] <= '0;
      end
    end else if (early_ok) begin
      if (both_one_slot) begin
        sum_shadow[early_slot[0]] <= add_saturated(
            sum_shadow[early_slot[0]],
            (EARLY_SUM_W + 1)'(early_mag[0]) + (EARLY_SUM_W + 1)'(early_mag[1])
        );
      end else begin
        for (int c = 0; c < CHIP_LANES; c++) begin
          if (early_lane[c]) begin
            sum_shadow[early_slot[c]] <=
                add_saturated(sum_shadow[early_slot[c]], (EARLY_SUM_W + 1)'(early_mag[c]));
          end
        end
      end
    end
  end

  // Each lane must read its own share as the plain per-lane sum of its slot.
  logic [CHIP_LANES-1:0][EARLY_SUM_W-1:0] share_shadow[EARLY_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n || early_start) begin
      for (int s = 0; s < EARLY_SLOTS; s++) begin
        share_shadow[s] <= '0;
      end
    end else if (early_ok) begin
      for (int c = 0; c < CHIP_LANES; c++) begin
        if (early_lane[c]) begin
          share_shadow[early_slot[c]][c] <=
              add_saturated(share_shadow[early_slot[c]][c], (EARLY_SUM_W + 1)'(early_mag[c]));
        end
      end
    end
  end

  for (genvar c = 0; c < CHIP_LANES; c++) begin : g_early_lane
    a_early_shares :
    assert property (@(posedge clk) disable iff (!rst_n)
        early_ok && early_lane[c] |-> early_shares[c] == share_shadow[early_slot[c]][c]);
  end

  // The comparison must find the totals of its group as the sums stood at
  // the read.
  logic [3:0][EARLY_SUM_W-1:0] scan_shadow;
  logic [$clog2(EARLY_SLOTS)-3:0] scan_group_d;

  always_ff @(posedge clk) begin
    scan_group_d <= scan_group;
    for (int n = 0; n < 4; n++) begin
      scan_shadow[n] <= sum_shadow[{scan_group, 2'(n)}];
    end
  end

  for (genvar n = 0; n < 4; n++) begin : g_scan_slot
    logic [EARLY_SUM_W-1:0] scan_total;
    logic                   scan_used;

    assign scan_total = add_saturated(scan_shares[0][n], (EARLY_SUM_W + 1)'(scan_shares[1][n]));
    assign scan_used  = EARLY_W'({scan_group_d, 2'(n)}) < setup.early_span;

    a_scan_total :
    assert property (@(posedge clk) disable iff (!rst_n)
        scan_compare && scan_used |-> scan_total == scan_shadow[n]);
  end

endmodule

bind eu_acq eu_acq_checker u_acq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (state),
    .setup         (setup),
    .search        (search_on),
    .rise          (rise),
    .frame_state   (frame.state),
    .detect        (acq.detect),
    .origin_addr   (acq.origin_addr),
    .lost          (acq.lost),
    .soft_valid    (acq.soft_valid),
    .soft_sym      (acq.soft_sym),
    .early_valid   (acq.early_valid),
    .early_chips   (acq.early_chips),
    .coarse_load   (front_ctrl.coarse_load),
    .rake_close    (u_rake.close),
    .sweep_busy    (u_rake.reading),
    .scan_start    (u_early.level_go),
    .scan_busy     (u_early.reading || u_early.comparing),
    .rake_capture  (u_rake.capture),
    .rake_weight   (u_rake.weight_sel),
    .estimate_write(u_rake.estimate_write),
    .estimate_row  (u_rake.estimate_write_row),
    .kappa         (kappa),
    .kappa_next    (kappa_next),
    .chip_shift    (chip_shift),
    .chip_excess   (chip_excess),
    .shift_tracked (shift_tracked),
    .pair_first    (pair_first),
    .run           (u_search.run),
    .noise_update  (u_search.noise_update),
    .noise_negative(u_search.noise_new[$bits(u_search.noise_new)-1]),
    .search_eval   (u_search.eval),
    .origin_offset (u_search.origin_offset),
    .pair_phase    (pair_phase_b),
    .pair_tracked  (tag_pipe[2].track),
    .lane_valid    (frame.lane_valid),
    .lane_addr     (frame.addr),
    .early_start   (u_early.start),
    .early_ok      (u_early.chip_ok),
    .early_lane    (u_early.early_b),
    .early_slot    (u_early.slot),
    .early_mag     (u_early.mag),
    .early_shares  (u_early.share_old),
    .scan_group    (u_early.scan_group),
    .scan_compare  (u_early.comparing),
    .scan_shares   (u_early.group_share)
);

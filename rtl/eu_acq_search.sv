// Preamble search: noise estimate, symbol window peaks, confirmation and frame origin.
module eu_acq_search
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic restart,  // rise of search
    input logic active,  // state is search
    input delta_log2_t delta_log2,
    input sym_len_t sym_samples,
    input logic [CHIP_ADDR_W:0] sym_chips,
    input logic [PAIR_W-1:0] last_pair,
    input logic [RUN_W-1:0] confirm_syms,
    input logic [2:0] search_shift,
    input logic take,  // searched stream cycle at the magnitude output
    input logic primed,  // its correlator outputs are not forced to zero
    input logic [PAIR_W-1:0] pair,
    input logic [KAPPA_W-1:0] excess,  // its chips were requantized this much above the search shift
    input logic [CHIP_LANES-1:0][MAG_W-1:0] mag,
    input logic [PAIR_W-1:0] pair_next,  // pair count of the next stream cycle
    input logic [CHIP_LANES-1:0][1:0][LEVELS-1:0] over,  // clamped rails of one stream cycle
    input logic [PAIR_W-1:0] over_pair,  // its pair count
    input logic over_search,  // and whether it is searched
    output logic hit,
    output sym_addr_t origin,
    output logic [NOISE_W-1:0] mu,  // in units of the tracked outputs
    output logic [KAPPA_W-1:0] kappa,
    output logic [KAPPA_W-1:0] kappa_next,  // for the chips of the next window
    output logic pair_late,  // the detecting window or the next was requantized at another shift

    // SHARED MULTIPLIER, one cycle from operand to product
    output logic [NOISE_W-1:0] test_noise,
    input logic [NOISE_W+THRESH_W-1:0] test_product  // thresh_mult times test_noise
);

  localparam int unsigned NOISE_DIFF_W = SCALED_W + 6;
  localparam logic [NOISE_W-1:0] NOISE_MAX = '1;
  localparam int unsigned ORIGIN_W = SYM_LEN_W + 1;
  localparam int unsigned TEST_W = NOISE_W + THRESH_W;

  function automatic logic [3:0] noise_gear(logic [NOISE_COUNT_W-1:0] count);
    logic [NOISE_COUNT_W:0] next;
    logic [3:0] msb;
    next = {1'b0, count} + 1'b1;
    msb  = '0;
    for (int b = 0; b <= NOISE_COUNT_W; b++) begin
      if (next[b]) msb = 4'(b);
    end
    return msb;
  endfunction

  // PAIR STAGE
  logic                            update;
  logic                            noise_update;
  logic                            settled_now;
  logic                            window_start;
  logic                            window_end;
  logic        [        MAG_W-1:0] best_mag;
  logic        [     SCALED_W-1:0] best_scaled;
  logic        [  CHIP_ADDR_W-1:0] best_pos;
  logic        [   SCALED_W+1-1:0] pair_sum;
  logic signed [ NOISE_DIFF_W-1:0] noise_diff;
  logic signed [ NOISE_DIFF_W-1:0] noise_new;
  logic        [              3:0] gear;

  logic        [      NOISE_W-1:0] noise;
  logic        [NOISE_COUNT_W-1:0] noise_count;
  logic        [     SCALED_W-1:0] peak;
  logic        [  CHIP_ADDR_W-1:0] peak_pos;
  logic                            window_done;
  logic                            settled;

  assign update       = active && take;
  assign noise_update = update && primed;
  assign window_start = pair == '0;
  assign window_end   = pair == last_pair;

  always_comb begin
    if (mag[0] >= mag[1]) begin
      best_mag = mag[0];
      best_pos = {pair, 1'b0};
    end else begin
      best_mag = mag[1];
      best_pos = {pair, 1'b1};
    end

    // Magnitudes count in units of the search shift.
    best_scaled = SCALED_W'(best_mag) << excess;
    pair_sum = (SCALED_W + 1)'((MAG_W + 1)'(mag[0]) + (MAG_W + 1)'(mag[1])) << excess;

    // Round the step, because a floored step at gear 8 drags n down to about half the mean.
    gear = noise_gear(noise_count);
    noise_diff = $signed(NOISE_DIFF_W'({pair_sum, 3'b000})) - $signed(NOISE_DIFF_W'(noise));
    if (gear != '0) begin
      noise_diff = noise_diff + $signed(NOISE_DIFF_W'(1) <<< (gear - 1'b1));
    end
    noise_new   = $signed(NOISE_DIFF_W'(noise)) + (noise_diff >>> gear);

    // The estimate has averaged at least one window of N/4 cycles, this one included.
    settled_now = noise_count > last_pair || (noise_count == last_pair && noise_update);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      noise       <= '0;
      noise_count <= '0;
      peak        <= '0;
      peak_pos    <= '0;
      window_done <= 1'b0;
      settled     <= 1'b0;
    end else begin
      window_done <= update && window_end;
      settled     <= settled_now;

      // Zero outputs of the unfilled delay line would drag the estimate down,
      // so only primed cycles update it.
      if (noise_update) begin
        // A strong frame at a raised shift can take the scaled mean past the
        // range of n, which then holds at its top. The new value is never
        // negative, so its upper bits decide.
        noise <= (|noise_new[NOISE_DIFF_W-1:NOISE_W]) ? NOISE_MAX : NOISE_W'(noise_new);
        if (noise_count != '1) begin
          noise_count <= noise_count + 1'b1;
        end
      end

      if (update) begin
        if (window_start || best_scaled > peak) begin
          peak     <= best_scaled;
          peak_pos <= best_pos;
        end
      end
    end
  end

  // CLAMP COUNTS
  localparam int unsigned CYCLE_OVER_W = 3;  // up to four rails a cycle

  logic [ LEVELS-1:0][CYCLE_OVER_W-1:0] cycle_over_next;
  logic [ LEVELS-1:0][CYCLE_OVER_W-1:0] cycle_over;
  logic                                 count_first;
  logic                                 count_last;
  logic [ LEVELS-1:0][      OVER_W-1:0] over_count;
  logic [ LEVELS-1:0][      OVER_W-1:0] over_next;
  logic [ LEVELS-1:0][      OVER_W-1:0] window_over;
  logic                                 window_counted;
  logic [ OVER_W-1:0]                   over_limit;
  logic [KAPPA_W-1:0]                   kappa_rule;  // from the counts of the last window
  logic [KAPPA_W-1:0]                   kappa_window;  // in force for the last window
  logic [KAPPA_W-1:0]                   kappa_counted;
  logic [  RUN_W-1:0]                   run;
  logic                                 run_earlier;  // a run after the test of the window before

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      cycle_over_next[level] = '0;
      for (int c = 0; c < CHIP_LANES; c++) begin
        for (int rail = 0; rail < 2; rail++) begin
          cycle_over_next[level] = cycle_over_next[level] + CYCLE_OVER_W'(over[c][rail][level]);
        end
      end
      over_next[level] = (count_first ? '0 : over_count[level]) + OVER_W'(cycle_over[level]);
    end
  end

  assign over_limit = OVER_W'(sym_samples >> OVER_FRACTION_LOG2) + OVER_W'(1);

  always_ff @(posedge clk) begin
    cycle_over <= cycle_over_next;
    over_count <= over_next;
    if (count_last) begin
      window_over <= over_next;
    end
  end

  always_comb begin
    if (window_over[0] <= over_limit) begin
      kappa_counted = KAPPA_W'(0);
    end else if (window_over[1] <= over_limit) begin
      kappa_counted = KAPPA_W'(1);
    end else if (window_over[2] <= over_limit) begin
      kappa_counted = KAPPA_W'(2);
    end else begin
      kappa_counted = KAPPA_W'(3);
    end
  end

  // The next window takes its shift five cycles after the stream cycle of
  // the last chip, before the test of the last window. The shift rises only
  // within a run, so that noise and a few clamped rails without a candidate
  // never move it. It falls only when neither of the two windows tested
  // before had passed, because the window after a change sums chips of both
  // shifts and can fail where the run goes on.
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      count_first    <= 1'b0;
      count_last     <= 1'b0;
      window_counted <= 1'b0;
      kappa_rule     <= '0;
      kappa_window   <= '0;
      kappa_next     <= '0;
      run_earlier    <= 1'b0;
    end else begin
      count_first    <= over_pair == '0;
      count_last     <= over_pair == last_pair && over_search;
      window_counted <= count_last;
      if (window_counted) begin
        kappa_rule   <= kappa_counted;
        kappa_window <= kappa_next;
        run_earlier  <= run != '0;
        if (run != '0) begin
          if (kappa_counted > kappa_next) begin
            kappa_next <= kappa_counted;
          end
        end else if (!run_earlier) begin
          kappa_next <= '0;
        end
      end
    end
  end

  // THRESHOLD TEST
  logic                   eval;
  logic                   pass;
  logic [CHIP_ADDR_W-1:0] eval_pos;
  logic [  SYM_LEN_W-1:0] origin_offset;  // 2p + 2 delta + D0 mod N
  logic [    NOISE_W-1:0] eval_noise;
  logic [    SYM_LEN_W:0] offset_raw;

  always_comb begin
    offset_raw = (SYM_LEN_W + 1)'({peak_pos, 1'b0}) + (SYM_LEN_W + 1)'(2 << delta_log2)
        + (SYM_LEN_W + 1)'(D0_SAMPLES);
    if (offset_raw >= (SYM_LEN_W + 1)'(sym_samples)) begin
      offset_raw = offset_raw - (SYM_LEN_W + 1)'(sym_samples);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      eval <= 1'b0;
    end else begin
      eval <= window_done && active;
    end
  end

  // The multiplier of the carrier offset forms thresh_mult times the noise
  // estimate, which it does not need during the search.
  logic [SCALED_W-1:0] eval_peak;
  logic                eval_settled;

  assign test_noise = noise;
  assign pass       = eval_settled && TEST_W'({eval_peak, 8'h00}) > test_product;

  always_ff @(posedge clk) begin
    eval_peak     <= peak;
    eval_settled  <= settled;
    eval_pos      <= peak_pos;
    origin_offset <= SYM_LEN_W'(offset_raw);
    eval_noise    <= noise;
  end

  // CONFIRMATION
  logic        [CHIP_ADDR_W-1:0] last_pos;
  logic        [      RUN_W-1:0] run_next;
  logic                          near;
  logic        [CHIP_ADDR_W-1:0] pos_diff;
  logic signed [   ORIGIN_W-1:0] origin_raw;

  always_comb begin
    pos_diff = (eval_pos >= last_pos) ? eval_pos - last_pos : last_pos - eval_pos;
    near = pos_diff <= CHIP_ADDR_W'(1) || (CHIP_ADDR_W + 1)'(pos_diff) == sym_chips - 1'b1;
    if (!pass) begin
      run_next = '0;
    end else if (run != '0 && near) begin
      run_next = (run == '1) ? run : run + 1'b1;
    end else begin
      run_next = RUN_W'(1);
    end

    origin_raw = ORIGIN_W'({pair_next, 2'b00}) - ORIGIN_W'(origin_offset);
    if (origin_raw < 0) begin
      origin_raw = origin_raw + ORIGIN_W'(sym_samples);
    end
  end

  assign hit    = eval && active && run_next >= confirm_syms;
  assign origin = SYM_ADDR_W'(origin_raw);

  // The tracked outputs are about 2^kappa smaller, so the kept noise
  // estimate is scaled down with them.
  logic [NOISE_W:0] mu_round;

  assign mu_round = (NOISE_W + 1)'(eval_noise) +
      ((kappa_rule == '0) ? '0 : (NOISE_W + 1)'(1) << (kappa_rule - 1'b1));

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      run      <= '0;
      last_pos <= '0;
      mu       <= '0;
    end else if (eval && active) begin
      run <= run_next;
      if (pass) begin
        last_pos <= eval_pos;
      end
      if (hit) begin
        mu <= NOISE_W'(mu_round >> kappa_rule);
      end
    end
  end

  // The pairing can start from the first tracked window only when the
  // detecting window, the one after it and tracking all use the search shift
  // itself.
  function automatic logic [3:0] shift_at(logic [2:0] base, logic [KAPPA_W-1:0] raise);
    logic [3:0] sum;
    sum = 4'(base) + 4'(raise);
    return (sum > 4'(SHIFT_MAX)) ? 4'(SHIFT_MAX) : sum;
  endfunction

  logic [3:0] shift_tracking;
  logic [3:0] shift_window;
  logic [3:0] shift_after;

  assign shift_tracking = shift_at(search_shift, kappa_rule);
  assign shift_window   = shift_at(search_shift, kappa_window);
  assign shift_after    = shift_at(search_shift, kappa_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kappa     <= '0;
      pair_late <= 1'b0;
    end else if (hit) begin
      kappa <= kappa_rule;
      pair_late <= kappa_rule != '0 || shift_tracking != shift_window ||
          shift_tracking != shift_after;
    end
  end

endmodule

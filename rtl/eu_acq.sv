// Preamble acquisition with frame origin, coarse carrier offset, rake soft values, early first path and lock check.
module eu_acq
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          eu_frame_if.snk      frame,
          eu_acq_if.acq        acq,
          eu_front_ctrl_if.acq front_ctrl,
          eu_csr_if.acq        csr,
          eu_acq_corr_if.acq   corr
);

  localparam int unsigned CORR_STAGES = 5;  // stream cycle to correlator output
  localparam int unsigned TAG_STAGES = CORR_STAGES + 2;  // stream cycle to magnitude output
  localparam int unsigned SETUP_W = CHIP_ADDR_W + 2;
  localparam int unsigned DRAIN_CYCLES = 48;  // last tracked chip to its last estimate write
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // SETUP
  acq_setup_t                    setup;
  logic        [    SETUP_W-1:0] delta;
  logic        [    SETUP_W-1:0] sym_chips;
  logic        [    SETUP_W-1:0] after_limit;
  logic        [    SETUP_W-1:0] rake_after;
  logic signed [      SETUP_W:0] before_limit;
  logic        [    SETUP_W-1:0] rake_before;
  logic        [    SETUP_W-1:0] guard;
  logic signed [      SETUP_W:0] early_room;
  logic        [    EARLY_W-1:0] early_span;
  logic        [CFO_PAIRS_W-1:0] cfo_pairs;
  logic        [ PRE_SYMS_W-1:0] cfo_limit;
  logic                          setup_load;

  always_comb begin
    delta       = SETUP_W'(1) << csr.frame_cfg.delta_log2;
    sym_chips   = SETUP_W'(csr.frame_cfg.sym_samples >> 1);
    after_limit = delta + SETUP_W'(RAKE_AFTER_SLACK);
    rake_after  = SETUP_W'(csr.acq_cfg.rake_after);
    if (rake_after > after_limit) begin
      rake_after = after_limit;
    end

    before_limit = $signed({1'b0, sym_chips}) - $signed({1'b0, rake_after}) -
        $signed((SETUP_W + 1)'(RAKE_GAP));
    rake_before = SETUP_W'(csr.acq_cfg.rake_before);
    if (before_limit < 0) begin
      rake_before = '0;
    end else if ($signed({1'b0, rake_before}) > before_limit) begin
      rake_before = SETUP_W'(before_limit);
    end

    guard = (csr.acq_cfg.fp_guard == '0) ? SETUP_W'(1) : SETUP_W'(csr.acq_cfg.fp_guard);
    early_room = $signed({1'b0, sym_chips}) - $signed({1'b0, guard});
    if (early_room < 0) begin
      early_span = '0;
    end else if (early_room > $signed((SETUP_W + 1)'(EARLY_SLOTS))) begin
      early_span = EARLY_W'(EARLY_SLOTS);
    end else begin
      early_span = EARLY_W'(early_room);
    end

    // The first estimated soft value must come within the preamble.
    cfo_limit = (csr.frame_cfg.pre_syms > PRE_SYMS_W'(CFO_PRE_SLACK)) ?
        csr.frame_cfg.pre_syms - PRE_SYMS_W'(CFO_PRE_SLACK) : PRE_SYMS_W'(1);
    cfo_pairs = (csr.acq_cfg.cfo_pairs == '0) ? CFO_PAIRS_W'(1) : csr.acq_cfg.cfo_pairs;
    if (PRE_SYMS_W'(cfo_pairs) > cfo_limit) begin
      cfo_pairs = CFO_PAIRS_W'(cfo_limit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup <= '0;
    end else if (setup_load) begin
      setup.code_len <= csr.frame_cfg.code_len;
      setup.delta_log2 <= csr.frame_cfg.delta_log2;
      setup.sym_samples <= csr.frame_cfg.sym_samples;
      setup.sym_chips <= (CHIP_ADDR_W + 1)'(sym_chips);
      setup.last_pair <= PAIR_W'((csr.frame_cfg.sym_samples >> 2) - 1'b1);
      setup.ref_addr     <= SYM_ADDR_W'(csr.frame_cfg.sym_samples - SYM_LEN_W'(D0_SAMPLES)
                                        - SYM_LEN_W'(2 * delta));
      setup.chip_shift <= csr.acq_cfg.chip_shift;
      setup.thresh_mult <= csr.acq_cfg.thresh_mult;
      setup.confirm_syms <= (csr.acq_cfg.confirm_syms == '0) ? RUN_W'(1) : csr.acq_cfg.confirm_syms;
      setup.cfo_pairs <= cfo_pairs;
      setup.rake_before <= RAKE_W'(rake_before);
      setup.rake_after <= RAKE_W'(rake_after);
      setup.early_span <= early_span;
      setup.settle_syms <= csr.pcir_cfg.settle_syms;
    end
  end

  // STATE
  acq_state_e               state;
  logic                     search_on;  // search as the unit takes it
  logic                     search_q;
  logic                     rise;
  logic                     hit;
  sym_addr_t                origin;
  logic                     track_on;
  logic       [DRAIN_W-1:0] drain_left;
  logic                     settled;  // no tracked chip left in the unit

  // The register block can release the lock as soon as the frame ends, while
  // windows closed by the last tracked chips are still in the rake and the
  // early scan. The setup is held through tracking and a drain after it, and
  // a search that rises in the drain is taken once the drain is over, so that
  // a configuration written in between never reaches the tracked work.
  assign search_on = acq.search && (state != ACQ_IDLE || settled);
  assign rise = search_on && !search_q;

  // The chips of the cycle that shows the frame ended are not tracked, the
  // same as those of a rise cycle.
  assign track_on = state == ACQ_TRACK && !rise && frame.state != RX_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= ACQ_IDLE;
      search_q        <= 1'b0;
      acq.detect      <= 1'b0;
      acq.origin_addr <= '0;
    end else begin
      search_q   <= search_on;
      acq.detect <= 1'b0;
      if (rise) begin
        state <= ACQ_SEARCH;
      end else if (state == ACQ_SEARCH) begin
        if (!search_on) begin
          state <= ACQ_IDLE;
        end else if (hit) begin
          state           <= ACQ_TRACK;
          acq.detect      <= 1'b1;
          acq.origin_addr <= origin;
        end
      end else if (state == ACQ_TRACK && frame.state == RX_IDLE) begin
        state <= ACQ_IDLE;
      end
    end
  end

  // DRAIN
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_left <= '0;
      settled    <= 1'b1;
    end else begin
      settled <= state != ACQ_TRACK && drain_left == '0;
      if (state == ACQ_TRACK) begin
        drain_left <= DRAIN_W'(DRAIN_CYCLES);
      end else if (drain_left != '0) begin
        drain_left <= drain_left - 1'b1;
      end
    end
  end

  assign setup_load = search_on || (state == ACQ_IDLE && drain_left == '0);

  // PAIR COUNT AND DELAY LINE FILL
  logic [PAIR_W-1:0] pair;
  logic [PAIR_W-1:0] pair_now;
  logic [PAIR_W-1:0] pair_next;
  logic [FILL_W-1:0] fill;
  logic              primed;

  assign pair_now = rise ? '0 : pair;
  assign pair_next = (pair_now == setup.last_pair) ? '0 : pair_now + 1'b1;
  assign primed = fill == FILL_W'(FILL_CYCLES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair <= '0;
      fill <= '0;
    end else begin
      pair <= pair_next;
      if (!primed) begin
        fill <= fill + 1'b1;
      end
    end
  end

  // TAGS
  chip_tag_t tag_in;
  logic [KAPPA_W-1:0] chip_excess;  // shift of this stream cycle above the search shift
  chip_tag_t tag_pipe[1:TAG_STAGES];

  always_comb begin
    tag_in.primed = primed;
    tag_in.search = search_on && (state == ACQ_SEARCH || rise);
    tag_in.track  = track_on;
    tag_in.pair   = pair_now;
    tag_in.excess = chip_excess;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= TAG_STAGES; k++) begin
        tag_pipe[k] <= '0;
      end
    end else begin
      tag_pipe[1] <= tag_in;
      for (int k = 2; k <= TAG_STAGES; k++) begin
        tag_pipe[k] <= tag_pipe[k-1];
      end

      // A rise drops the searched cycles in flight but not the tracked ones.
      // Chips seen before the rise still close their window, and the soft
      // value and early estimate leave after the rise at their usual latency.
      if (rise) begin
        for (int k = 2; k <= TAG_STAGES; k++) begin
          tag_pipe[k].search <= 1'b0;
        end
      end
    end
  end

  // CORRELATOR
  // The code is registered here, so that its path from the register block
  // ends in this unit, and it is held with the setup.
  always_ff @(posedge clk) begin
    if (setup_load) begin
      corr.code <= csr.code;
    end
  end

  assign corr.code_len     = setup.code_len;
  assign corr.delta_log2   = setup.delta_log2;
  assign corr.search_shift = setup.chip_shift;
  assign corr.out_enable   = tag_pipe[CORR_STAGES-1].primed;

  // COMMON OUTPUT
  // The correlator has no reset port, so the window restart also clears its
  // window sums through reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr.window_restart <= 1'b1;
    end else begin
      corr.window_restart <= rise;
    end
  end

  assign corr.common_enable = tag_pipe[CORR_STAGES-1].track;

  // CHIP SHIFT
  // The shift reaches the requantizer from a flop of its own. During the
  // search it follows the window shift of the search, it takes the tracking
  // shift two cycles after the detection and gives it up two cycles after
  // the next rise.
  logic [KAPPA_W-1:0] kappa;
  logic [KAPPA_W-1:0] kappa_next;
  logic               pair_late;
  logic [        2:0] chip_shift;
  logic [        2:0] search_shift_next;
  logic [        3:0] window_shift;
  logic [        3:0] track_shift;
  logic               detect_q;
  logic               rise_q;
  logic               shift_tracked;  // chips of this stream cycle use the tracking shift

  always_comb begin
    search_shift_next = setup_load ? csr.acq_cfg.chip_shift : setup.chip_shift;
    window_shift = 4'(search_shift_next) + 4'(kappa_next);
    if (window_shift > 4'(SHIFT_MAX)) begin
      window_shift = 4'(SHIFT_MAX);
    end
    track_shift = 4'(setup.chip_shift) + 4'(kappa);
    if (track_shift > 4'(SHIFT_MAX)) begin
      track_shift = 4'(SHIFT_MAX);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_q      <= 1'b0;
      rise_q        <= 1'b0;
      shift_tracked <= 1'b0;
      chip_shift    <= '0;
      chip_excess   <= '0;
    end else begin
      detect_q      <= acq.detect;
      rise_q        <= rise;
      shift_tracked <= (detect_q || shift_tracked) && !rise_q;
      if (rise_q || !(detect_q || shift_tracked)) begin
        chip_shift  <= 3'(window_shift);
        chip_excess <= KAPPA_W'(window_shift - 4'(search_shift_next));
      end else if (detect_q) begin
        chip_shift  <= 3'(track_shift);
        chip_excess <= KAPPA_W'(track_shift - 4'(setup.chip_shift));
      end
    end
  end

  assign corr.chip_shift = chip_shift;

  // PAIR PHASE
  // The correlator holds the phase and gives it back one cycle after its
  // stream cycle.
  logic pair_track;
  logic pair_detect;
  logic pair_phase_b;  // with the timebase of the same stream cycle

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_track   <= 1'b0;
      pair_detect  <= 1'b0;
      pair_phase_b <= 1'b0;
    end else begin
      pair_track   <= track_on;
      pair_detect  <= acq.detect;
      pair_phase_b <= corr.pair_phase;
    end
  end

  assign corr.pair_track  = pair_track;
  assign corr.pair_detect = pair_detect;
  assign acq.pair_phase   = pair_phase_b;

  // When the detecting window was requantized at another shift, the outputs
  // of windows 0 and 1 can sum chips of both shifts, so the pairing and the
  // estimate start two windows later.
  logic [WINDOW_W-1:0] pair_first;

  assign pair_first = pair_late ? WINDOW_W'(CFO_FIRST_WINDOW) : '0;

  // MAGNITUDES
  logic [CHIP_LANES-1:0][MAG_W-1:0] mag;

  eu_acq_mag u_mag (
      .clk(clk),
      .y  (corr.y),
      .mag(mag)
  );

  // SEARCH
  logic [         NOISE_W-1:0] mu;
  logic [         NOISE_W-1:0] test_noise;
  logic [NOISE_W+THRESH_W-1:0] test_product;

  eu_acq_search u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (rise),
      .active      (state == ACQ_SEARCH && search_on),
      .delta_log2  (setup.delta_log2),
      .sym_samples (setup.sym_samples),
      .sym_chips   (setup.sym_chips),
      .last_pair   (setup.last_pair),
      .confirm_syms(setup.confirm_syms),
      .search_shift(setup.chip_shift),
      .take        (tag_pipe[TAG_STAGES].search),
      .primed      (tag_pipe[TAG_STAGES].primed),
      .pair        (tag_pipe[TAG_STAGES].pair),
      .excess      (tag_pipe[TAG_STAGES].excess),
      .mag         (mag),
      .pair_next   (pair_next),
      .over        (corr.over),
      .over_pair   (tag_pipe[1].pair),
      .over_search (tag_pipe[1].search),
      .hit         (hit),
      .origin      (origin),
      .mu          (mu),
      .kappa       (kappa),
      .kappa_next  (kappa_next),
      .pair_late   (pair_late),
      .test_noise  (test_noise),
      .test_product(test_product)
  );

  // RAKE
  logic                                  cfo_close;
  logic [  WINDOW_W-1:0]                 cfo_window;
  logic [CHIP_LANES-1:0]                 early_hit;
  logic [CHIP_LANES-1:0][SPAN_IDX_W-1:0] early_slot;
  logic [CHIP_LANES-1:0]                 ref_hit;
  logic [CHIP_LANES-1:0]                 near_hit;
  logic [CHIP_LANES-1:0][           1:0] near_index;

  eu_acq_rake u_rake (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (acq.detect),
      .sym_samples  (setup.sym_samples),
      .sym_chips    (setup.sym_chips),
      .ref_addr     (setup.ref_addr),
      .rake_before  (setup.rake_before),
      .rake_after   (setup.rake_after),
      .early_span   (setup.early_span),
      .cfo_pairs    (setup.cfo_pairs),
      .first_window (pair_first),
      .settle_syms  (setup.settle_syms),
      .freeze_enable(acq.estimate_freeze),
      .frame        (frame),
      .pair_phase   (pair_phase_b),
      .chip_ok      (tag_pipe[CORR_STAGES].track),
      .y            (corr.y),
      .soft_valid   (acq.soft_valid),
      .soft_sym     (acq.soft_sym),
      .soft_re      (acq.soft_re),
      .soft_im      (acq.soft_im),
      .amplitude    (acq.amplitude),
      .frozen       (acq.frozen),
      .cfo_close    (cfo_close),
      .cfo_window   (cfo_window),
      .near_hit     (near_hit),
      .near_index   (near_index),
      .early_hit    (early_hit),
      .early_slot   (early_slot),
      .ref_hit      (ref_hit)
  );

  // COARSE CARRIER OFFSET
  eu_acq_cfo u_cfo (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (acq.detect),
      .active        (track_on),
      .code_len      (setup.code_len),
      .delta_log2    (setup.delta_log2),
      .cfo_pairs     (setup.cfo_pairs),
      .first_window  (pair_first),
      .base_clear    (frame.state == RX_IDLE),
      .chip_ok       (tag_pipe[CORR_STAGES].track),
      .near_hit      (near_hit),
      .near_index    (near_index),
      .y             (corr.y),
      .close         (cfo_close),
      .window        (cfo_window),
      .coarse_load   (front_ctrl.coarse_load),
      .coarse_freq   (front_ctrl.coarse_freq),
      .search_take   (state == ACQ_SEARCH),
      .search_mult   (setup.thresh_mult),
      .search_noise  (test_noise),
      .search_product(test_product)
  );

  assign csr.coarse_freq = front_ctrl.coarse_freq;

  // EARLY FIRST PATH
  eu_acq_early u_early (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (acq.detect),
      .early_span (setup.early_span),
      .mu         (mu),
      .early_hit  (early_hit),
      .early_slot (early_slot),
      .ref_hit    (ref_hit),
      .near_hit   (near_hit),
      .near_index (near_index),
      .chip_ok    (tag_pipe[TAG_STAGES].track),
      .mag        (mag),
      .close      (acq.soft_valid),
      .tracking   (track_on),
      .early_valid(acq.early_valid),
      .early_chips(acq.early_chips),
      .lost       (acq.lost)
  );

  assign csr.early_chips = acq.early_chips;

  // OUTPUTS FOR THE SFD SEARCH
  always_ff @(posedge clk) begin
    acq.corr_y <= corr.y;
  end

  assign acq.noise = mu;

endmodule

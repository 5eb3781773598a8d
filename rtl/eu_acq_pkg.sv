// Widths, limits and types local to acquisition.
package eu_acq_pkg;
  import eu_pkg::*;

  // CHIPS AND CORRELATOR
  localparam int unsigned CHIP_MAX = 7;  // symmetric requantization range
  localparam int unsigned CHIP_RAIL_SUM_W = SAMPLE_W + 2;
  localparam int unsigned DELAY_CHIPS = SYM_CHIPS_MAX;
  localparam int unsigned CORR_TAPS = CODE_LEN_MAX;
  localparam int unsigned ABS_W = CORR_W - 1;
  localparam int unsigned MAG_W = 11;  // max + min/2 <= 1,344
  localparam int unsigned FILL_CYCLES = DELAY_CHIPS / CHIP_LANES;
  localparam int unsigned FILL_W = 9;
  localparam int unsigned LEVELS = 3;  // clamp counts at shifts s, s + 1 and s + 2
  localparam int unsigned SHIFT_MAX = 7;

  // SEARCH
  localparam int unsigned PAIR_W = 8;  // chip pairs per symbol, N/4 up to 256
  localparam int unsigned NOISE_FRAC_W = 4;
  localparam int unsigned NOISE_W = MAG_W + NOISE_FRAC_W;
  localparam int unsigned NOISE_GEAR_MAX = 8;
  localparam int unsigned NOISE_COUNT_W = NOISE_GEAR_MAX;  // gear reaches 8 at 255 updates
  localparam int unsigned THRESH_W = 8;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned KAPPA_W = 2;  // tracking shift above the search shift
  localparam int unsigned SCALED_W = MAG_W + 3;  // magnitude times 2^kappa
  localparam int unsigned OVER_W = SYM_LEN_W;  // clamped rails in a window, up to N
  localparam int unsigned OVER_FRACTION_LOG2 = 8;  // one rail in 256, plus one

  // RAKE
  localparam int unsigned SPAN_SLOTS = 64;  // offsets -31 to +31 at slot j + 32
  localparam int unsigned SPAN_IDX_W = 6;
  localparam int unsigned SPAN_CENTRE = 32;
  localparam int unsigned RAKE_W = 5;
  localparam int unsigned RAKE_AFTER_SLACK = 5;  // rake_after <= delta + 5
  localparam int unsigned RAKE_GAP = 14;  // chips between two rake spans
  localparam int unsigned WEIGHT_W = 16;  // channel estimate, 1/16 LSB
  localparam int unsigned WEIGHT_FRAC_W = 4;
  localparam int unsigned WEIGHT_GEAR_MAX = 4;
  localparam int unsigned UPDATE_COUNT_W = 4;
  // The estimate stays within 16 * 896 in magnitude, so the integer part of
  // a weight needs 11 bits.
  localparam int unsigned RAKE_WEIGHT_W = WEIGHT_W - WEIGHT_FRAC_W - 1;
  localparam int unsigned PRODUCT_W = CORR_W + RAKE_WEIGHT_W + 1;
  localparam int unsigned POWER_PRODUCT_W = 2 * RAKE_WEIGHT_W + 1;
  localparam int unsigned TERM_W = 24;  // one offset's share of a soft sum
  localparam int unsigned SOFT_SUM_W = 32;
  localparam int unsigned WINDOW_W = 5;
  localparam int unsigned HOLD_WINDOWS = 5;  // from the last pairing window to the first update

  // CARRIER OFFSET
  localparam int unsigned CFO_PAIRS_W = 4;
  localparam int unsigned CFO_FIRST_WINDOW = 2;  // first output of tracked chips only, at kappa > 0
  localparam int unsigned CFO_PRE_SLACK = 14;  // preamble symbols not given to the pairing
  localparam int unsigned CFO_SUM_W = 29;
  localparam int unsigned CORDIC_W = 30;
  localparam int unsigned CORDIC_STEPS = 16;
  localparam int unsigned ANGLE_W = 16;  // 2^-16 turn
  localparam int unsigned RECIP_W = 16;  // round(2^19 / L)
  localparam int unsigned FREQ_PRODUCT_W = ANGLE_W + RECIP_W + 1;

  // EARLY FIRST PATH
  localparam int unsigned EARLY_SLOTS = 64;
  localparam int unsigned EARLY_W = 7;  // 0 to 64
  localparam int unsigned EARLY_SUM_W = 24;
  localparam int unsigned FLOOR_W = EARLY_SUM_W + NOISE_FRAC_W;
  localparam int unsigned LEVEL_W = FLOOR_W + 2;

  typedef struct packed {
    logic signed [CHIP_SUM_W-1:0] q;
    logic signed [CHIP_SUM_W-1:0] i;
  } chip_t;

  typedef struct packed {
    logic signed [WEIGHT_W-1:0] q;
    logic signed [WEIGHT_W-1:0] i;
  } weight_t;

  typedef struct packed {
    logic signed [RAKE_WEIGHT_W-1:0] q;
    logic signed [RAKE_WEIGHT_W-1:0] i;
  } rake_weight_t;

  typedef enum logic [1:0] {
    ACQ_IDLE,
    ACQ_SEARCH,
    ACQ_TRACK
  } acq_state_e;

  // Per stream cycle, travels with its two chips
  typedef struct packed {
    logic primed;  // delay line filled since reset
    logic search;
    logic track;
    logic [PAIR_W-1:0] pair;
    logic [KAPPA_W-1:0] excess;  // chip shift above the search shift
  } chip_tag_t;

  // Clamped configuration, registered once per cycle
  typedef struct packed {
    code_len_t code_len;
    delta_log2_t delta_log2;
    sym_len_t sym_samples;
    logic [CHIP_ADDR_W:0] sym_chips;  // L delta
    logic [PAIR_W-1:0] last_pair;  // N/4 - 1
    sym_addr_t ref_addr;  // N - D0 - 2 delta
    logic [2:0] chip_shift;
    logic [THRESH_W-1:0] thresh_mult;
    logic [RUN_W-1:0] confirm_syms;
    logic [CFO_PAIRS_W-1:0] cfo_pairs;
    logic [RAKE_W-1:0] rake_before;
    logic [RAKE_W-1:0] rake_after;
    logic [EARLY_W-1:0] early_span;
    logic [7:0] settle_syms;  // last code symbol that updates the channel estimate
  } acq_setup_t;

  // Frame address of chip c of a timebase cycle: its even lane's when that
  // lane is valid, otherwise its other lane's. At pair phase 1 the other lane
  // of chip 0 is lane 3 of the cycle before. The top bit says whether the
  // chip has an address at all.
  function automatic logic [SYM_ADDR_W:0] chip_address(
      int c, logic pair_phase, logic [LANES-1:0] lane_valid, sym_addr_t [LANES-1:0] addr,
      logic lane3_valid, sym_addr_t lane3_addr);
    logic      other_valid;
    sym_addr_t other_addr;
    if (!pair_phase) begin
      other_valid = lane_valid[2*c+1];
      other_addr  = addr[2*c+1];
    end else if (c == 0) begin
      other_valid = lane3_valid;
      other_addr  = lane3_addr;
    end else begin
      other_valid = lane_valid[2*c-1];
      other_addr  = addr[2*c-1];
    end
    if (lane_valid[2*c]) begin
      return {1'b1, addr[2*c]};
    end
    return {other_valid, other_addr};
  endfunction

endpackage

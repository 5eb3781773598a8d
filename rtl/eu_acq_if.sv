// Acquisition results for the frame timer: detection, frame origin and per-symbol soft values.
interface eu_acq_if;
  import eu_pkg::*;

  // frame timer to acquisition
  logic search;  // search for a preamble while high

  // carrier loop to acquisition
  logic estimate_freeze;  // the loop tracks the carrier, so the channel estimate may freeze

  // DETECTION
  logic detect;
  sym_addr_t origin_addr;  // frame address of lane 0 of the stream cycle seen with detect
  logic lost;  // the tracked path no longer stands above the noise ahead of it

  // SOFT VALUES
  logic soft_valid;  // once per code symbol of the reference path
  sym_cnt_t soft_sym;
  soft_t soft_re;
  soft_t soft_im;
  soft_t amplitude;  // running symbol amplitude
  logic frozen;  // this and later soft values share the final channel estimate

  // EARLY FIRST PATH
  logic early_valid;
  logic [CHIP_ADDR_W-1:0] early_chips;  // chips ahead of the reference path

  // CORRELATOR OUTPUTS FOR THE SFD SEARCH
  localparam int unsigned NOISE_BITS = 15;  // u11.4
  corr_t [CHIP_LANES-1:0] corr_y;  // stream cycle t in cycle t + 6
  logic                   pair_phase;  // stream cycle t in cycle t + 2, with the frame timebase
  logic  [NOISE_BITS-1:0] noise;  // held from detection

  modport acq(
      input search, estimate_freeze,
      output detect, origin_addr, lost, soft_valid, soft_sym, soft_re, soft_im,
              amplitude, frozen, early_valid, early_chips, corr_y, pair_phase, noise
  );
  modport timer(
      output search,
      input detect, origin_addr, lost, soft_valid, soft_sym, soft_re, soft_im,
                amplitude, early_valid, early_chips, corr_y, pair_phase, noise
  );
  modport snk(
      output estimate_freeze,
      input detect, origin_addr, soft_valid, soft_sym, soft_re, soft_im, amplitude, frozen,
              early_valid, early_chips
  );
endinterface

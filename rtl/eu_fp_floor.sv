// Peak-relative floor on the crossings, applied from tap levels once the peak is known.
module eu_fp_floor
  import eu_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      floor_on,
    input  logic                      noise_floor,   // STS: margin octaves over the noise
    input  logic   [  FP_LEVEL_W-1:0] distance,      // octaves from the peak down to the floor
    input  logic   [             3:0] margin,
    input  power_t                    noise,
    input  logic                      write,
    input  logic   [FP_MAP_SEL_W-1:0] write_slot,
    input  logic   [  FP_LEVEL_W-1:0] write_level,
    input  logic   [  FP_LEVEL_W-1:0] thresh_level,
    input  logic                      check,
    input  power_t                    peak_power,
    output logic                      done,
    output logic   [ FP_MAP_TAPS-1:0] pass
);

  localparam int unsigned REL_W = 4;
  localparam int unsigned REL_MAX = 2 ** REL_W - 1;
  localparam int unsigned GAP_W = FP_LEVEL_W + 2;

  typedef logic [REL_W-1:0] rel_t;

  function automatic logic [FP_LEVEL_W-1:0] level_of(power_t value);
    logic [FP_LEVEL_W-1:0] position;
    position = '0;
    for (int b = 0; b < POWER_W; b++) if (value[b]) position = FP_LEVEL_W'(b);
    return position;
  endfunction

  // Levels are kept relative to the threshold level and saturate at REL_MAX,
  // so a crossing tap is stored exactly up to 15 octaves above the threshold.
  function automatic rel_t above(logic [FP_LEVEL_W-1:0] level, logic [FP_LEVEL_W-1:0] base);
    logic signed [GAP_W-1:0] gap;
    gap = GAP_W'(level) - GAP_W'(base);
    if (gap < 0) return '0;
    if (gap > GAP_W'(REL_MAX)) return rel_t'(REL_MAX);
    return rel_t'(gap);
  endfunction

  // LEVEL STORE
  rel_t levels[FP_MAP_TAPS];

  always_ff @(posedge clk) begin
    if (write) levels[write_slot] <= above(write_level, thresh_level);
  end

  // FLOOR LEVEL
  logic                    open_floor;
  rel_t                    floor_rel;
  logic signed [GAP_W-1:0] peak_gap;
  logic signed [GAP_W-1:0] noise_gap;
  logic signed [GAP_W-1:0] floor_gap;

  // The STS floor never rises over the peak, so the peak always passes.
  assign peak_gap  = GAP_W'(level_of(peak_power)) - GAP_W'(thresh_level);
  assign noise_gap = GAP_W'(level_of(noise)) + GAP_W'(margin) - GAP_W'(thresh_level);

  always_comb begin
    if (!noise_floor) floor_gap = peak_gap - GAP_W'(distance);
    else if (noise_gap < peak_gap) floor_gap = noise_gap;
    else floor_gap = peak_gap;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) done <= 1'b0;
    else done <= check;
  end

  always_ff @(posedge clk) begin
    if (check) begin
      open_floor <= !floor_on || floor_gap <= 0;
      floor_rel  <= floor_gap > GAP_W'(REL_MAX) ? rel_t'(REL_MAX) : rel_t'(floor_gap);
    end
  end

  // PASS MAP
  // Held from done until the next job, so the encoder reads it without a
  // register of its own.
  always_comb begin
    for (int s = 0; s < FP_MAP_TAPS; s++) pass[s] = open_floor || levels[s] >= floor_rel;
  end

endmodule

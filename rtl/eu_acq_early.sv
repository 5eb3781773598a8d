// Non-coherent sums ahead of the reference path and the early first-path estimate.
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
    input logic [CHIP_LANES-1:0]              early_hit,
    input logic [CHIP_LANES-1:0][EARLY_W-1:0] early_offset,
    input logic [CHIP_LANES-1:0]              ref_hit,

    // MAGNITUDES, two cycles later
    input logic                             chip_ok,
    input logic [CHIP_LANES-1:0][MAG_W-1:0] mag,

    input  logic                   close,        // soft value out this cycle
    output logic                   early_valid,
    output logic [CHIP_ADDR_W-1:0] early_chips
);

  localparam logic [EARLY_SUM_W-1:0] SUM_MAX = '1;
  localparam logic [FLOOR_W-1:0] FLOOR_MAX = '1;

  // ALIGN CLASSES WITH MAGNITUDES
  logic [CHIP_LANES-1:0]              early_a;
  logic [CHIP_LANES-1:0][EARLY_W-1:0] offset_a;
  logic [CHIP_LANES-1:0]              ref_a;
  logic [CHIP_LANES-1:0]              early_b;
  logic [CHIP_LANES-1:0][EARLY_W-1:0] offset_b;
  logic [CHIP_LANES-1:0]              ref_b;

  always_ff @(posedge clk) begin
    early_a  <= early_hit;
    offset_a <= early_offset;
    ref_a    <= ref_hit;
    early_b  <= early_a;
    offset_b <= offset_a;
    ref_b    <= ref_a;
  end

  // SUMS
  logic [EARLY_SLOTS-1:0][EARLY_SUM_W-1:0] early_sum;  // slot e - 1
  logic [EARLY_SUM_W-1:0]                  ref_sum;
  logic [EARLY_SLOTS-1:0][EARLY_SUM_W+1:0] early_next;
  logic [EARLY_SUM_W+1:0]                  ref_next;
  logic                                    take;

  assign take = chip_ok;

  always_comb begin
    ref_next = (EARLY_SUM_W + 2)'(ref_sum);
    for (int c = 0; c < CHIP_LANES; c++) begin
      if (take && ref_b[c]) begin
        ref_next = ref_next + (EARLY_SUM_W + 2)'(mag[c]);
      end
    end
    for (int s = 0; s < EARLY_SLOTS; s++) begin
      early_next[s] = (EARLY_SUM_W + 2)'(early_sum[s]);
      for (int c = 0; c < CHIP_LANES; c++) begin
        if (take && early_b[c] && offset_b[c] == EARLY_W'(s + 1)) begin
          early_next[s] = early_next[s] + (EARLY_SUM_W + 2)'(mag[c]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      early_sum <= '0;
      ref_sum   <= '0;
    end else begin
      ref_sum <= (ref_next > (EARLY_SUM_W + 2)'(SUM_MAX)) ? SUM_MAX : EARLY_SUM_W'(ref_next);
      for (int s = 0; s < EARLY_SLOTS; s++) begin
        early_sum[s] <= (early_next[s] > (EARLY_SUM_W + 2)'(SUM_MAX)) ? SUM_MAX
                                                                       : EARLY_SUM_W'(early_next[s]);
      end
    end
  end

  // NOISE FLOOR
  // floor_ahead is the floor one window ahead, so the threshold needs no extra add.
  logic        [FLOOR_W-1:0] floor_ahead;
  logic        [  FLOOR_W:0] floor_step;
  logic                      level_go;
  logic signed [LEVEL_W-1:0] level_gap;
  logic        [FLOOR_W-1:0] level_floor;
  logic                      compare_go;
  logic signed [LEVEL_W-1:0] level;

  assign floor_step = (FLOOR_W + 1)'(floor_ahead) + (FLOOR_W + 1)'(mu);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_ahead <= '0;
      level_go    <= 1'b0;
      compare_go  <= 1'b0;
    end else if (start) begin
      floor_ahead <= FLOOR_W'(mu);
      level_go    <= 1'b0;
      compare_go  <= 1'b0;
    end else begin
      level_go   <= close;
      compare_go <= level_go;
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
      level <= $signed(LEVEL_W'(level_floor)) + (level_gap >>> 2);
    end
  end

  // EARLIEST CROSSING
  logic [EARLY_SLOTS-1:0] passes;
  logic [EARLY_W-1:0] earliest;

  always_comb begin
    earliest = '0;
    for (int s = 0; s < EARLY_SLOTS; s++) begin
      passes[s] = EARLY_W'(s + 1) <= early_span && $signed(LEVEL_W'({early_sum[s], 4'h0})) >= level;
      if (passes[s]) begin
        earliest = EARLY_W'(s + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      early_valid <= 1'b0;
    end else begin
      early_valid <= compare_go;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_chips <= '0;
    end else if (compare_go) begin
      early_chips <= CHIP_ADDR_W'(earliest);
    end
  end

endmodule

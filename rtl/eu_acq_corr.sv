// Chip delay line and ternary correlator, two complex outputs a cycle.
module eu_acq_corr
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input  logic                         clk,
    input  chip_t       [CHIP_LANES-1:0] chip,        // chip 0 is the earlier one
    input  trit_t       [ CORR_TAPS-1:0] coef,        // tap r weighs the chip r delta older
    input  delta_log2_t                  delta_log2,
    input  logic                         out_enable,  // zero the outputs leaving next
    output corr_t       [CHIP_LANES-1:0] y
);

  localparam int unsigned RAILS = 2;
  localparam int unsigned LEAF_GROUPS = CORR_TAPS / 4;  // 32 sums after two levels
  localparam int unsigned MID_GROUPS = LEAF_GROUPS / 4;  // 8 sums after four levels
  localparam int unsigned TOP_GROUPS = MID_GROUPS / 4;  // 2 sums after six levels
  localparam int unsigned LEAF_W = CHIP_SUM_W + 2;
  localparam int unsigned MID_W = LEAF_W + 2;
  localparam int unsigned TOP_W = MID_W + 2;

  // DELAY LINE
  // Entry 0 holds the latest chip. Datapath only, so it is not reset.
  chip_t [DELAY_CHIPS-1:0] line;

  always_ff @(posedge clk) begin
    line <= {line[DELAY_CHIPS-3:0], chip[0], chip[1]};
  end

  // TAP SELECTION
  // Output o belongs to the chip at line[o], so the later chip (line[0]) is lane 1.
  logic signed [CHIP_SUM_W-1:0] term[CHIP_LANES][RAILS][CORR_TAPS];

  for (genvar o = 0; o < CHIP_LANES; o++) begin : g_out
    for (genvar r = 0; r < CORR_TAPS; r++) begin : g_tap
      localparam int unsigned Pos = CHIP_LANES - 1 - o;
      localparam int unsigned Idx1 = Pos + 2 * r;
      localparam int unsigned Idx2 = Pos + 4 * r;
      localparam int unsigned Idx3 = Pos + 8 * r;
      localparam int unsigned Idx4 = Pos + 16 * r;
      localparam int unsigned Idx5 = Pos + 32 * r;

      chip_t tap;

      always_comb begin
        tap = '0;
        case (delta_log2)
          3'd1: tap = (Idx1 < DELAY_CHIPS) ? line[Idx1%DELAY_CHIPS] : '0;
          3'd2: tap = (Idx2 < DELAY_CHIPS) ? line[Idx2%DELAY_CHIPS] : '0;
          3'd3: tap = (Idx3 < DELAY_CHIPS) ? line[Idx3%DELAY_CHIPS] : '0;
          3'd4: tap = (Idx4 < DELAY_CHIPS) ? line[Idx4%DELAY_CHIPS] : '0;
          3'd5: tap = (Idx5 < DELAY_CHIPS) ? line[Idx5%DELAY_CHIPS] : '0;
          default: tap = '0;
        endcase

        case (coef[r])
          TRIT_POS: begin
            term[o][0][r] = tap.i;
            term[o][1][r] = tap.q;
          end
          TRIT_NEG: begin
            term[o][0][r] = -tap.i;
            term[o][1][r] = -tap.q;
          end
          default: begin
            term[o][0][r] = '0;
            term[o][1][r] = '0;
          end
        endcase
      end
    end
  end

  // ADDER TREE, TWO LEVELS A STAGE
  logic signed [LEAF_W-1:0] leaf[CHIP_LANES][RAILS][LEAF_GROUPS];
  logic signed [ MID_W-1:0] mid [CHIP_LANES][RAILS][ MID_GROUPS];
  logic signed [ TOP_W-1:0] top [CHIP_LANES][RAILS][ TOP_GROUPS];

  always_ff @(posedge clk) begin
    for (int o = 0; o < CHIP_LANES; o++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int g = 0; g < LEAF_GROUPS; g++) begin
          leaf[o][rail][g] <= LEAF_W'(term[o][rail][4*g]) + LEAF_W'(term[o][rail][4*g+1])
              + LEAF_W'(term[o][rail][4*g+2]) + LEAF_W'(term[o][rail][4*g+3]);
        end
        for (int g = 0; g < MID_GROUPS; g++) begin
          mid[o][rail][g] <= MID_W'(leaf[o][rail][4*g]) + MID_W'(leaf[o][rail][4*g+1])
              + MID_W'(leaf[o][rail][4*g+2]) + MID_W'(leaf[o][rail][4*g+3]);
        end
        for (int g = 0; g < TOP_GROUPS; g++) begin
          top[o][rail][g] <= TOP_W'(mid[o][rail][4*g]) + TOP_W'(mid[o][rail][4*g+1])
              + TOP_W'(mid[o][rail][4*g+2]) + TOP_W'(mid[o][rail][4*g+3]);
        end
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    for (int o = 0; o < CHIP_LANES; o++) begin
      if (out_enable) begin
        y[o].i <= CORR_W'(top[o][0][0]) + CORR_W'(top[o][0][1]);
        y[o].q <= CORR_W'(top[o][1][0]) + CORR_W'(top[o][1][1]);
      end else begin
        y[o] <= '0;
      end
    end
  end

endmodule

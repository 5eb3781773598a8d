// STS tap array with its 64 complex accumulate lanes and the shared tap read.
module eu_sts_corr_acc
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic spacing8,

    // ACCUMULATE
    input  logic                           acc_valid,
    input  logic                           acc_first,   // first period, taps start from zero
    input  logic     [                1:0] acc_phase,   // quad within the pulse period
    input  csample_t [          LANES-1:0] acc_sample,
    input  logic     [STS_LANES/LANES-1:0] row_valid,   // row k sees a pulse this period
    input  logic     [STS_LANES/LANES-1:0] row_pol,
    output logic                           sat,

    // TAP READ, two cycles
    input  logic                         rd_valid,
    input  logic     [STS_TAP_IDX_W-1:0] rd_tap,
    output logic                         rd_data_valid,
    output sts_tap_t                     rd_data
);

  localparam int unsigned ROWS = STS_LANES / LANES;  // 16 pulses overlap a sample
  localparam int unsigned PHASES = 4;  // quads per pulse period at spacing 8
  localparam int unsigned SUM_W = STS_TAP_W + 1;

  typedef logic signed [STS_TAP_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam part_t PART_MAX = part_t'({1'b0, {(STS_TAP_W - 1) {1'b1}}});
  localparam part_t PART_MIN = part_t'({1'b1, {(STS_TAP_W - 1) {1'b0}}});

  function automatic part_t saturate(sum_t sum);
    if (sum[SUM_W-1] != sum[SUM_W-2]) begin
      return sum[SUM_W-1] ? PART_MIN : PART_MAX;
    end
    return part_t'(sum);
  endfunction

  // TAPS, row k and residue 4*phase + lane
  sts_tap_t [        ROWS-1:0][PHASES-1:0][LANES-1:0] taps;

  // LANE SELECT
  logic                                               read_q;
  logic     [             1:0]                        read_phase_q;
  logic     [      LANE_W-1:0]                        read_lane_q;
  logic     [$clog2(ROWS)-1:0]                        read_row_q;
  logic     [      PHASES-1:0]                        phase_sel;

  always_comb begin
    phase_sel = '0;
    if (acc_valid) begin
      phase_sel[acc_phase] = !acc_first;
    end else begin
      phase_sel[read_phase_q] = 1'b1;
    end
  end

  sts_tap_t [ROWS-1:0][LANES-1:0] lane_tap;

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_tap[k][l] = '0;
        for (int p = 0; p < PHASES; p++) begin
          lane_tap[k][l] = lane_tap[k][l] | (phase_sel[p] ? taps[k][p][l] : '0);
        end
      end
    end
  end

  // ACCUMULATE
  sts_tap_t [      ROWS-1:0][LANES-1:0] lane_next;
  logic     [ROWS*LANES-1:0]            lane_sat;

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        sum_t add_i;
        sum_t add_q;
        sum_t sum_i;
        sum_t sum_q;

        add_i = '0;
        add_q = '0;
        if (row_valid[k]) begin
          add_i = row_pol[k] ? sum_t'(acc_sample[l].i) : -sum_t'(acc_sample[l].i);
          add_q = row_pol[k] ? sum_t'(acc_sample[l].q) : -sum_t'(acc_sample[l].q);
        end
        sum_i = sum_t'(lane_tap[k][l].i) + add_i;
        sum_q = sum_t'(lane_tap[k][l].q) + add_q;
        lane_next[k][l] = '{q: saturate(sum_q), i: saturate(sum_i)};
        lane_sat[k*LANES+l] = (sum_i[SUM_W-1] != sum_i[SUM_W-2]) ||
            (sum_q[SUM_W-1] != sum_q[SUM_W-2]);
      end
    end
  end

  // Each tap has one writer, the lane of its row and residue.
  always_ff @(posedge clk) begin
    for (int k = 0; k < ROWS; k++) begin
      for (int p = 0; p < PHASES; p++) begin
        for (int l = 0; l < LANES; l++) begin
          if (acc_valid && acc_phase == 2'(p)) begin
            taps[k][p][l] <= lane_next[k][l];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat <= 1'b0;
    end else begin
      sat <= acc_valid && (|lane_sat);
    end
  end

  // TAP READ
  // Tap t sits in row t / P and residue t mod P, with P = 16 at spacing 8 and 8 at spacing 4.
  logic [3:0] read_residue;
  logic [3:0] read_row;

  assign read_residue = spacing8 ? rd_tap[3:0] : {1'b0, rd_tap[2:0]};
  assign read_row     = spacing8 ? rd_tap[7:4] : rd_tap[6:3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q        <= 1'b0;
      rd_data_valid <= 1'b0;
    end else begin
      read_q        <= rd_valid;
      rd_data_valid <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      read_phase_q <= read_residue[3:2];
      read_lane_q  <= read_residue[1:0];
      read_row_q   <= read_row;
    end
    if (read_q) begin
      rd_data <= lane_tap[read_row_q][read_lane_q];
    end
  end

endmodule

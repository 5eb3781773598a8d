// Drift-driven cubic interpolator with the slot flags of the receive stream.
module eu_front_interp
  import eu_pkg::*;
#(
    localparam int unsigned RAILS = 2,
    localparam int unsigned Y_W   = 12,
    localparam int unsigned V_W   = 12
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  drift_t                  drift,
    input  logic                    valid_s2,
    input  logic                    restart_s2,
    input  logic signed [  Y_W-1:0] y_s3         [RAILS][LANES],
    output logic        [LANES-1:0] lane_valid_s7,
    output logic        [LANES-1:0] skip_s7,
    output frac_t                   phase_s7     [LANES],
    output logic signed [  V_W-1:0] v_s7         [RAILS][LANES]
);

  localparam int unsigned PHASE_W = 24;
  localparam int unsigned SUM_W = PHASE_W + 3;  // P + 4d, with integer part
  localparam int unsigned TAPS = 4;
  localparam int unsigned COEF_W = 12;
  localparam int unsigned COEF_FRAC_W = 10;
  localparam int unsigned OUTER_COEF_W = 8;
  localparam int unsigned PROD_W = COEF_W + Y_W;
  localparam int unsigned TREE_W = PROD_W + 2;
  localparam int unsigned WINDOW = LANES + TAPS - 1;
  localparam int unsigned LAST_STAGE = 7;

  typedef logic signed [SUM_W-1:0] phase_sum_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [OUTER_COEF_W-1:0] outer_coef_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TREE_W-1:0] acc_t;
  typedef logic signed [2:0] slot_t;

  // DRIFT MULTIPLES
  drift_t     drift_s1;
  phase_sum_t step_s2  [LANES];

  always_ff @(posedge clk) begin
    drift_s1 <= drift;
  end

  always_ff @(posedge clk) begin
    step_s2[0] <= SUM_W'(drift_s1);
    step_s2[1] <= SUM_W'(drift_s1) <<< 1;
    step_s2[2] <= SUM_W'(drift_s1) + (SUM_W'(drift_s1) <<< 1);
    step_s2[3] <= SUM_W'(drift_s1) <<< 2;
  end

  // PHASE ACCUMULATOR AND SLOT FLAGS
  logic       [PHASE_W-1:0] phase_acc;
  phase_sum_t               lane_sum      [LANES];
  slot_t                    lane_slot     [LANES];
  logic       [  LANES-1:0] carry;
  logic       [  LANES-1:0] borrow;
  logic       [  LANES-1:0] lane_valid_s3;
  logic       [  LANES-1:0] skip_s3;
  frac_t                    phase_s3      [LANES];

  always_comb begin
    slot_t previous;
    previous = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sum[lane]  = phase_sum_t'({3'b000, phase_acc}) + step_s2[lane];
      lane_slot[lane] = slot_t'(lane_sum[lane] >>> PHASE_W);
      carry[lane]     = lane_slot[lane] > previous;
      borrow[lane]    = lane_slot[lane] < previous;
      previous        = lane_slot[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart_s2) begin
      phase_acc <= '0;
    end else if (valid_s2) begin
      phase_acc <= lane_sum[LANES-1][PHASE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_s3 <= '0;
      skip_s3       <= '0;
      for (int lane = 0; lane < LANES; lane++) phase_s3[lane] <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_valid_s3[lane] <= valid_s2 && !carry[lane];
        skip_s3[lane]       <= valid_s2 && borrow[lane];
        phase_s3[lane]      <= (valid_s2 && !carry[lane]) ? lane_sum[lane][PHASE_W-1-:FRAC_W] : '0;
      end
    end
  end

  // COEFFICIENTS
  coef_t coef_rom[LANES][TAPS];
  coef_t coef_s4 [LANES][TAPS];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_coef
    eu_front_coef_rom u_coef_rom (
        .phase(phase_s3[lane]),
        .coef (coef_rom[lane])
    );
  end

  always_ff @(posedge clk) begin
    coef_s4 <= coef_rom;
  end

  // SAMPLE WINDOW
  // Lane 0 needs the last sample of the previous cycle and lanes 2 and 3 the
  // first two of the next one, so the window spans three pipeline stages.
  y_t y_s4     [RAILS] [ LANES];
  y_t y_last_s5[RAILS];
  y_t window   [RAILS] [WINDOW];

  always_ff @(posedge clk) begin
    y_s4 <= y_s3;
    for (int rail = 0; rail < RAILS; rail++) y_last_s5[rail] <= y_s4[rail][LANES-1];
  end

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      window[rail][0] = y_last_s5[rail];
      for (int lane = 0; lane < LANES; lane++) window[rail][lane+1] = y_s4[rail][lane];
      for (int k = 0; k < TAPS - 2; k++) window[rail][LANES+1+k] = y_s3[rail][k];
    end
  end

  // PRODUCTS
  // The outer taps never leave -66..0, so their multipliers take 8 bits.
  prod_t product_s5[RAILS][LANES][TAPS];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          if (tap == 0 || tap == TAPS - 1) begin
            product_s5[rail][lane][tap] <= PROD_W'(outer_coef_t'(coef_s4[lane][tap])) *
                PROD_W'(window[rail][lane+tap]);
          end else begin
            product_s5[rail][lane][tap] <= PROD_W'(coef_s4[lane][tap]) *
                PROD_W'(window[rail][lane+tap]);
          end
        end
      end
    end
  end

  // ADDER TREE AND ROUNDING
  acc_t pair_low_s6 [RAILS][LANES];
  acc_t pair_high_s6[RAILS][LANES];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        pair_low_s6[rail][lane] <= TREE_W'(product_s5[rail][lane][0]) +
            TREE_W'(product_s5[rail][lane][1]);
        pair_high_s6[rail][lane] <= TREE_W'(product_s5[rail][lane][2]) +
            TREE_W'(product_s5[rail][lane][3]) + TREE_W'(1 << (COEF_FRAC_W - 1));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        v_s7[rail][lane] <= V_W'((pair_low_s6[rail][lane] + pair_high_s6[rail][lane]) >>>
                                 COEF_FRAC_W);
      end
    end
  end

  // FLAG ALIGNMENT
  logic  [LANES-1:0] lane_valid_pipe[4:LAST_STAGE];
  logic  [LANES-1:0] skip_pipe      [4:LAST_STAGE];
  frac_t             phase_pipe     [4:LAST_STAGE] [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 4; stage <= LAST_STAGE; stage++) begin
        lane_valid_pipe[stage] <= '0;
        skip_pipe[stage]       <= '0;
        for (int lane = 0; lane < LANES; lane++) phase_pipe[stage][lane] <= '0;
      end
    end else begin
      lane_valid_pipe[4] <= lane_valid_s3;
      skip_pipe[4]       <= skip_s3;
      phase_pipe[4]      <= phase_s3;
      for (int stage = 5; stage <= LAST_STAGE; stage++) begin
        lane_valid_pipe[stage] <= lane_valid_pipe[stage-1];
        skip_pipe[stage]       <= skip_pipe[stage-1];
        phase_pipe[stage]      <= phase_pipe[stage-1];
      end
    end
  end

  assign lane_valid_s7 = lane_valid_pipe[LAST_STAGE];
  assign skip_s7       = skip_pipe[LAST_STAGE];
  assign phase_s7      = phase_pipe[LAST_STAGE];

endmodule

// Frame fit of the carrier phase: per-part weighted sums and the least-squares slope.
module eu_loop_fit
  import eu_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               in_valid,
    input  logic               in_part,
    input  fit_time_t          in_time,
    input  fit_phase_t         in_phase,
    input  fit_weight_t        in_weight,
    input  logic signed [15:0] in_err,
    input  logic               solve_req,
    output logic               busy,
    output logic               done,
    output logic               result_valid,
    output logic signed [39:0] result,
    output logic               sat
);

  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned OPERAND_W = BLOCK_W + 1;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W;
  localparam int unsigned COUNT_W = 14;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Sums in 16-bit blocks
  localparam logic [2:0] W_BLOCKS = 3'd2;  // 26 bits
  localparam logic [2:0] T_BLOCKS = 3'd3;  // 47 bits
  localparam logic [2:0] Q_BLOCKS = 3'd5;  // 68 bits
  localparam logic [2:0] P_BLOCKS = 3'd4;  // 58 bits, signed
  localparam logic [2:0] R_BLOCKS = 3'd5;  // 79 bits, signed
  localparam logic [2:0] V_BLOCKS = 3'd4;  // 56 bits

  localparam int unsigned STEP_W = 4;
  localparam int unsigned SAMPLE_STEPS = 10;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  typedef enum logic [2:0] {
    TGT_NONE,
    TGT_W,
    TGT_T,
    TGT_Q,
    TGT_P,
    TGT_R,
    TGT_V,
    TGT_ACC
  } target_e;

  // SAMPLE INTAKE
  logic        [ STEP_W-1:0] sample_step;
  logic                      sample_offered;
  logic                      take;
  logic                      part_full;
  logic        [COUNT_W-1:0] count                 [2];
  logic                      smp_part;
  fit_weight_t               smp_weight;
  fit_time_t                 smp_time;
  fit_phase_t                smp_phase;
  logic signed [       15:0] smp_err;
  logic        [       32:0] weighted_time;  // w*t
  logic        [       30:0] err_square;
  logic                      full_drop;

  assign sample_offered = in_valid && !clear && !busy && sample_step == '0 && in_weight != '0;
  assign part_full = count[in_part] == COUNT_MAX;
  assign take = sample_offered && !part_full;
  assign full_drop = sample_offered && part_full;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sample_step <= '0;
      count[0]    <= '0;
      count[1]    <= '0;
    end else begin
      if (take) begin
        sample_step    <= STEP_W'(1);
        count[in_part] <= count[in_part] + 1'b1;
      end else if (sample_step == STEP_W'(SAMPLE_STEPS)) begin
        sample_step <= '0;
      end else if (sample_step != '0) begin
        sample_step <= sample_step + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      smp_part   <= in_part;
      smp_weight <= in_weight;
      smp_time   <= in_time;
      smp_phase  <= in_phase;
      smp_err    <= in_err;
    end
  end

  // LANES
  // Two 17x17 signed multipliers serve the sample products and the solve.
  logic           multiplying;
  logic           solve_lane_valid [2];
  operand_t       solve_lane_a     [2];
  operand_t       solve_lane_b     [2];
  logic     [2:0] solve_lane_column[2];
  operand_t       lane_a           [2];
  operand_t       lane_b           [2];
  logic           lane_valid       [2];
  target_e        lane_target      [2];
  logic     [2:0] lane_column      [2];
  product_t       product          [2];
  logic           prod_valid       [2];
  target_e        prod_target      [2];
  logic     [2:0] prod_column      [2];
  logic           prod_part;

  function automatic operand_t unsigned_block(input logic [BLOCK_W-1:0] block);
    return operand_t'({1'b0, block});
  endfunction

  function automatic operand_t signed_block(input logic [BLOCK_W-1:0] block);
    return operand_t'({block[BLOCK_W-1], block});
  endfunction

  // Operand blocks of the sample
  operand_t smp_w;
  operand_t smp_t [2];
  operand_t smp_u [3];
  operand_t smp_p [2];
  operand_t smp_e2[2];

  assign smp_w = unsigned_block(BLOCK_W'(smp_weight));
  assign smp_t[0] = unsigned_block(smp_time[15:0]);
  assign smp_t[1] = unsigned_block(BLOCK_W'(smp_time[FIT_TIME_W-1:16]));
  assign smp_u[0] = unsigned_block(weighted_time[15:0]);
  assign smp_u[1] = unsigned_block(weighted_time[31:16]);
  assign smp_u[2] = unsigned_block(BLOCK_W'(weighted_time[32]));
  assign smp_p[0] = unsigned_block(smp_phase[15:0]);
  assign smp_p[1] = signed_block(smp_phase[31:16]);
  assign smp_e2[0] = unsigned_block(err_square[15:0]);
  assign smp_e2[1] = unsigned_block(BLOCK_W'(err_square[30:16]));

  function automatic void set_lane(input logic lane, input operand_t a, input operand_t b,
                                   input target_e target, input logic [2:0] column);
    lane_a[lane] = a;
    lane_b[lane] = b;
    lane_target[lane] = target;
    lane_column[lane] = column;
  endfunction

  // Schedule of the sample products, or the solve's operands while it multiplies
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_a[lane] = '0;
      lane_b[lane] = '0;
      lane_valid[lane] = 1'b0;
      lane_target[lane] = TGT_NONE;
      lane_column[lane] = '0;
    end

    if (multiplying) begin
      for (int lane = 0; lane < 2; lane++) begin
        lane_a[lane] = solve_lane_a[lane];
        lane_b[lane] = solve_lane_b[lane];
        lane_valid[lane] = solve_lane_valid[lane];
        lane_target[lane] = TGT_ACC;
        lane_column[lane] = solve_lane_column[lane];
      end
    end else begin
      lane_valid[0] = sample_step != '0;
      lane_valid[1] = sample_step != '0;
      case (sample_step)
        STEP_W'(1): begin
          set_lane(0, smp_w, smp_t[0], TGT_T, 3'd0);
          set_lane(1, smp_w, smp_t[1], TGT_T, 3'd1);
        end
        STEP_W'(2): begin
          set_lane(0, signed_block(smp_err), signed_block(smp_err), TGT_NONE, 3'd0);
          set_lane(1, smp_w, smp_p[0], TGT_P, 3'd0);
        end
        STEP_W'(3): begin
          set_lane(0, smp_w, smp_p[1], TGT_P, 3'd1);
          set_lane(1, smp_w, operand_t'(1), TGT_W, 3'd0);
        end
        STEP_W'(4): begin
          set_lane(0, smp_u[0], smp_t[0], TGT_Q, 3'd0);
          set_lane(1, smp_u[0], smp_t[1], TGT_Q, 3'd1);
        end
        STEP_W'(5): begin
          set_lane(0, smp_u[1], smp_t[0], TGT_Q, 3'd1);
          set_lane(1, smp_u[1], smp_t[1], TGT_Q, 3'd2);
        end
        STEP_W'(6): begin
          set_lane(0, smp_u[2], smp_t[0], TGT_Q, 3'd2);
          set_lane(1, smp_u[2], smp_t[1], TGT_Q, 3'd3);
        end
        STEP_W'(7): begin
          set_lane(0, smp_w, smp_e2[0], TGT_V, 3'd0);
          set_lane(1, smp_w, smp_e2[1], TGT_V, 3'd1);
        end
        STEP_W'(8): begin
          set_lane(0, smp_u[0], smp_p[0], TGT_R, 3'd0);
          set_lane(1, smp_u[0], smp_p[1], TGT_R, 3'd1);
        end
        STEP_W'(9): begin
          set_lane(0, smp_u[1], smp_p[0], TGT_R, 3'd1);
          set_lane(1, smp_u[1], smp_p[1], TGT_R, 3'd2);
        end
        STEP_W'(10): begin
          set_lane(0, smp_u[2], smp_p[0], TGT_R, 3'd2);
          set_lane(1, smp_u[2], smp_p[1], TGT_R, 3'd3);
        end
        default: begin
          lane_valid[0] = 1'b0;
          lane_valid[1] = 1'b0;
        end
      endcase
    end
  end

  // Operands are registered ahead of the multiply, so the operand select and
  // the negation of the solve take a stage of their own.
  operand_t       oper_a     [2];
  operand_t       oper_b     [2];
  logic           oper_valid [2];
  target_e        oper_target[2];
  logic     [2:0] oper_column[2];
  logic           oper_part;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int lane = 0; lane < 2; lane++) begin
        oper_valid[lane] <= 1'b0;
        prod_valid[lane] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        oper_valid[lane] <= lane_valid[lane];
        prod_valid[lane] <= oper_valid[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      oper_a[lane]      <= lane_a[lane];
      oper_b[lane]      <= lane_b[lane];
      oper_target[lane] <= lane_target[lane];
      oper_column[lane] <= lane_column[lane];
      product[lane]     <= oper_a[lane] * oper_b[lane];
      prod_target[lane] <= oper_target[lane];
      prod_column[lane] <= oper_column[lane];
    end
    oper_part <= smp_part;
    prod_part <= oper_part;
  end

  // Products of the first two steps
  always_ff @(posedge clk) begin
    if (sample_step == STEP_W'(3)) weighted_time <= 33'(product[0]) + {product[1][16:0], 16'h0000};
    if (sample_step == STEP_W'(4)) err_square <= 31'(product[0]);
  end

  // SUMS
  logic [16*W_BLOCKS-1:0] sum_w[2];
  logic [16*T_BLOCKS-1:0] sum_t[2];
  logic [16*Q_BLOCKS-1:0] sum_q[2];
  logic [16*P_BLOCKS-1:0] sum_p[2];
  logic [16*R_BLOCKS-1:0] sum_r[2];
  logic [16*V_BLOCKS-1:0] sum_v[2];
  logic sums_settled;

  logic sum_add_valid[6][2];
  logic sum_settled[6];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int s = 0; s < 6; s++) begin
        sum_add_valid[s][lane] = prod_valid[lane] && prod_target[lane] == target_e'(s + 1);
      end
    end
  end

  eu_loop_fit_acc #(
      .BLOCKS (int'(W_BLOCKS)),
      .COLUMNS(1),
      .BANKS  (2)
  ) u_sum_w (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .invert    (1'b0),
      .increment (1'b0),
      .add_bank  (prod_part),
      .add_valid (sum_add_valid[0]),
      .add_column(prod_column),
      .add_value (product),
      .value     (sum_w),
      .settled   (sum_settled[0])
  );

  eu_loop_fit_acc #(
      .BLOCKS (int'(T_BLOCKS)),
      .COLUMNS(2),
      .BANKS  (2)
  ) u_sum_t (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .invert    (1'b0),
      .increment (1'b0),
      .add_bank  (prod_part),
      .add_valid (sum_add_valid[1]),
      .add_column(prod_column),
      .add_value (product),
      .value     (sum_t),
      .settled   (sum_settled[1])
  );

  eu_loop_fit_acc #(
      .BLOCKS (int'(Q_BLOCKS)),
      .COLUMNS(4),
      .BANKS  (2)
  ) u_sum_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .invert    (1'b0),
      .increment (1'b0),
      .add_bank  (prod_part),
      .add_valid (sum_add_valid[2]),
      .add_column(prod_column),
      .add_value (product),
      .value     (sum_q),
      .settled   (sum_settled[2])
  );

  eu_loop_fit_acc #(
      .BLOCKS (int'(P_BLOCKS)),
      .COLUMNS(2),
      .BANKS  (2)
  ) u_sum_p (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .invert    (1'b0),
      .increment (1'b0),
      .add_bank  (prod_part),
      .add_valid (sum_add_valid[3]),
      .add_column(prod_column),
      .add_value (product),
      .value     (sum_p),
      .settled   (sum_settled[3])
  );

  eu_loop_fit_acc #(
      .BLOCKS (int'(R_BLOCKS)),
      .COLUMNS(4),
      .BANKS  (2)
  ) u_sum_r (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .invert    (1'b0),
      .increment (1'b0),
      .add_bank  (prod_part),
      .add_valid (sum_add_valid[4]),
      .add_column(prod_column),
      .add_value (product),
      .value     (sum_r),
      .settled   (sum_settled[4])
  );

  eu_loop_fit_acc #(
      .BLOCKS (int'(V_BLOCKS)),
      .COLUMNS(2),
      .BANKS  (2)
  ) u_sum_v (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .invert    (1'b0),
      .increment (1'b0),
      .add_bank  (prod_part),
      .add_valid (sum_add_valid[5]),
      .add_column(prod_column),
      .add_value (product),
      .value     (sum_v),
      .settled   (sum_settled[5])
  );

  always_comb begin
    sums_settled = 1'b1;
    for (int s = 0; s < 6; s++) sums_settled &= sum_settled[s];
  end

  // SOLVE
  logic acc_add_valid [2];
  logic solve_clamped;

  assign acc_add_valid[0] = prod_valid[0] && prod_target[0] == TGT_ACC;
  assign acc_add_valid[1] = prod_valid[1] && prod_target[1] == TGT_ACC;

  eu_loop_fit_solve u_solve (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .solve_req   (solve_req),
      .count       (count),
      .sum_w       (sum_w),
      .sum_t       (sum_t),
      .sum_q       (sum_q),
      .sum_p       (sum_p),
      .sum_r       (sum_r),
      .sum_v       (sum_v),
      .add_valid   (acc_add_valid),
      .add_column  (prod_column),
      .add_value   (product),
      .multiplying (multiplying),
      .lane_valid  (solve_lane_valid),
      .lane_a      (solve_lane_a),
      .lane_b      (solve_lane_b),
      .lane_column (solve_lane_column),
      .busy        (busy),
      .done        (done),
      .result_valid(result_valid),
      .result      (result),
      .clamped     (solve_clamped)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) sat <= 1'b0;
    else sat <= full_drop || solve_clamped;
  end

endmodule

// Solve of the frame fit: cross sums, mantissa terms and the slope, in a fixed program.
module eu_loop_fit_solve (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               solve_req,
    input  logic        [13:0] count       [2],
    input  logic        [31:0] sum_w       [2],
    input  logic        [47:0] sum_t       [2],
    input  logic        [79:0] sum_q       [2],
    input  logic        [63:0] sum_p       [2],
    input  logic        [79:0] sum_r       [2],
    input  logic        [63:0] sum_v       [2],
    input  logic               add_valid   [2],  // products for the solve
    input  logic        [ 2:0] add_column  [2],
    input  logic signed [33:0] add_value   [2],
    output logic               multiplying,      // the lanes belong to the solve
    output logic               lane_valid  [2],
    output logic signed [16:0] lane_a      [2],
    output logic signed [16:0] lane_b      [2],
    output logic        [ 2:0] lane_column [2],
    output logic               busy,
    output logic               done,
    output logic               result_valid,
    output logic signed [39:0] result,
    output logic               clamped           // the result is clamped, with done
);

  localparam int unsigned INT_W = 40;
  localparam int unsigned BLOCK_W = 16;
  localparam int unsigned OPERAND_W = BLOCK_W + 1;
  localparam int unsigned COUNT_W = 14;
  localparam int unsigned COUNT_MIN = 3;  // fewest samples of a contributing part

  // Operands in 16-bit blocks
  localparam logic [2:0] W_BLOCKS = 3'd2;  // 26 bits
  localparam logic [2:0] T_BLOCKS = 3'd3;  // 47 bits
  localparam logic [2:0] Q_BLOCKS = 3'd5;  // 68 bits
  localparam logic [2:0] P_BLOCKS = 3'd4;  // 58 bits, signed
  localparam logic [2:0] R_BLOCKS = 3'd5;  // 79 bits, signed
  localparam logic [2:0] V_BLOCKS = 3'd4;  // 56 bits
  localparam logic [2:0] U_BLOCKS = 3'd6;  // 82 bits
  localparam logic [2:0] MANT_BLOCKS = 3'd2;
  localparam logic [2:0] TERM_BLOCKS = 3'd4;
  localparam logic [2:0] ONE_BLOCK = 3'd1;
  localparam int unsigned ACC_BLOCKS = 7;  // 106 bits, signed
  localparam int unsigned ACC_BITS = BLOCK_W * ACC_BLOCKS;

  localparam int unsigned MANT_W = 32;
  localparam int unsigned TERM_W = 2 * MANT_W;
  localparam int unsigned EXP_W = 12;
  localparam int unsigned SHIFT_W = EXP_W + 2;
  localparam int unsigned QUO_W = MANT_W + 1;
  localparam int unsigned WINDOW_W = 3 * BLOCK_W;
  localparam logic signed [EXP_W-1:0] EXP_ZERO = -EXP_W'(256);
  localparam logic signed [EXP_W-1:0] EXP_ONE = -EXP_W'(MANT_W - 1);
  localparam logic [MANT_W-1:0] MANT_ONE = {1'b1, {(MANT_W - 1) {1'b0}}};
  localparam int unsigned RESULT_SHIFT = 10;  // 2^22 per sample against the 2^32 quotient
  localparam int unsigned ROUND_W = QUO_W + 3;
  localparam logic signed [SHIFT_W-1:0] RIGHT_SHIFT_MAX = SHIFT_W'(QUO_W + 1);
  localparam logic signed [SHIFT_W-1:0] LEFT_SHIFT_MAX = SHIFT_W'(INT_W - QUO_W);

  localparam int unsigned WAIT_CYCLES = 20;  // last sample's products land and settle
  localparam int unsigned SETTLE_CYCLES = 10;
  localparam int unsigned TIMER_W = 7;  // also counts the divider's cycles
  localparam int unsigned PC_W = 7;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [EXP_W-1:0] exponent_t;

  typedef enum logic [3:0] {
    SRC_W,
    SRC_T,
    SRC_Q,
    SRC_P,
    SRC_R,
    SRC_V,
    SRC_COUNT,
    SRC_U,
    SRC_MANT_N,
    SRC_MANT_D,
    SRC_MANT_H,
    SRC_ALPHA,
    SRC_BETA,
    SRC_SIGN,
    SRC_CONTRIB
  } source_e;

  typedef enum logic [3:0] {
    OP_WAIT,
    OP_ZERO,
    OP_MUL,
    OP_SETTLE,
    OP_ABS,
    OP_NORM,
    OP_STORE,
    OP_ALIGN,
    OP_DIV,
    OP_ROUND,
    OP_FINISH
  } op_kind_e;

  typedef enum logic [2:0] {
    DST_N,
    DST_D,
    DST_H,
    DST_U,
    DST_ALPHA,
    DST_BETA,
    DST_A,
    DST_B
  } dest_e;

  typedef struct packed {
    op_kind_e   kind;
    source_e    src_a;
    logic       part_a;
    logic [2:0] blocks_a;
    source_e    src_b;
    logic       part_b;
    logic [2:0] blocks_b;
    logic       negate;
    dest_e      dest;
    logic       part;
  } op_t;

  localparam op_t OP_NONE = '{
      kind: OP_WAIT,
      src_a: SRC_W,
      part_a: 1'b0,
      blocks_a: 3'd0,
      src_b: SRC_W,
      part_b: 1'b0,
      blocks_b: 3'd0,
      negate: 1'b0,
      dest: DST_N,
      part: 1'b0
  };

  // PROGRAM
  function automatic op_t simple(input op_kind_e kind, input dest_e dest, input logic part);
    op_t entry;
    entry = OP_NONE;
    entry.kind = kind;
    entry.dest = dest;
    entry.part = part;
    return entry;
  endfunction

  function automatic op_t multiply(
      input source_e src_a, input logic part_a, input logic [2:0] blocks_a, input source_e src_b,
      input logic part_b, input logic [2:0] blocks_b, input logic negate);
    op_t entry;
    entry = OP_NONE;
    entry.kind = OP_MUL;
    entry.src_a = src_a;
    entry.part_a = part_a;
    entry.blocks_a = blocks_a;
    entry.src_b = src_b;
    entry.part_b = part_b;
    entry.blocks_b = blocks_b;
    entry.negate = negate;
    return entry;
  endfunction

  localparam logic [PC_W-1:0] PC_PART = 7'd16;  // program steps of one part's cross sums
  localparam logic [PC_W-1:0] PC_PARTS_END = 7'd32;
  localparam logic [PC_W-1:0] PC_TERMS = 7'd41;
  localparam logic [PC_W-1:0] PC_TERMS_END = 7'd56;

  logic [PC_W-1:0] pc;
  op_t             op;
  logic            op_part;
  logic [PC_W-1:0] part_pc;
  logic [     3:0] term_pc;
  logic            term_part;
  logic            term_beta;

  assign op_part   = pc > PC_PART && pc <= PC_PARTS_END;
  assign part_pc   = op_part ? pc - PC_PART : pc;
  assign term_pc   = 4'(pc - PC_TERMS);
  assign term_part = term_pc[3];
  assign term_beta = term_pc[2];

  always_comb begin
    op = OP_NONE;
    if (pc <= PC_PARTS_END) begin
      case (part_pc)
        7'd0: op = simple(OP_WAIT, DST_N, 1'b0);
        7'd1, 7'd8, 7'd13: op = simple(OP_ZERO, DST_N, op_part);
        7'd2: op = multiply(SRC_W, op_part, W_BLOCKS, SRC_R, op_part, R_BLOCKS, 1'b0);
        7'd3: op = multiply(SRC_T, op_part, T_BLOCKS, SRC_P, op_part, P_BLOCKS, 1'b1);
        7'd4, 7'd6, 7'd11, 7'd15: op = simple(OP_SETTLE, DST_N, op_part);
        7'd5: op = simple(OP_ABS, DST_N, op_part);
        7'd7: op = simple(OP_NORM, DST_N, op_part);
        7'd9: op = multiply(SRC_W, op_part, W_BLOCKS, SRC_Q, op_part, Q_BLOCKS, 1'b0);
        7'd10: op = multiply(SRC_T, op_part, T_BLOCKS, SRC_T, op_part, T_BLOCKS, 1'b1);
        7'd12: op = simple(OP_NORM, DST_D, op_part);
        7'd14: op = multiply(SRC_W, op_part, W_BLOCKS, SRC_V, op_part, V_BLOCKS, 1'b0);
        default: op = simple(OP_STORE, DST_U, op_part);
      endcase
    end else if (pc >= PC_TERMS && pc <= PC_TERMS_END) begin
      case (term_pc[1:0])
        2'd0: op = simple(OP_ZERO, DST_N, term_part);
        2'd1:
        op = term_beta ?
            multiply(SRC_MANT_D, term_part, MANT_BLOCKS, SRC_MANT_H, term_part, MANT_BLOCKS, 1'b0) :
            multiply(SRC_MANT_N, term_part, MANT_BLOCKS, SRC_MANT_H, term_part, MANT_BLOCKS, 1'b0);
        2'd2: op = simple(OP_SETTLE, DST_N, term_part);
        default: op = simple(OP_STORE, term_beta ? DST_BETA : DST_ALPHA, term_part);
      endcase
    end else begin
      case (pc)
        7'd33, 7'd37, 7'd58, 7'd65: op = simple(OP_ZERO, DST_N, 1'b0);
        7'd34: op = multiply(SRC_U, 1'b1, U_BLOCKS, SRC_COUNT, 1'b0, ONE_BLOCK, 1'b0);
        7'd38: op = multiply(SRC_U, 1'b0, U_BLOCKS, SRC_COUNT, 1'b1, ONE_BLOCK, 1'b0);
        7'd35, 7'd39, 7'd61, 7'd63, 7'd68: op = simple(OP_SETTLE, DST_N, 1'b0);
        7'd36: op = simple(OP_NORM, DST_H, 1'b0);
        7'd40: op = simple(OP_NORM, DST_H, 1'b1);
        7'd57: op = simple(OP_ALIGN, DST_N, 1'b0);
        7'd59: op = multiply(SRC_ALPHA, 1'b0, TERM_BLOCKS, SRC_SIGN, 1'b0, ONE_BLOCK, 1'b0);
        7'd60: op = multiply(SRC_ALPHA, 1'b1, TERM_BLOCKS, SRC_SIGN, 1'b1, ONE_BLOCK, 1'b0);
        7'd62: op = simple(OP_ABS, DST_A, 1'b0);
        7'd64: op = simple(OP_NORM, DST_A, 1'b0);
        7'd66: op = multiply(SRC_BETA, 1'b0, TERM_BLOCKS, SRC_CONTRIB, 1'b0, ONE_BLOCK, 1'b0);
        7'd67: op = multiply(SRC_BETA, 1'b1, TERM_BLOCKS, SRC_CONTRIB, 1'b1, ONE_BLOCK, 1'b0);
        7'd69: op = simple(OP_NORM, DST_B, 1'b0);
        7'd70: op = simple(OP_DIV, DST_N, 1'b0);
        7'd71: op = simple(OP_ROUND, DST_N, 1'b0);
        default: op = simple(OP_FINISH, DST_N, 1'b0);
      endcase
    end
  end

  // CONTROL
  logic [TIMER_W-1:0] timer;
  logic [        2:0] mul_i;
  logic [        2:0] mul_j;
  logic               mul_last;
  logic               op_last;
  logic               solve_start;
  logic               div_done;

  assign solve_start = solve_req && !busy && !clear;
  assign multiplying = busy && op.kind == OP_MUL;
  assign mul_last = mul_j == op.blocks_b - 3'd1 && mul_i + 3'd2 >= op.blocks_a;

  always_comb begin
    case (op.kind)
      OP_WAIT: op_last = timer == TIMER_W'(WAIT_CYCLES - 1);
      OP_SETTLE: op_last = timer == TIMER_W'(SETTLE_CYCLES - 1);
      OP_MUL: op_last = mul_last;
      OP_ABS, OP_NORM, OP_ALIGN: op_last = timer == TIMER_W'(1);
      OP_DIV: op_last = div_done;
      default: op_last = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy  <= 1'b0;
      pc    <= '0;
      timer <= '0;
      mul_i <= '0;
      mul_j <= '0;
    end else if (solve_start) begin
      busy  <= 1'b1;
      pc    <= '0;
      timer <= '0;
      mul_i <= '0;
      mul_j <= '0;
    end else if (busy) begin
      if (op_last) begin
        pc    <= pc + 1'b1;
        timer <= '0;
        mul_i <= '0;
        mul_j <= '0;
        if (op.kind == OP_FINISH) busy <= 1'b0;
      end else begin
        timer <= timer + 1'b1;
        if (op.kind == OP_MUL) begin
          if (mul_i + 3'd2 >= op.blocks_a) begin
            mul_i <= '0;
            mul_j <= mul_j + 1'b1;
          end else begin
            mul_i <= mul_i + 3'd2;
          end
        end
      end
    end
  end

  // OPERANDS
  function automatic operand_t unsigned_block(input logic [BLOCK_W-1:0] block);
    return operand_t'({1'b0, block});
  endfunction

  function automatic operand_t signed_block(input logic [BLOCK_W-1:0] block);
    return operand_t'({block[BLOCK_W-1], block});
  endfunction

  logic [16*V_BLOCKS-1:0] noise[2];  // max(V, n)
  logic [16*U_BLOCKS-1:0] noise_weight[2];
  logic [MANT_W-1:0] mant_n[2];
  logic [MANT_W-1:0] mant_d[2];
  logic [MANT_W-1:0] mant_h[2];
  logic [MANT_W-1:0] mant_h_used[2];
  logic [TERM_W-1:0] alpha[2];  // numerator terms, shifted in place to align
  logic [TERM_W-1:0] beta[2];
  logic neg_n[2];
  logic contrib[2];
  logic both;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      if (sum_v[k][16*V_BLOCKS-1:COUNT_W] == '0 && sum_v[k][COUNT_W-1:0] < count[k])
        noise[k] = (16 * V_BLOCKS)'(count[k]);
      else noise[k] = sum_v[k];
      mant_h_used[k] = both ? mant_h[k] : MANT_ONE;
    end
  end

  function automatic operand_t solve_operand(input source_e src, input logic part,
                                             input logic [2:0] index);
    logic [BLOCK_W-1:0] block;
    logic top_signed;
    top_signed = 1'b0;
    block = '0;
    case (src)
      SRC_W: block = sum_w[part][index[0]*BLOCK_W+:BLOCK_W];
      SRC_T: block = index < T_BLOCKS ? sum_t[part][index*BLOCK_W+:BLOCK_W] : '0;
      SRC_Q: block = index < Q_BLOCKS ? sum_q[part][index*BLOCK_W+:BLOCK_W] : '0;
      SRC_P: begin
        block = index < P_BLOCKS ? sum_p[part][index*BLOCK_W+:BLOCK_W] : '0;
        top_signed = index == P_BLOCKS - 3'd1;
      end
      SRC_R: begin
        block = index < R_BLOCKS ? sum_r[part][index*BLOCK_W+:BLOCK_W] : '0;
        top_signed = index == R_BLOCKS - 3'd1;
      end
      SRC_V: block = index < V_BLOCKS ? noise[part][index*BLOCK_W+:BLOCK_W] : '0;
      SRC_COUNT: block = BLOCK_W'(count[part]);
      SRC_U: block = index < U_BLOCKS ? noise_weight[part][index*BLOCK_W+:BLOCK_W] : '0;
      SRC_MANT_N: block = mant_n[part][index[0]*BLOCK_W+:BLOCK_W];
      SRC_MANT_D: block = mant_d[part][index[0]*BLOCK_W+:BLOCK_W];
      SRC_MANT_H: block = mant_h_used[part][index[0]*BLOCK_W+:BLOCK_W];
      SRC_ALPHA: block = alpha[part][index[1:0]*BLOCK_W+:BLOCK_W];
      SRC_BETA: block = beta[part][index[1:0]*BLOCK_W+:BLOCK_W];
      SRC_SIGN: begin
        block = contrib[part] ? (neg_n[part] ? '1 : BLOCK_W'(1)) : '0;
        top_signed = 1'b1;
      end
      default: block = BLOCK_W'(contrib[part]);
    endcase
    return top_signed ? signed_block(block) : unsigned_block(block);
  endfunction

  // Both lanes multiply by the same block of the second operand
  operand_t operand_b;

  assign operand_b = solve_operand(op.src_b, op.part_b, mul_j);

  always_comb begin
    logic [2:0] index_a;
    for (int lane = 0; lane < 2; lane++) begin
      index_a = mul_i + 3'(lane);
      lane_valid[lane] = multiplying && index_a < op.blocks_a;
      lane_a[lane] = solve_operand(op.src_a, op.part_a, index_a);
      if (op.negate) lane_a[lane] = -lane_a[lane];
      lane_b[lane] = operand_b;
      lane_column[lane] = index_a + mul_j;
    end
  end

  // PRODUCT ACCUMULATOR
  logic [ACC_BITS-1:0] acc;
  logic [ACC_BITS-1:0] acc_banks     [1];
  logic                acc_settled;
  logic                acc_zero;
  logic                acc_invert;
  logic                acc_increment;
  logic                acc_negative;

  assign acc = acc_banks[0];
  assign acc_zero = busy && op.kind == OP_ZERO;
  assign acc_negative = acc[ACC_BITS-1];
  assign acc_invert = busy && op.kind == OP_ABS && timer == '0 && acc_negative;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) acc_increment <= 1'b0;
    else acc_increment <= acc_invert;
  end

  eu_loop_fit_acc #(
      .BLOCKS (ACC_BLOCKS),
      .COLUMNS(ACC_BLOCKS - 1),
      .BANKS  (1)
  ) u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear || acc_zero),
      .invert    (acc_invert),
      .increment (acc_increment),
      .add_bank  (1'b0),
      .add_valid (add_valid),
      .add_column(add_column),
      .add_value (add_value),
      .value     (acc_banks),
      .settled   (acc_settled)
  );

  // Read by the checker only
  logic acc_read;
  logic sums_read;
  logic unused_checked;

  assign acc_read = busy && (op.kind == OP_STORE || (op.kind inside {OP_NORM, OP_ABS} && timer == '0));
  assign sums_read = busy && op.kind == OP_MUL && pc <= PC_PARTS_END;
  assign unused_checked = ^{acc_read, acc_settled, sums_read};

  // NORMALISATION
  // The first cycle picks the top nonzero block and the two below it, the
  // second shifts out the leading zeros of that block.
  logic      [WINDOW_W-1:0] norm_window;
  logic      [         2:0] norm_top;
  logic                     norm_empty;
  logic      [  MANT_W-1:0] norm_mant;
  exponent_t                norm_exp;

  always_ff @(posedge clk) begin
    if (busy && op.kind == OP_NORM && timer == '0) begin
      norm_empty  <= acc == '0;
      norm_top    <= '0;
      norm_window <= {acc[BLOCK_W-1:0], 32'h0000_0000};
      for (int b = 1; b < ACC_BLOCKS; b++) begin
        if (acc[b*BLOCK_W+:BLOCK_W] != '0) begin
          norm_top    <= 3'(b);
          norm_window <= b == 1 ? {acc[2*BLOCK_W-1:0], 16'h0000} : acc[(b-2)*BLOCK_W+:WINDOW_W];
        end
      end
    end
  end

  always_comb begin
    logic [4:0] lead;
    lead = 5'd15;
    for (int i = 0; i < BLOCK_W; i++) begin
      if (norm_window[WINDOW_W-BLOCK_W+i]) lead = 5'(BLOCK_W - 1 - i);
    end
    norm_mant = norm_empty ? '0 : MANT_W'((norm_window << lead) >> BLOCK_W);
    norm_exp = norm_empty ? EXP_ZERO : exponent_t'(BLOCK_W * norm_top) - exponent_t'(BLOCK_W) -
        exponent_t'(lead);
  end

  // FLOATING TERMS
  exponent_t              exp_n      [2];
  exponent_t              exp_d      [2];
  exponent_t              exp_h      [2];
  exponent_t              exp_h_used [2];
  exponent_t              exp_alpha  [2];
  exponent_t              exp_beta   [2];
  logic                   d_zero     [2];
  exponent_t              align_x;
  exponent_t              align_y;
  logic      [MANT_W-1:0] mant_a;
  logic      [MANT_W-1:0] mant_b;
  exponent_t              exp_a;
  exponent_t              exp_b;
  logic                   neg_a;
  logic                   a_zero;
  logic                   norm_write;
  logic                   abs_write;

  assign norm_write = busy && op.kind == OP_NORM && timer == TIMER_W'(1);
  assign abs_write  = busy && op.kind == OP_ABS && timer == '0;

  always_comb begin
    for (int k = 0; k < 2; k++) contrib[k] = count[k] >= COUNT_W'(COUNT_MIN) && !d_zero[k];
    both = contrib[0] && contrib[1];
    for (int k = 0; k < 2; k++) exp_h_used[k] = both ? exp_h[k] : EXP_ONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      d_zero[0] <= 1'b1;
      d_zero[1] <= 1'b1;
    end else if (norm_write && op.dest == DST_D) begin
      d_zero[op.part] <= norm_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (abs_write) begin
      if (op.dest == DST_A) neg_a <= acc_negative;
      else neg_n[op.part] <= acc_negative;
    end

    if (norm_write) begin
      case (op.dest)
        DST_N:   {mant_n[op.part], exp_n[op.part]} <= {norm_mant, norm_exp};
        DST_D:   {mant_d[op.part], exp_d[op.part]} <= {norm_mant, norm_exp};
        DST_H:   {mant_h[op.part], exp_h[op.part]} <= {norm_mant, norm_exp};
        DST_A:   {mant_a, exp_a, a_zero} <= {norm_mant, norm_exp, norm_empty};
        default: {mant_b, exp_b} <= {norm_mant, norm_exp};
      endcase
    end

    if (busy && op.kind == OP_STORE) begin
      case (op.dest)
        DST_U: noise_weight[op.part] <= acc[16*U_BLOCKS-1:0];
        DST_ALPHA: exp_alpha[op.part] <= exp_n[op.part] + exp_h_used[op.part];
        default: exp_beta[op.part] <= exp_d[op.part] + exp_h_used[op.part];
      endcase
    end
  end

  // ALIGNMENT
  function automatic logic [TERM_W-1:0] shift_down(input logic [TERM_W-1:0] term,
                                                   input exponent_t distance);
    if (distance < 0 || distance >= exponent_t'(TERM_W)) return '0;
    return term >> distance;
  endfunction

  // The terms are shifted in place
  always_ff @(posedge clk) begin
    if (busy && op.kind == OP_STORE && op.dest == DST_ALPHA) alpha[op.part] <= acc[TERM_W-1:0];
    if (busy && op.kind == OP_STORE && op.dest == DST_BETA) beta[op.part] <= acc[TERM_W-1:0];

    if (busy && op.kind == OP_ALIGN) begin
      exponent_t top_x;
      exponent_t top_y;
      if (both) begin
        top_x = exp_alpha[0] > exp_alpha[1] ? exp_alpha[0] : exp_alpha[1];
        top_y = exp_beta[0] > exp_beta[1] ? exp_beta[0] : exp_beta[1];
      end else begin
        top_x = contrib[0] ? exp_alpha[0] : exp_alpha[1];
        top_y = contrib[0] ? exp_beta[0] : exp_beta[1];
      end
      align_x <= top_x;
      align_y <= top_y;

      // One part a cycle, to keep to two shifters
      alpha[timer[0]] <= shift_down(alpha[timer[0]], top_x - exp_alpha[timer[0]]);
      beta[timer[0]] <= shift_down(beta[timer[0]], top_y - exp_beta[timer[0]]);
    end
  end

  // DIVISION
  logic [QUO_W-1:0] quotient;
  logic [MANT_W-1:0] div_remainder;
  logic div_busy;
  logic div_start;

  assign div_start = busy && op.kind == OP_DIV && timer == '0;

  eu_div_iter #(
      .NUM_W  (TERM_W),
      .DEN_W  (MANT_W),
      .QUO_W  (QUO_W),
      .SLICE_W(32)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .num      ({mant_a, {MANT_W{1'b0}}}),
      .den      (mant_b),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (quotient),
      .remainder(div_remainder)
  );

  logic unused_div;

  assign unused_div = ^{div_remainder, div_busy};

  // ROUNDING
  logic signed [SHIFT_W-1:0] result_shift;
  logic        [  INT_W-1:0] magnitude;
  logic                      over;

  // The shift is formed while the divider runs, to keep it out of the rounding stage
  always_ff @(posedge clk) begin
    if (busy && op.kind == OP_DIV) begin
      result_shift <= SHIFT_W'(exp_a) + SHIFT_W'(align_x) - SHIFT_W'(exp_b) - SHIFT_W'(align_y) -
          SHIFT_W'(RESULT_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (busy && op.kind == OP_ROUND) begin
      over      <= 1'b0;
      magnitude <= '0;
      if (result_shift > LEFT_SHIFT_MAX) begin
        over <= 1'b1;
      end else if (result_shift >= 0) begin
        magnitude <= INT_W'(quotient) << result_shift;
      end else if (result_shift >= -RIGHT_SHIFT_MAX) begin
        logic [ROUND_W-1:0] half;
        logic [ROUND_W-1:0] rounded;
        half = ROUND_W'(1) << (-result_shift - 1);
        rounded = (ROUND_W'(quotient) + half) >> (-result_shift);
        magnitude <= INT_W'(rounded);
      end
    end
  end

  // RESULT
  localparam logic [INT_W-1:0] MAG_POS_MAX = {1'b0, {(INT_W - 1) {1'b1}}};
  localparam logic [INT_W-1:0] MAG_NEG_MAX = {1'b1, {(INT_W - 1) {1'b0}}};

  logic finish;
  logic clamp;

  assign clamped = finish && clamp;

  assign finish = busy && op.kind == OP_FINISH;
  assign clamp = (contrib[0] || contrib[1]) && !a_zero &&
      (over || magnitude > (neg_a ? MAG_NEG_MAX : MAG_POS_MAX));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      done         <= 1'b0;
      result_valid <= 1'b0;
      result       <= '0;
    end else begin
      done <= finish;
      if (solve_start) begin
        result_valid <= 1'b0;
        result       <= '0;
      end else if (finish) begin
        result_valid <= contrib[0] || contrib[1];
        if (!(contrib[0] || contrib[1]) || a_zero) result <= '0;
        else if (clamp) result <= neg_a ? -$signed(MAG_NEG_MAX) : $signed(MAG_POS_MAX);
        else result <= neg_a ? -$signed(magnitude) : $signed(magnitude);
      end
    end
  end

endmodule

// Ranging sequencer sharing one multiplier, adder and divider between DS-TWR and single-sided ToF.
module eu_tsr_range
  import eu_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          eu_range_if.range rng
);

  localparam int unsigned PRODUCT_W = 2 * TS_W;
  localparam int unsigned NUM_W = PRODUCT_W;  // numerator magnitude, below 2^80
  localparam int unsigned DEN_W = TS_W + 2;
  localparam int unsigned ROUND_BITS = FRAC_W + 1;  // 2^-6 unit and the rounding bit
  localparam int unsigned QUO_W = TOF_W + 1;  // quotient before rounding
  localparam int unsigned DIV_NUM_W = NUM_W + ROUND_BITS;
  localparam int unsigned CHECK_SHIFT = QUO_W - ROUND_BITS;
  localparam int unsigned OFFSET_SHIFT = 16;  // clock offset in 2^-16 ppm
  localparam logic [TS_W-1:0] PPM_SCALE = TS_W'(1_000_000);
  // Single-sided ToF = ((R - D) 2^16 10^6 + D offset) / (2^17 10^6) in time units
  localparam logic [DEN_W-1:0] SS_DEN = DEN_W'(64'd131_072_000_000);
  localparam tof_t TOF_MAX = {1'b0, {(TOF_W - 1) {1'b1}}};
  localparam tof_t TOF_MIN = {1'b1, {(TOF_W - 1) {1'b0}}};
  localparam logic [QUO_W-1:0] TOF_SPAN = QUO_W'(1) << (TOF_W - 1);  // 2^31
  localparam int unsigned DIV_SLICE_W = 32;

  typedef enum logic [3:0] {
    S_IDLE,
    S_DEN_FIRST,
    S_DEN_SECOND,
    S_DEN_TOTAL,
    S_DELTA,
    S_PRODUCTS,
    S_NUMERATOR,
    S_CHECK,
    S_DIVIDE,
    S_ROUND,
    S_RESPOND
  } state_e;

  state_e state;
  logic   step_go;  // first cycle of a state
  logic   pass_ss;  // 0 DS-TWR, 1 single-sided
  logic   want_ss;

  // REQUEST COPY
  ts_t ra, rb, da, db, r, d;
  ts_t offset_mag;
  logic offset_neg;
  logic [CLOCK_OFFSET_W-1:0] offset_abs;  // 2^31 for the most negative offset

  assign offset_abs = rng.clock_offset[CLOCK_OFFSET_W-1] ? -rng.clock_offset : rng.clock_offset;

  always_ff @(posedge clk) begin
    if (rng.req_valid && rng.req_ready) begin
      ra         <= rng.ra;
      rb         <= rng.rb;
      da         <= rng.da;
      db         <= rng.db;
      r          <= rng.r;
      d          <= rng.d;
      offset_neg <= rng.clock_offset[CLOCK_OFFSET_W-1];
      offset_mag <= TS_W'(offset_abs);
    end
  end

  // SHARED UNITS
  logic                 alu_start;
  logic                 alu_subtract;
  logic [PRODUCT_W-1:0] alu_a;
  logic [PRODUCT_W-1:0] alu_b;
  logic                 alu_busy;
  logic                 alu_done;
  logic [  PRODUCT_W:0] alu_result;
  logic                 alu_negative;

  logic                 mul_valid;
  ts_t                  mul_a;
  ts_t                  mul_b;
  logic                 mul_out_valid;
  logic [PRODUCT_W-1:0] mul_product;

  logic                 div_start;
  logic [DIV_NUM_W-1:0] div_num;
  logic [    DEN_W-1:0] div_den;
  logic                 div_busy;
  logic                 div_done;
  logic [    QUO_W-1:0] div_quotient;
  logic [    DEN_W-1:0] div_remainder;

  eu_tsr_range_alu #(
      .OPERAND_W(PRODUCT_W)
  ) u_alu (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (alu_start),
      .subtract(alu_subtract),
      .a       (alu_a),
      .b       (alu_b),
      .busy    (alu_busy),
      .done    (alu_done),
      .result  (alu_result),
      .negative(alu_negative)
  );

  eu_tsr_mul u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mul_valid),
      .in_a       (mul_a),
      .in_b       (mul_b),
      .out_valid  (mul_out_valid),
      .out_product(mul_product)
  );

  eu_div_iter #(
      .NUM_W  (DIV_NUM_W),
      .DEN_W  (DEN_W),
      .QUO_W  (QUO_W),
      .SLICE_W(DIV_SLICE_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .num      (div_num),
      .den      (div_den),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // WORKING VALUES
  logic [       TS_W:0] pair_sum;  // Ra + Rb
  logic [    DEN_W-1:0] ds_den;
  ts_t                  delta_mag;  // |R - D|
  logic                 delta_neg;
  logic                 product_count;
  logic                 issue_second;
  logic [    NUM_W-1:0] num_mag;
  logic                 num_neg;
  logic                 too_wide;  // quotient would not fit QUO_W bits
  logic [PRODUCT_W-1:0] first_product;
  logic [PRODUCT_W-1:0] second_product;

  // OPERAND SELECTION
  always_comb begin
    alu_subtract = 1'b0;
    alu_a = '0;
    alu_b = '0;
    case (state)
      S_DEN_FIRST: begin
        alu_a = PRODUCT_W'(ra);
        alu_b = PRODUCT_W'(rb);
      end
      S_DEN_SECOND: begin
        alu_a = PRODUCT_W'(da);
        alu_b = PRODUCT_W'(db);
      end
      S_DEN_TOTAL: begin
        alu_a = PRODUCT_W'(pair_sum);
        alu_b = PRODUCT_W'(alu_result);
      end
      S_DELTA: begin
        alu_subtract = 1'b1;
        alu_a = PRODUCT_W'(r);
        alu_b = PRODUCT_W'(d);
      end
      S_NUMERATOR: begin
        alu_subtract = !pass_ss || delta_neg != offset_neg;
        alu_a = pass_ss ? first_product << OFFSET_SHIFT : first_product;
        alu_b = second_product;
      end
      S_CHECK: begin
        alu_subtract = 1'b1;
        alu_a = num_mag >> CHECK_SHIFT;
        alu_b = PRODUCT_W'(div_den);
      end
      default: ;
    endcase
  end

  assign alu_start = step_go && (state == S_DEN_FIRST || state == S_DEN_SECOND ||
      state == S_DEN_TOTAL || state == S_DELTA || state == S_NUMERATOR || state == S_CHECK);

  assign mul_valid = (step_go && state == S_PRODUCTS) || issue_second;
  assign mul_a = pass_ss ? (issue_second ? d : delta_mag) : (issue_second ? da : ra);
  assign mul_b = pass_ss ? (issue_second ? offset_mag : PPM_SCALE) : (issue_second ? db : rb);

  assign div_start = step_go && state == S_DIVIDE;
  assign div_num = {num_mag, ROUND_BITS'(0)};
  assign div_den = pass_ss ? SS_DEN : ds_den;

  // ROUNDING AND SATURATION
  // The quotient carries one bit below the 2^-6 unit, so adding one and
  // dropping it rounds half away from zero on the magnitude.
  logic [QUO_W-1:0] rounded;
  logic             fits;
  logic             den_zero;
  tof_t             tof;
  logic             overflow;

  always_comb begin
    rounded  = QUO_W'(({1'b0, div_quotient} + 1'b1) >> 1);
    fits     = num_neg ? rounded <= TOF_SPAN : rounded < TOF_SPAN;
    den_zero = !pass_ss && ds_den == '0;
    overflow = !den_zero && (too_wide || !fits);
    if (den_zero) tof = '0;
    else if (overflow) tof = num_neg ? TOF_MIN : TOF_MAX;
    else tof = num_neg ? -tof_t'(rounded) : tof_t'(rounded);
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      step_go       <= 1'b0;
      pass_ss       <= 1'b0;
      want_ss       <= 1'b0;
      product_count <= 1'b0;
      issue_second  <= 1'b0;
    end else begin
      step_go      <= 1'b0;
      issue_second <= 1'b0;
      case (state)
        S_IDLE: begin
          if (rng.req_valid) begin
            want_ss <= rng.req_ss;
            pass_ss <= !rng.req_ds;
            step_go <= rng.req_ds || rng.req_ss;
            state   <= rng.req_ds ? S_DEN_FIRST : rng.req_ss ? S_DELTA : S_RESPOND;
          end
        end
        S_DEN_FIRST, S_DEN_SECOND, S_DEN_TOTAL, S_DELTA: begin
          if (alu_done) begin
            step_go <= 1'b1;
            state   <= state == S_DEN_FIRST ? S_DEN_SECOND :
                state == S_DEN_SECOND ? S_DEN_TOTAL : S_PRODUCTS;
          end
        end
        S_PRODUCTS: begin
          issue_second <= step_go;
          if (mul_out_valid) begin
            product_count <= !product_count;
            if (product_count) begin
              step_go <= 1'b1;
              state   <= S_NUMERATOR;
            end
          end
        end
        S_NUMERATOR, S_CHECK: begin
          if (alu_done) begin
            step_go <= 1'b1;
            state   <= state == S_NUMERATOR ? S_CHECK : S_DIVIDE;
          end
        end
        S_DIVIDE: begin
          if (div_done) state <= S_ROUND;
        end
        S_ROUND: begin
          pass_ss <= 1'b1;
          step_go <= !pass_ss && want_ss;
          state   <= !pass_ss && want_ss ? S_DELTA : S_RESPOND;
        end
        S_RESPOND: begin
          if (rng.resp_ready) state <= S_IDLE;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // STEP RESULTS
  always_ff @(posedge clk) begin
    if (state == S_DEN_FIRST && alu_done) pair_sum <= alu_result[TS_W:0];
    if (state == S_DEN_TOTAL && alu_done) ds_den <= alu_result[DEN_W-1:0];
    if (state == S_DELTA && alu_done) begin
      delta_mag <= alu_result[TS_W-1:0];
      delta_neg <= alu_negative;
    end
    if (state == S_PRODUCTS && mul_out_valid) begin
      if (product_count) second_product <= mul_product;
      else first_product <= mul_product;
    end
    if (state == S_NUMERATOR && alu_done) begin
      num_mag <= alu_result[NUM_W-1:0];
      num_neg <= pass_ss ? delta_neg ^ alu_negative : alu_negative;
    end
    if (state == S_CHECK && alu_done) too_wide <= !alu_negative;
  end

  // RESULTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rng.ds_valid    <= 1'b0;
      rng.ds_zero     <= 1'b0;
      rng.ds_overflow <= 1'b0;
      rng.ds_tof      <= '0;
      rng.ss_valid    <= 1'b0;
      rng.ss_overflow <= 1'b0;
      rng.ss_tof      <= '0;
    end else if (rng.req_valid && rng.req_ready) begin
      rng.ds_valid    <= 1'b0;
      rng.ds_zero     <= 1'b0;
      rng.ds_overflow <= 1'b0;
      rng.ds_tof      <= '0;
      rng.ss_valid    <= 1'b0;
      rng.ss_overflow <= 1'b0;
      rng.ss_tof      <= '0;
    end else if (state == S_ROUND && !pass_ss) begin
      rng.ds_valid    <= !den_zero;
      rng.ds_zero     <= den_zero;
      rng.ds_overflow <= overflow;
      rng.ds_tof      <= tof;
    end else if (state == S_ROUND) begin
      rng.ss_valid    <= 1'b1;
      rng.ss_overflow <= overflow;
      rng.ss_tof      <= tof;
    end
  end

  assign rng.req_ready  = state == S_IDLE;
  assign rng.resp_valid = state == S_RESPOND;

  // UNUSED
  logic [DEN_W-1:0] unused_remainder;
  logic             unused_bits;

  assign unused_remainder = div_remainder;
  assign unused_bits      = alu_busy || div_busy || alu_result[PRODUCT_W];

endmodule

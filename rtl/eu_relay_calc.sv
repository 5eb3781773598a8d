// Shared scaled multiplier that forms the products of the relay comparisons.
module eu_relay_calc
  import eu_pkg::*;
  import eu_relay_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,        // the group before the reads
    input  logic                                    finish,       // the group after the reads
    input  logic       [$clog2(ACC_SYMS_MAX+1)-1:0] acc_syms,
    input  logic       [              CODE_IDX_W:0] weight,
    input  logic       [          STS_PULSES_W-1:0] pulses,
    input  power_t                                  pre_peak,
    input  power_t                                  pre_fp,
    input  power_t                                  sts_peak,
    input  power_t                                  sts_fp,
    input  power_t                                  noise,
    input  power_t                                  pre_noise,
    input  logic       [                 RAW_W-1:0] at_power,
    input  logic       [                 RAW_W-1:0] nb_power,
    input  relay_cfg_t                              cfg,
    input  logic       [           STS_TAP_IDX_W:0] region_taps,
    input  logic       [                 RAW_W-1:0] energy,
    output scaled_t    [                 STEPS-1:0] slot,
    output logic                                    busy
);

  typedef enum logic [1:0] {
    PHASE_SELECT,
    PHASE_OPERANDS,
    PHASE_PRODUCT,
    PHASE_ROUND
  } phase_e;

  localparam logic [RAW_W-1:0] ONE = RAW_W'(1);

  logic                running;
  logic   [STEP_W-1:0] step;
  phase_e              phase;
  logic   [STEP_W-1:0] last_step;

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      step      <= '0;
      phase     <= PHASE_SELECT;
      last_step <= '0;
    end else if (!running) begin
      if (start || finish) begin
        running   <= 1'b1;
        step      <= start ? STEP_W'(SLOT_Q) : STEP_W'(SLOT_B_AT);
        last_step <= start ? STEP_W'(SLOT_FIRST_LAST) : STEP_W'(SLOT_ENERGY);
        phase     <= PHASE_SELECT;
      end
    end else begin
      case (phase)
        PHASE_SELECT:   phase <= PHASE_OPERANDS;
        PHASE_OPERANDS: phase <= PHASE_PRODUCT;
        PHASE_PRODUCT:  phase <= PHASE_ROUND;
        default: begin
          phase <= PHASE_SELECT;
          if (step == last_step) begin
            running <= 1'b0;
          end else begin
            step <= step + STEP_W'(1);
          end
        end
      endcase
    end
  end

  assign busy = running;

  // OPERANDS
  logic    [ RAW_W-1:0] a_raw;
  logic    [ RAW_W-1:0] b_raw;
  logic                 a_from_slot;
  logic                 b_from_slot;
  logic    [STEP_W-1:0] a_slot;
  logic    [STEP_W-1:0] b_slot;
  logic    [ RAW_W-1:0] a_raw_q;
  logic    [ RAW_W-1:0] b_raw_q;
  logic                 a_from_slot_q;
  logic                 b_from_slot_q;
  scaled_t              a_slot_q;
  scaled_t              b_slot_q;

  always_comb begin
    a_raw       = '0;
    b_raw       = ONE;
    a_from_slot = 1'b0;
    b_from_slot = 1'b0;
    a_slot      = '0;
    b_slot      = '0;
    case (int'(step))
      SLOT_Q: begin
        a_raw = RAW_W'(acc_syms);
        b_raw = RAW_W'(weight);
      end
      SLOT_M2: begin
        a_raw = RAW_W'(pulses);
        b_raw = RAW_W'(pulses);
      end
      SLOT_Q2: begin
        a_from_slot = 1'b1;
        a_slot      = STEP_W'(SLOT_Q);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_Q);
      end
      SLOT_A_PEAK: begin
        a_raw       = RAW_W'(pre_peak);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_M2);
      end
      SLOT_B_PEAK: begin
        a_raw       = RAW_W'(sts_peak);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_Q2);
      end
      SLOT_A_FP: begin
        a_raw       = RAW_W'(pre_fp);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_M2);
      end
      SLOT_R_PEAK: begin
        a_raw       = RAW_W'(cfg.peak_frac);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_A_PEAK);
      end
      SLOT_PEAK: a_raw = RAW_W'(sts_peak);
      SLOT_T_GAIN: begin
        a_raw = RAW_W'(cfg.min_pnr);
        b_raw = RAW_W'(noise);
      end
      SLOT_T_ALIAS: begin
        a_raw = RAW_W'(cfg.alias_mult);
        b_raw = RAW_W'(noise);
      end
      SLOT_E_NOISE: begin
        a_raw = RAW_W'(cfg.early_mult);
        b_raw = RAW_W'(noise);
      end
      SLOT_E_LIMIT: begin
        a_from_slot = 1'b1;
        a_slot      = STEP_W'(SLOT_E_NOISE);
        b_raw       = RAW_W'(region_taps);
      end
      SLOT_F_NOISE: begin
        a_raw       = RAW_W'(noise);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_Q);
      end
      SLOT_N_PRE: begin
        a_raw = RAW_W'(pre_noise);
        b_raw = RAW_W'(pulses);
      end
      SLOT_R_FLOOR_NOISE: begin
        a_raw       = RAW_W'(cfg.floor_noise);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_N_PRE);
      end
      SLOT_F_SIDE: begin
        a_raw       = RAW_W'(noise);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_Q2);
      end
      SLOT_K_PRE: begin
        a_raw = RAW_W'(pre_peak);
        b_raw = RAW_W'(pulses);
      end
      SLOT_R_FLOOR_SIDE: begin
        a_raw       = RAW_W'(cfg.floor_side);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_K_PRE);
      end
      SLOT_D_LEVEL: begin
        a_raw = RAW_W'(pre_fp);
        b_raw = RAW_W'(sts_peak);
      end
      SLOT_D_NOISE: begin
        a_raw = RAW_W'(noise);
        b_raw = RAW_W'(pre_peak);
      end
      SLOT_D_LIMIT: begin
        a_raw       = RAW_W'(cfg.depth);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_D_NOISE);
      end
      SLOT_D_PULSES: begin
        a_raw = RAW_W'(pre_fp);
        b_raw = RAW_W'(pulses);
      end
      SLOT_D_PEAK: begin
        a_raw = RAW_W'(cfg.depth);
        b_raw = RAW_W'(pre_peak);
      end
      SLOT_G_SPACE: begin
        a_raw       = RAW_W'(cfg.space_mult);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_N_PRE);
      end
      SLOT_V_FP: a_raw = RAW_W'(sts_fp);
      SLOT_V_NOISE: begin
        a_raw = RAW_W'(cfg.depth);
        b_raw = RAW_W'(noise);
      end
      SLOT_MQ: begin
        a_raw       = RAW_W'(pulses);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_Q);
      end
      SLOT_G_PULSES: begin
        a_from_slot = 1'b1;
        a_slot      = STEP_W'(SLOT_G_SPACE);
        b_raw       = RAW_W'(pulses);
      end
      SLOT_B_AT: begin
        a_raw       = at_power;
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_Q2);
      end
      SLOT_R_LO: begin
        a_raw       = RAW_W'(cfg.power_lo);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_B_AT);
      end
      SLOT_R_HI: begin
        a_raw       = RAW_W'(cfg.power_hi);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_B_AT);
      end
      SLOT_AT_Q: begin
        a_raw       = at_power;
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_Q);
      end
      SLOT_NB_MQ: begin
        a_raw       = nb_power;
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_MQ);
      end
      SLOT_NB_BAR: begin
        a_from_slot = 1'b1;
        a_slot      = STEP_W'(SLOT_AT_Q);
        b_from_slot = 1'b1;
        b_slot      = STEP_W'(SLOT_G_PULSES);
      end
      default:   a_raw = energy;
    endcase
  end

  // The operands are picked in one cycle and normalized in the next, so the
  // wide multiplexer and the 64-bit normalizer sit in separate stages.
  always_ff @(posedge clk) begin
    if (running && phase == PHASE_SELECT) begin
      a_raw_q       <= a_raw;
      b_raw_q       <= b_raw;
      a_from_slot_q <= a_from_slot;
      b_from_slot_q <= b_from_slot;
      a_slot_q      <= slot[a_slot];
      b_slot_q      <= slot[b_slot];
    end
  end

  // MULTIPLY OR ADD, AND ROUND
  // The neighbour bar is the one sum: the sidelobe bar AT_Q * 2^SPACE_MARGIN
  // plus the noise bar G_PULSES / 16. The smaller operand is shifted to the
  // larger exponent and truncated, and the 17-bit sum is placed where
  // scale_product normalizes a product.
  scaled_t                    a_q;
  scaled_t                    b_q;
  logic        [2*MANT_W-1:0] product;
  logic signed [   EXP_W-1:0] exp_sum;
  logic                       adding;
  scaled_t                    greater;
  logic        [  MANT_W-1:0] lesser;
  logic signed [     EXP_W:0] exp_diff;
  logic        [  MANT_W-1:0] aligned;

  assign adding = int'(step) == SLOT_NB_BAR;

  always_comb begin
    exp_diff = (EXP_W + 1)'(a_q.e) - (EXP_W + 1)'(b_q.e);
    if (b_q.m == '0 || (a_q.m != '0 && exp_diff >= 0)) begin
      greater = a_q;
      lesser  = b_q.m;
    end else begin
      greater  = b_q;
      lesser   = a_q.m;
      exp_diff = -exp_diff;
    end
    aligned = (lesser == '0 || exp_diff >= (EXP_W + 1)'(MANT_W)) ? '0 : lesser >> exp_diff;
  end

  always_ff @(posedge clk) begin
    if (running && phase == PHASE_OPERANDS) begin
      a_q <= a_from_slot_q ? a_slot_q : scale_raw(a_raw_q);
      b_q <= b_from_slot_q ? b_slot_q : scale_raw(b_raw_q);
      if (adding) begin
        a_q <= scale_shift(a_slot_q, EXP_W'(cfg.space_margin));
        b_q <= scale_shift(b_slot_q, -EXP_W'(4));
      end
    end
    if (running && phase == PHASE_PRODUCT) begin
      if (adding) begin
        product <= {(MANT_W + 1)'(greater.m) + (MANT_W + 1)'(aligned), (MANT_W - 1)'(0)};
        exp_sum <= greater.e - EXP_W'(MANT_W - 1);
      end else begin
        product <= a_q.m * b_q.m;
        exp_sum <= a_q.e + b_q.e;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else if (running && phase == PHASE_ROUND) begin
      slot[step] <= scale_product(product, exp_sum);
    end
  end

  // The remaining thresholds are compared outside
  logic unused_cfg;

  assign unused_cfg = ^{cfg.fp_diff, cfg.early_len, cfg.early_guard, cfg.alias_guard,
      cfg.space_count, cfg.space_early, cfg.space_late};

endmodule

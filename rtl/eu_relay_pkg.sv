// Operand scaling and step order of the relay checker.
package eu_relay_pkg;
  import eu_pkg::*;

  // SCALED VALUES
  // A value is m * 2^e with m normalized to [2^15, 2^16), or zero when m is 0.
  localparam int unsigned MANT_W = 16;
  localparam int unsigned EXP_W = 10;
  localparam int unsigned RAW_W = 64;

  typedef struct packed {
    logic [MANT_W-1:0]       m;
    logic signed [EXP_W-1:0] e;
  } scaled_t;

  localparam scaled_t SCALED_ZERO = '{m: '0, e: '0};

  function automatic scaled_t scale_raw(logic [RAW_W-1:0] x);
    scaled_t       r;
    logic    [5:0] top;
    top = '0;
    for (int unsigned b = 0; b < RAW_W; b++) begin
      if (x[b]) top = 6'(b);
    end
    if (top >= 6'd15) begin
      r.m = MANT_W'(x >> (top - 6'd15));
    end else begin
      r.m = MANT_W'(x << (6'd15 - top));
    end
    r.e = EXP_W'($signed({1'b0, top})) - EXP_W'(15);
    return (x == '0) ? SCALED_ZERO : r;
  endfunction

  function automatic scaled_t scale_product(logic [2*MANT_W-1:0] p, logic signed [EXP_W-1:0] e);
    scaled_t r;
    if (p[2*MANT_W-1]) begin
      r.m = p[2*MANT_W-1:MANT_W];
      r.e = e + EXP_W'(MANT_W);
    end else begin
      r.m = p[2*MANT_W-2:MANT_W-1];
      r.e = e + EXP_W'(MANT_W - 1);
    end
    return (p == '0) ? SCALED_ZERO : r;
  endfunction

  function automatic scaled_t scale_shift(scaled_t a, logic signed [EXP_W-1:0] k);
    scaled_t r;
    r   = a;
    r.e = a.e + k;
    return (a.m == '0) ? SCALED_ZERO : r;
  endfunction

  function automatic logic scaled_less(scaled_t a, scaled_t b);
    if (b.m == '0) return 1'b0;
    if (a.m == '0) return 1'b1;
    if (a.e != b.e) return a.e < b.e;
    return a.m < b.m;
  endfunction

  // STEPS
  // Each step multiplies two operands and keeps the result in its own slot,
  // but NB_BAR adds two slots. The first group runs beside the tap reads,
  // the second after them.
  localparam int unsigned STEPS = 35;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned SLOT_Q = 0;  // acc_syms * weight
  localparam int unsigned SLOT_M2 = 1;  // pulses^2
  localparam int unsigned SLOT_Q2 = 2;
  localparam int unsigned SLOT_A_PEAK = 3;  // preamble peak * pulses^2
  localparam int unsigned SLOT_B_PEAK = 4;  // STS peak * Q^2
  localparam int unsigned SLOT_A_FP = 5;
  localparam int unsigned SLOT_R_PEAK = 6;
  localparam int unsigned SLOT_PEAK = 7;
  localparam int unsigned SLOT_T_GAIN = 8;
  localparam int unsigned SLOT_T_ALIAS = 9;
  localparam int unsigned SLOT_E_NOISE = 10;
  localparam int unsigned SLOT_E_LIMIT = 11;
  localparam int unsigned SLOT_F_NOISE = 12;  // STS floor * Q
  localparam int unsigned SLOT_N_PRE = 13;  // preamble noise * pulses
  localparam int unsigned SLOT_R_FLOOR_NOISE = 14;
  localparam int unsigned SLOT_F_SIDE = 15;  // STS floor * Q^2
  localparam int unsigned SLOT_K_PRE = 16;  // preamble peak * pulses
  localparam int unsigned SLOT_R_FLOOR_SIDE = 17;
  localparam int unsigned SLOT_D_LEVEL = 18;  // preamble first path * STS peak
  localparam int unsigned SLOT_D_NOISE = 19;  // STS floor * preamble peak
  localparam int unsigned SLOT_D_LIMIT = 20;
  localparam int unsigned SLOT_D_PULSES = 21;  // preamble first path * pulses
  localparam int unsigned SLOT_D_PEAK = 22;
  localparam int unsigned SLOT_G_SPACE = 23;
  localparam int unsigned SLOT_V_FP = 24;  // STS first path
  localparam int unsigned SLOT_V_NOISE = 25;  // DEPTH * STS floor
  localparam int unsigned SLOT_MQ = 26;  // pulses * Q
  localparam int unsigned SLOT_G_PULSES = 27;  // noise bar of the neighbours * pulses
  localparam int unsigned SLOT_FIRST_LAST = SLOT_G_PULSES;
  localparam int unsigned SLOT_B_AT = 28;  // STS power at the preamble instant * Q^2
  localparam int unsigned SLOT_R_LO = 29;
  localparam int unsigned SLOT_R_HI = 30;
  localparam int unsigned SLOT_AT_Q = 31;  // STS power at the preamble instant * Q
  localparam int unsigned SLOT_NB_MQ = 32;  // strongest neighbour * pulses * Q
  localparam int unsigned SLOT_NB_BAR = 33;  // sidelobe bar plus noise bar, a sum
  localparam int unsigned SLOT_ENERGY = 34;

  // The STS vouches for a preamble first path whose instant tap stands at
  // most this many octaves under the STS first path. The rounded instant of
  // a two-sample advance can sit on the pulse's rising edge, about 11.6 dB
  // under the path.
  localparam int unsigned VOUCH_OCTAVES = 3;

  // THRESHOLD REGISTERS, offsets in the relay range
  localparam int unsigned RELAY_WORDS = 32;
  localparam int unsigned OFS_FP_DIFF = 'h00;
  localparam int unsigned OFS_PEAK = 'h04;
  localparam int unsigned OFS_EARLY = 'h08;
  localparam int unsigned OFS_POWER = 'h0C;
  localparam int unsigned OFS_GAIN = 'h10;
  localparam int unsigned OFS_ALIAS = 'h14;
  localparam int unsigned OFS_SPACE = 'h18;
  localparam int unsigned OFS_FLOOR = 'h1C;
  localparam int unsigned OFS_DEPTH = 'h20;
  localparam int unsigned OFS_CFG_LAST = OFS_DEPTH;
  localparam int unsigned OFS_RESULTS = 'h40;
  localparam int unsigned RESULT_WORDS = 9;

  localparam int unsigned SPACE_COUNT_W = 4;
  localparam int unsigned SPACE_MARGIN_W = 4;

  typedef struct packed {
    logic [15:0] fp_diff;  // time units
    logic [7:0] peak_frac;  // u0.8
    logic [7:0] early_len;  // taps
    logic [7:0] early_guard;  // taps
    logic [15:0] early_mult;  // u12.4 per tap
    logic [7:0] power_lo;  // u4.4
    logic [7:0] power_hi;  // u4.4
    logic [15:0] min_pnr;
    logic [7:0] alias_mult;  // u4.4
    logic [7:0] alias_guard;  // samples
    logic [SPACE_MARGIN_W-1:0] space_margin;  // octaves
    logic [SPACE_COUNT_W-1:0] space_count;  // pulse spacings per side
    logic space_early;
    logic space_late;
    logic [7:0] space_mult;  // u4.4
    logic [15:0] floor_noise;  // u12.4
    logic [15:0] floor_side;  // u12.4
    logic [15:0] depth;  // u12.4
  } relay_cfg_t;

  localparam relay_cfg_t RELAY_CFG_RESET = '{
      fp_diff: 16'd128,
      peak_frac: 8'd64,
      early_len: 8'd16,
      early_guard: 8'd8,
      early_mult: 16'd64,
      power_lo: 8'd4,
      power_hi: 8'd64,
      min_pnr: 16'd16,
      alias_mult: 8'd255,
      alias_guard: 8'd16,
      space_margin: 4'd4,
      space_count: 4'd8,
      space_early: 1'b1,
      space_late: 1'b0,
      space_mult: 8'd160,
      floor_noise: 16'd128,
      floor_side: 16'd512,
      depth: 16'd512
  };

endpackage

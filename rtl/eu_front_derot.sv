// NCO derotator with output rounding and clamp of the receive front.
module eu_front_derot
  import eu_pkg::*;
#(
    localparam int unsigned RAILS = 2,
    localparam int unsigned V_W   = 12
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  nco_freq_t             nco_freq,
    input  nco_freq_t             fine_freq,
    input  nco_freq_t             phase_step,
    input  logic                  valid_s3,
    input  logic                  restart_s3,
    input  logic signed [V_W-1:0] v_s7      [RAILS][LANES],
    output sample_t               z_s10     [RAILS][LANES]
);

  localparam int unsigned ADDR_W = 9;
  localparam int unsigned QUARTER_W = ADDR_W - 2;
  localparam int unsigned ROM_ADDR_W = QUARTER_W + 1;
  localparam int unsigned ROM_W = 11;
  localparam int unsigned TRIG_W = ROM_W + 1;
  localparam int unsigned PROD_W = V_W + TRIG_W;
  localparam int unsigned ROT_W = PROD_W + 1;
  localparam int unsigned OUT_SHIFT = 12;
  localparam logic [NCO_W-1:0] ROUND_OFFSET = NCO_W'(1) << (NCO_W - ADDR_W - 1);
  localparam logic [ROM_ADDR_W-1:0] QUARTER = ROM_ADDR_W'(1) << QUARTER_W;

  typedef logic [NCO_W-1:0] phase_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ROT_W-1:0] acc_t;

  // FREQUENCY WORD
  phase_t freq_s1;
  phase_t freq_s2;
  phase_t lane_step_s3  [LANES];
  phase_t phase_step_s1;
  phase_t phase_step_s2;
  phase_t phase_step_s3;

  always_ff @(posedge clk) begin
    freq_s1 <= nco_freq + fine_freq;
    freq_s2 <= freq_s1;
    phase_step_s1 <= phase_step;
    phase_step_s2 <= phase_step_s1;
    phase_step_s3 <= phase_step_s2;
    lane_step_s3[0] <= '0;
    lane_step_s3[1] <= freq_s2;
    lane_step_s3[2] <= freq_s2 << 1;
    lane_step_s3[3] <= freq_s2 + (freq_s2 << 1);
  end

  // NCO PHASE
  // The accumulator carries a half-step offset so that truncating to the
  // table address rounds the true phase. A loop phase step is taken even in
  // an invalid port cycle, so no correction is lost in a gap.
  phase_t              nco_phase;
  phase_t              advance;
  logic   [ADDR_W-1:0] addr_s4   [LANES];

  assign advance = valid_s3 ? lane_step_s3[1] << 2 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || restart_s3) begin
      nco_phase <= ROUND_OFFSET;
    end else begin
      nco_phase <= nco_phase + advance + phase_step_s3;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      addr_s4[lane] <= ADDR_W'((nco_phase + lane_step_s3[lane]) >> (NCO_W - ADDR_W));
    end
  end

  // TABLE LOOKUP
  logic  [ROM_ADDR_W-1:0] rom_addr_sin[LANES];
  logic  [ROM_ADDR_W-1:0] rom_addr_cos[LANES];
  logic  [     ROM_W-1:0] rom_sin     [LANES];
  logic  [     ROM_W-1:0] rom_cos     [LANES];
  trig_t                  cos_s5      [LANES];
  trig_t                  sin_s5      [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    assign rom_addr_sin[lane] = {1'b0, addr_s4[lane][QUARTER_W-1:0]};
    assign rom_addr_cos[lane] = QUARTER - rom_addr_sin[lane];

    eu_sincos_rom u_sin_rom (
        .addr (rom_addr_sin[lane]),
        .value(rom_sin[lane])
    );

    eu_sincos_rom u_cos_rom (
        .addr (rom_addr_cos[lane]),
        .value(rom_cos[lane])
    );
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      trig_t low;
      trig_t high;
      low  = trig_t'({1'b0, rom_sin[lane]});
      high = trig_t'({1'b0, rom_cos[lane]});
      unique case (addr_s4[lane][ADDR_W-1-:2])
        2'd0: begin
          cos_s5[lane] <= high;
          sin_s5[lane] <= low;
        end
        2'd1: begin
          cos_s5[lane] <= -low;
          sin_s5[lane] <= high;
        end
        2'd2: begin
          cos_s5[lane] <= -high;
          sin_s5[lane] <= -low;
        end
        2'd3: begin
          cos_s5[lane] <= low;
          sin_s5[lane] <= -high;
        end
      endcase
    end
  end

  // ALIGN WITH THE INTERPOLATOR
  trig_t cos_s6[LANES];
  trig_t sin_s6[LANES];
  trig_t cos_s7[LANES];
  trig_t sin_s7[LANES];

  always_ff @(posedge clk) begin
    cos_s6 <= cos_s5;
    sin_s6 <= sin_s5;
    cos_s7 <= cos_s6;
    sin_s7 <= sin_s6;
  end

  // COMPLEX MULTIPLY
  prod_t i_cos_s8[LANES];
  prod_t q_sin_s8[LANES];
  prod_t q_cos_s8[LANES];
  prod_t i_sin_s8[LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      i_cos_s8[lane] <= PROD_W'(v_s7[0][lane]) * PROD_W'(cos_s7[lane]);
      q_sin_s8[lane] <= PROD_W'(v_s7[1][lane]) * PROD_W'(sin_s7[lane]);
      q_cos_s8[lane] <= PROD_W'(v_s7[1][lane]) * PROD_W'(cos_s7[lane]);
      i_sin_s8[lane] <= PROD_W'(v_s7[0][lane]) * PROD_W'(sin_s7[lane]);
    end
  end

  // SUM AND ROUND
  acc_t z_s9[RAILS][LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      z_s9[0][lane] <= ROT_W'(i_cos_s8[lane]) + ROT_W'(q_sin_s8[lane]) +
          ROT_W'(1 << (OUT_SHIFT - 1));
      z_s9[1][lane] <= ROT_W'(q_cos_s8[lane]) - ROT_W'(i_sin_s8[lane]) +
          ROT_W'(1 << (OUT_SHIFT - 1));
    end
  end

  // CLAMP
  function automatic sample_t clamp(acc_t value);
    acc_t scaled;
    scaled = value >>> OUT_SHIFT;
    if (scaled > acc_t'(SAMPLE_MAX)) return sample_t'(SAMPLE_MAX);
    if (scaled < -acc_t'(SAMPLE_MAX)) return sample_t'(-SAMPLE_MAX);
    return sample_t'(scaled);
  endfunction

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int lane = 0; lane < LANES; lane++) z_s10[rail][lane] <= clamp(z_s9[rail][lane]);
    end
  end

endmodule

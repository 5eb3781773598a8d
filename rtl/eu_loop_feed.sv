// Samples of the frame fit: time, unwrapped carrier phase, weight and error of each phase sample.
module eu_loop_feed
  import eu_pkg::*;
#(
    localparam int unsigned ANGLE_W = 16,
    localparam int unsigned REF_W   = SOFT_W + 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,        // restart or coarse load
    input  nco_freq_t                 fine_freq,
    input  nco_freq_t                 phase_step,
    input  sym_len_t                  sym_samples,
    input  logic                      spacing8,
    // phase sample taken in this cycle, and the values it was taken from
    input  logic                      take,
    input  logic                      take_fit,
    input  logic                      take_part,
    input  soft_t                     soft_re,
    input  soft_t                     soft_im,
    input  soft_t                     amplitude,
    input  soft_t                     block_re,
    input  soft_t                     block_im,
    input  logic        [  REF_W-1:0] ref_mag,      // magnitude sum of the reference blocks
    // phase error of the last sample taken
    input  logic                      error_valid,
    input  logic signed [ANGLE_W-1:0] phase_error,
    // to the fit
    output logic                      fit_valid,
    output logic                      fit_part,
    output fit_time_t                 fit_time,
    output fit_phase_t                fit_phase,
    output fit_weight_t               fit_weight,
    output logic signed [ANGLE_W-1:0] fit_error
);

  localparam int unsigned PHASE_W = FIT_PHASE_W + NCO_W - ANGLE_W;  // 2^-24 turn, unwrapped
  localparam int unsigned HISTORY_DEPTH = 128;  // entries per bank
  localparam int unsigned HISTORY_ADDR_W = $clog2(HISTORY_DEPTH);
  localparam int unsigned TICK_W = HISTORY_ADDR_W + 1;
  localparam int unsigned LAG_W = TICK_W;
  localparam int unsigned SYMBOL_LAG = 23;  // decision to the port cycle of the closing chip
  localparam int unsigned BLOCK_LAG = 16;  // block sum to the port cycle of its last pulse
  localparam int unsigned MAG_W = SOFT_W + 4;
  localparam int unsigned LEVEL_W = 6;  // weight root, clamped to 63
  localparam int unsigned LEVEL_SHIFT = 4;  // a full-strength sample sits at 16 to 31
  localparam int unsigned REF_MEAN_SHIFT = 3;  // eight reference blocks
  localparam int unsigned LOG_W = $clog2(MAG_W);

  typedef logic signed [PHASE_W-1:0] phase_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [LOG_W-1:0] log_t;

  // OWN PHASE
  // The derotator turns port cycle c by the sum of 4 fine_freq and the phase
  // steps of all cycles before c, so the loop integrates the same words.
  phase_t own_phase;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      own_phase <= '0;
    end else begin
      own_phase <= own_phase + (phase_t'(fine_freq) <<< 2) + phase_t'(phase_step);
    end
  end

  // PHASE HISTORY
  // Two banks of 128 entries, even and odd cycles, keep the phase of the
  // last 256 cycles, past the longest lag of 151 cycles at N = 1,024.
  localparam int unsigned BANKS = 2;

  logic       [TICK_W-1:0] tick;
  logic       [ LAG_W-1:0] lag;
  logic       [TICK_W-1:0] past;
  logic                    past_odd;
  fit_phase_t              bank_phase    [BANKS];
  fit_phase_t              history_phase;
  fit_time_t               now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick <= '0;
    end else begin
      tick <= tick + TICK_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      now <= '0;
    end else if (now != '1) begin
      now <= now + fit_time_t'(1);
    end
  end

  assign lag  = take_part ? LAG_W'(BLOCK_LAG) + (LAG_W'(spacing8 ? 16 : 8) << 1) :
      LAG_W'(SYMBOL_LAG) + LAG_W'(sym_samples >> 3);
  assign past = tick - lag;

  for (genvar b = 0; b < BANKS; b++) begin : g_history
    eu_ram_1r1w #(
        .DEPTH(HISTORY_DEPTH),
        .WIDTH(FIT_PHASE_W)
    ) u_ram (
        .clk         (clk),
        .write_enable(tick[0] == 1'(b)),
        .write_addr  (tick[TICK_W-1:1]),
        .write_data  (fit_phase_t'(own_phase >>> (NCO_W - ANGLE_W))),
        .write_mask  ('1),
        .read_enable (take),
        .read_addr   (past[TICK_W-1:1]),
        .read_data   (bank_phase[b])
    );
  end

  always_ff @(posedge clk) begin
    if (take) past_odd <= past[0];
  end

  assign history_phase = bank_phase[past_odd];

  // SAMPLE CONTEXT
  // A sample whose lag reaches back past the clear has no phase and is left out.
  logic      pending;
  logic      part;
  fit_time_t time_taken;
  soft_t     raw_re;
  soft_t     raw_im;
  mag_t      scale_ref;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending <= 1'b0;
    end else if (take) begin
      pending <= take_fit && now >= fit_time_t'(lag);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      part <= take_part;
      time_taken <= now - fit_time_t'(lag);
      raw_re <= take_part ? block_re : soft_re;
      raw_im <= take_part ? block_im : soft_im;
      scale_ref  <= take_part ? mag_t'(ref_mag >> REF_MEAN_SHIFT) :
          amplitude[SOFT_W-1] ? '0 : mag_t'(amplitude);
    end
  end

  // WEIGHT
  // The energy of the sample on a scale per part: the frozen rake amplitude
  // for symbols, the mean reference block for STS blocks.
  function automatic mag_t absolute(soft_t value);
    logic signed [MAG_W-1:0] wide;
    wide = MAG_W'(value);
    return value[SOFT_W-1] ? mag_t'(-wide) : mag_t'(wide);
  endfunction

  function automatic log_t floor_log2(mag_t value);
    log_t result;
    result = '0;
    for (int bit_index = 1; bit_index < MAG_W; bit_index++) begin
      if (value[bit_index]) result = log_t'(bit_index);
    end
    return result;
  endfunction

  mag_t                      abs_re;
  mag_t                      abs_im;
  mag_t                      sample_mag;
  log_t                      scale_log;
  log_t                      shift;
  logic        [LEVEL_W-1:0] level;
  fit_weight_t               weight;

  always_ff @(posedge clk) begin
    abs_re <= absolute(raw_re);
    abs_im <= absolute(raw_im);
    scale_log <= floor_log2(scale_ref);
    sample_mag <= abs_re > abs_im ? abs_re + (abs_im >> 1) : abs_im + (abs_re >> 1);
    shift <= scale_log > log_t'(LEVEL_SHIFT) ? scale_log - log_t'(LEVEL_SHIFT) : '0;
    level <= (sample_mag >> shift) > mag_t'(2 ** LEVEL_W - 1) ? '1 : LEVEL_W'(sample_mag >> shift);
    weight <= fit_weight_t'(level * level);
  end

  // HELD CONTEXT
  // The next sample can be taken in a + 13, a cycle before the phase error of
  // this one, so the context is held from a + 6, when the weight is ready.
  localparam int unsigned HOLD_DELAY = 6;

  logic        [HOLD_DELAY-1:0] hold_pipe;
  logic                         held;
  logic                         held_part;
  fit_time_t                    held_time;
  fit_phase_t                   taken_phase;
  fit_phase_t                   held_phase;
  fit_weight_t                  held_weight;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_pipe <= '0;
      held      <= 1'b0;
    end else begin
      hold_pipe <= {hold_pipe[HOLD_DELAY-2:0], take};
      if (hold_pipe[HOLD_DELAY-1]) begin
        held <= pending;
      end else if (error_valid) begin
        held <= 1'b0;
      end
    end
  end

  // The history read data is valid only in a + 1, the cycle after its read,
  // so the phase is taken there and not at the hold.
  always_ff @(posedge clk) begin
    if (hold_pipe[0]) begin
      taken_phase <= history_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_pipe[HOLD_DELAY-1]) begin
      held_part   <= part;
      held_time   <= time_taken;
      held_phase  <= taken_phase;
      held_weight <= weight;
    end
  end

  // TO THE FIT
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fit_valid <= 1'b0;
    end else begin
      fit_valid <= error_valid && held;
    end
  end

  always_ff @(posedge clk) begin
    if (error_valid) begin
      fit_part   <= held_part;
      fit_time   <= held_time;
      fit_phase  <= held_phase + fit_phase_t'(phase_error);
      fit_weight <= held_weight;
      fit_error  <= phase_error;
    end
  end

endmodule

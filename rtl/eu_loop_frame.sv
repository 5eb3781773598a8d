// Frame result of the carrier loop: frame fit, its solve at the end of the frame, the loads and the copy.
module eu_loop_frame
  import eu_pkg::*;
#(
    localparam int unsigned ANGLE_W = 16,
    localparam int unsigned INT_W   = NCO_W + 16,
    localparam int unsigned REF_W   = SOFT_W + 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        restart,
    input  logic                        coarse_load,
    input  logic                        receiving,          // RX_SFD or RX_STS
    input  logic                        sts_result,
    // fit samples
    input  nco_freq_t                   fine_freq,
    input  nco_freq_t                   phase_step,
    input  sym_len_t                    sym_samples,
    input  logic                        spacing8,
    input  logic                        take,
    input  logic                        take_fit,
    input  logic                        take_part,
    input  soft_t                       soft_re,
    input  soft_t                       soft_im,
    input  soft_t                       amplitude,
    input  soft_t                       block_re,
    input  soft_t                       block_im,
    input  logic          [  REF_W-1:0] ref_mag,
    input  logic                        error_valid,
    input  logic signed   [ANGLE_W-1:0] phase_error,
    // loads of the integrator and the copy of the result
    output logic                        fit_load,
    output logic signed   [  INT_W-1:0] fit_result,
    output logic                        end_load,
    output logic                        fit_sat,
    output logic                        fit_used,
    output logic                        solving,
    output logic                        busy,               // result not yet copied
    input  clock_offset_t               clock_offset,
    output clock_offset_t               offset_result,
    output nco_freq_t                   freq_result,
    output logic                        result_valid,
    output logic                        clock_offset_valid
);

  localparam int unsigned SOLVE_DRAIN = 26;  // cycle e + 26
  localparam int unsigned COPY_DELAY = 6;  // integrator to clock offset
  localparam int unsigned DRAIN_W = $clog2(SOLVE_DRAIN + 1);
  localparam int unsigned COPY_W = $clog2(COPY_DELAY + 1);

  // FIT
  logic                      clear;
  logic                      sample_valid;
  logic                      sample_part;
  fit_time_t                 sample_time;
  fit_phase_t                sample_phase;
  fit_weight_t               sample_weight;
  logic signed [ANGLE_W-1:0] sample_error;
  logic                      solve_req;
  logic                      fit_busy;
  logic                      fit_done;
  logic                      fit_valid;

  assign clear = restart || coarse_load;

  eu_loop_feed u_feed (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .fine_freq  (fine_freq),
      .phase_step (phase_step),
      .sym_samples(sym_samples),
      .spacing8   (spacing8),
      .take       (take),
      .take_fit   (take_fit),
      .take_part  (take_part),
      .soft_re    (soft_re),
      .soft_im    (soft_im),
      .amplitude  (amplitude),
      .block_re   (block_re),
      .block_im   (block_im),
      .ref_mag    (ref_mag),
      .error_valid(error_valid),
      .phase_error(phase_error),
      .fit_valid  (sample_valid),
      .fit_part   (sample_part),
      .fit_time   (sample_time),
      .fit_phase  (sample_phase),
      .fit_weight (sample_weight),
      .fit_error  (sample_error)
  );

  eu_loop_fit u_fit (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .in_valid    (sample_valid),
      .in_part     (sample_part),
      .in_time     (sample_time),
      .in_phase    (sample_phase),
      .in_weight   (sample_weight),
      .in_err      (sample_error),
      .solve_req   (solve_req),
      .busy        (fit_busy),
      .done        (fit_done),
      .result_valid(fit_valid),
      .result      (fit_result),
      .sat         (fit_sat)
  );

  // SOLVE
  // The last symbols of a frame are still in the phase detector when the
  // frame ends, so the solve starts after they have landed in the sums.
  logic               was_receiving;
  logic [DRAIN_W-1:0] drain;
  logic               waiting;

  assign solve_req = drain == DRAIN_W'(1) && !clear;
  assign fit_load  = waiting && fit_done && fit_valid && !clear;
  assign end_load  = waiting && fit_done && !fit_valid && !sts_result && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_receiving <= 1'b0;
      drain         <= '0;
      waiting       <= 1'b0;
    end else begin
      was_receiving <= receiving;
      if (restart) begin
        drain <= '0;
      end else if (was_receiving && !receiving) begin
        drain <= DRAIN_W'(SOLVE_DRAIN);
      end else if (drain != '0) begin
        drain <= drain - DRAIN_W'(1);
      end
      if (clear || fit_done) begin
        waiting <= 1'b0;
      end else if (solve_req) begin
        waiting <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fit_used <= 1'b0;
    end else if (fit_load) begin
      fit_used <= 1'b1;
    end
  end

  // COPY
  // The clock offset follows a load of the integrator six cycles later.
  logic [COPY_W-1:0] copy_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_wait          <= '0;
      result_valid       <= 1'b0;
      clock_offset_valid <= 1'b0;
      offset_result      <= '0;
      freq_result        <= '0;
    end else begin
      clock_offset_valid <= 1'b0;
      if (restart) begin
        copy_wait <= '0;
      end else if (waiting && fit_done && !coarse_load) begin
        copy_wait <= COPY_W'(COPY_DELAY);
      end else if (copy_wait != '0) begin
        copy_wait <= copy_wait - COPY_W'(1);
      end
      if (!restart && copy_wait == COPY_W'(1)) begin
        result_valid       <= 1'b1;
        clock_offset_valid <= 1'b1;
        offset_result      <= clock_offset;
        freq_result        <= fine_freq;
      end
    end
  end

  assign solving = waiting;
  assign busy    = drain != '0 || waiting || fit_busy || copy_wait != '0;

endmodule

// Carrier and timing loop: phase detector, PI filter, clock offset and drift word.
module eu_loop
  import eu_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          eu_acq_if.snk         acq,
          eu_frame_if.snk       frame,
          eu_sts_ref_if.loop    sts_ref,
          eu_front_ctrl_if.loop front_ctrl,
          eu_reg_bus_if.unit    bus,
          eu_csr_if.loop        csr
);

  localparam int unsigned GAIN_SETS = 6;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned INT_W = NCO_W + 16;  // integrator, 2^-16 NCO unit
  localparam int unsigned INT_FRAC_W = INT_W - NCO_W;
  localparam int unsigned INT_STEP_SHIFT = INT_W - ANGLE_W;  // 2^-16 turn to 2^-40 turn
  localparam int unsigned PROP_STEP_SHIFT = NCO_W - ANGLE_W;  // 2^-16 turn to 2^-24 turn
  localparam int unsigned INT_SHIFT_MAX = INT_W;
  localparam int unsigned PROP_SHIFT_MAX = NCO_W;
  localparam int unsigned UPDATES_W = 16;
  localparam int unsigned GAIN_STS = 3;  // first of the three STS sets
  localparam int unsigned GAIN_PRE_LAST = 2;
  localparam int unsigned REF_BLOCKS = 8;  // STS blocks summed for the channel phase
  localparam int unsigned REF_COUNT_W = $clog2(REF_BLOCKS + 1);
  localparam int unsigned REF_W = SOFT_W + 4;  // eight blocks and their magnitudes
  localparam int unsigned REF_MEAN_SHIFT = $clog2(REF_BLOCKS);
  localparam int unsigned COHERENCE_W = 8;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  localparam int unsigned GEAR_W = $clog2(SYM_CNT_W);
  localparam int unsigned EFF_SHIFT_W = SHIFT_W + 1;  // register shift plus twice the gear

  typedef logic signed [INT_W-1:0] integrator_t;
  typedef logic [$clog2(GAIN_SETS)-1:0] gain_set_t;
  typedef logic [GEAR_W-1:0] gear_t;

  // REGISTERS
  logic                            enable;
  logic                            drift_track;
  logic                            sts_enable;
  logic                            gain_auto;
  logic          [COHERENCE_W-1:0] sts_coherence;
  logic          [    SHIFT_W-1:0] kp_shift      [GAIN_SETS];
  logic          [    SHIFT_W-1:0] ki_shift      [GAIN_SETS];
  sym_cnt_t                        step1;
  sym_cnt_t                        step2;
  sym_cnt_t                        sts_step1;
  sym_cnt_t                        sts_step2;
  logic          [           31:0] recip;
  clock_offset_t                   offset_result;
  nco_freq_t                       freq_result;
  apb_data_t                       status;

  eu_loop_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .bus          (bus),
      .enable       (enable),
      .drift_track  (drift_track),
      .sts_enable   (sts_enable),
      .gain_auto    (gain_auto),
      .sts_coherence(sts_coherence),
      .kp_shift     (kp_shift),
      .ki_shift     (ki_shift),
      .step1        (step1),
      .step2        (step2),
      .sts_step1    (sts_step1),
      .sts_step2    (sts_step2),
      .recip        (recip),
      .clock_offset (offset_result),
      .loop_freq    (freq_result),
      .status       (status)
  );

  // TRACKING STATE
  // The loop runs from the coarse load to the next detection or restart. The
  // drift word stays with the loop until the next restart.
  logic tracking;
  logic drift_live;
  logic phase_held;  // channel phase of the STS reference tap
  logic kill;

  assign kill = front_ctrl.restart || frame.detect;

  always_ff @(posedge clk) begin
    if (!rst_n || front_ctrl.restart) begin
      tracking   <= 1'b0;
      drift_live <= 1'b0;
    end else if (front_ctrl.coarse_load) begin
      tracking   <= 1'b1;
      drift_live <= 1'b1;
    end else if (frame.detect) begin
      tracking <= 1'b0;
    end
  end

  // PHASE SAMPLES
  logic                      cordic_busy;
  logic                      cordic_done;
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic                      take_pre;
  logic                      sts_offer;
  logic                      take_sts;
  logic                      take_ref;
  logic                      take;
  logic                      take_block;  // STS phase sample
  logic                      take_fit;  // a sample of the frame fit
  gain_set_t                 pre_set;
  gain_set_t                 sts_set;
  gear_t                     sts_gear;
  sym_cnt_t                  sts_count;

  // STS REFERENCE SUM
  // The first REF_BLOCKS blocks after a detection are summed, as vectors and
  // as magnitudes, and the angle of the vector sum becomes the channel phase.
  // The phase is held only when the vector sum keeps at least STS_COHERENCE
  // / 256 of the magnitude sum. A reference tap without energy, which is what
  // an acquired attacker's preamble leaves, gives blocks of random phase, and
  // the loop then holds through the STS rather than follow the noise.
  typedef logic signed [REF_W-1:0] ref_t;
  typedef logic [REF_W-1:0] mag_t;

  logic  [REF_COUNT_W-1:0] ref_count;
  logic  [  REF_COUNT_W:0] ref_accepted;  // added and pending blocks
  logic                    ref_add;
  logic                    ref_issued;
  logic                    ref_coherent;
  ref_t                    block_re;
  ref_t                    block_im;
  mag_t                    block_abs_re;
  mag_t                    block_abs_im;
  ref_t                    ref_re;
  ref_t                    ref_im;
  mag_t                    ref_mag;
  soft_t                   ref_mean_re;
  soft_t                   ref_mean_im;

  assign ref_accepted = (REF_COUNT_W + 1)'(ref_count) + (REF_COUNT_W + 1)'(ref_add);
  assign ref_mean_re = soft_t'(ref_re >>> REF_MEAN_SHIFT);
  assign ref_mean_im = soft_t'(ref_im >>> REF_MEAN_SHIFT);

  assign take_pre = tracking && enable && frame.dec_valid && trit_value(frame.dec) != 2'sd0;
  assign sts_offer = tracking && enable && sts_enable && sts_ref.active && sts_ref.valid;
  assign take_sts = sts_offer && phase_held;
  assign take_ref = ref_count == REF_COUNT_W'(REF_BLOCKS) && !ref_issued;
  assign take = (take_pre || take_sts || take_ref) && !cordic_busy && !kill;
  assign take_block = take && !take_pre && !take_ref;
  assign take_fit = take_pre ? acq.frozen : take_block;

  always_comb begin
    if (frame.dec_sym < step1) pre_set = gain_set_t'(0);
    else if (frame.dec_sym < step2) pre_set = gain_set_t'(1);
    else pre_set = gain_set_t'(GAIN_PRE_LAST);
  end

  // STS GAIN STEPS, by the STS phase samples taken since the detection
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      sts_count <= '0;
    end else if (take_block && sts_count != '1) begin
      sts_count <= sts_count + sym_cnt_t'(1);
    end
  end

  always_comb begin
    if (sts_count < sts_step1) sts_set = gain_set_t'(GAIN_STS);
    else if (sts_count < sts_step2) sts_set = gain_set_t'(GAIN_STS + 1);
    else sts_set = gain_set_t'(GAIN_STS + 2);
  end

  // Set 4 narrows by one gear with every doubling of the block count
  function automatic gear_t floor_log2(sym_cnt_t value);
    gear_t result;
    result = '0;
    for (int bit_index = 1; bit_index < SYM_CNT_W; bit_index++) begin
      if (value[bit_index]) result = gear_t'(bit_index);
    end
    return result;
  endfunction

  always_comb begin
    sts_gear = '0;
    if (sts_set == gain_set_t'(GAIN_STS + 1))
      sts_gear = floor_log2(sts_count) - floor_log2(sts_step1);
  end

  // Acquisition holds the soft value until its next window, which is at
  // least 8 cycles after the decision, so it is read with the decision.
  eu_loop_cordic u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(take),
      .x_in (take_pre ? acq.soft_re : take_ref ? ref_mean_re : sts_ref.re),
      .y_in (take_pre ? acq.soft_im : take_ref ? ref_mean_im : sts_ref.im),
      .busy (cordic_busy),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  // The magnitude is max + min / 2. The CORDIC takes the mean block, which
  // has the angle of the sum and fits soft_t.
  function automatic mag_t magnitude(mag_t a, mag_t b);
    return a > b ? a + (b >> 1) : b + (a >> 1);
  endfunction

  function automatic mag_t absolute(ref_t value);
    return value[REF_W-1] ? mag_t'(-value) : mag_t'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      ref_add    <= 1'b0;
      ref_count  <= '0;
      ref_issued <= 1'b0;
    end else begin
      ref_add <= sts_offer && !phase_held && ref_accepted < (REF_COUNT_W + 1)'(REF_BLOCKS);
      if (ref_add) ref_count <= ref_count + REF_COUNT_W'(1);
      if (take && !take_pre && take_ref) ref_issued <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sts_offer) begin
      block_re     <= ref_t'(sts_ref.re);
      block_im     <= ref_t'(sts_ref.im);
      block_abs_re <= absolute(ref_t'(sts_ref.re));
      block_abs_im <= absolute(ref_t'(sts_ref.im));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      ref_re  <= '0;
      ref_im  <= '0;
      ref_mag <= '0;
    end else if (ref_add) begin
      ref_re  <= ref_re + block_re;
      ref_im  <= ref_im + block_im;
      ref_mag <= ref_mag + magnitude(block_abs_re, block_abs_im);
    end
  end

  // The coherence is ready four cycles after the last block is added, long
  // before the CORDIC gives the angle of the sum.
  mag_t                         sum_abs_re;
  mag_t                         sum_abs_im;
  logic [REF_W+COHERENCE_W-1:0] ref_limit;
  logic [REF_W+COHERENCE_W-1:0] ref_length;

  always_ff @(posedge clk) begin
    sum_abs_re   <= absolute(ref_re);
    sum_abs_im   <= absolute(ref_im);
    ref_limit    <= ref_mag * sts_coherence;
    ref_length   <= (REF_W + COHERENCE_W)'(magnitude(sum_abs_re, sum_abs_im)) << COHERENCE_W;
    ref_coherent <= ref_length >= ref_limit;
  end

  // SAMPLE CONTEXT
  logic      pending;
  logic      pending_sts;
  logic      pending_negate;
  logic      pending_capture;
  gain_set_t pending_set;
  gear_t     pending_gear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (kill) begin
      pending <= 1'b0;
    end else if (take) begin
      pending <= 1'b1;
    end else if (cordic_done) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pending_sts     <= !take_pre;
      pending_negate  <= take_pre && frame.dec == TRIT_NEG;
      pending_capture <= !take_pre && take_ref;
      pending_set     <= take_pre ? pre_set : sts_set;
      pending_gear    <= take_pre ? '0 : sts_gear;
    end
  end

  // PHASE ERROR
  logic                          capture;
  logic                          error_valid;
  logic signed [    ANGLE_W-1:0] phase_error;
  logic signed [    ANGLE_W-1:0] held_phase;
  gain_set_t                     error_set;
  logic        [EFF_SHIFT_W-1:0] error_kp;
  logic        [EFF_SHIFT_W-1:0] error_ki;
  logic                          hold_load;  // coherent reference sum captured

  assign capture   = pending && cordic_done && !kill && pending_capture;
  assign hold_load = capture && ref_coherent;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      phase_held <= 1'b0;
    end else if (capture) begin
      phase_held <= ref_coherent;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) held_phase <= cordic_angle;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      error_valid <= 1'b0;
    end else begin
      error_valid <= pending && cordic_done && !pending_capture;
    end
  end

  logic [EFF_SHIFT_W-1:0] pending_kp;
  logic [EFF_SHIFT_W-1:0] pending_ki;

  eu_loop_gain u_gain (
      .clk        (clk),
      .rst_n      (rst_n),
      .gain_auto  (gain_auto),
      .sym_samples(csr.frame_cfg.sym_samples),
      .spacing8   (csr.sts_cfg.spacing8),
      .kp_shift   (kp_shift),
      .ki_shift   (ki_shift),
      .set        (pending_set),
      .gear       (pending_gear),
      .kp         (pending_kp),
      .ki         (pending_ki)
  );

  always_ff @(posedge clk) begin
    logic [ANGLE_W-1:0] offset;
    offset = pending_sts ? held_phase : pending_negate ? HALF_TURN : '0;
    if (pending && cordic_done) begin
      phase_error <= pending_sts ? cordic_angle - offset : cordic_angle + offset;
      error_set   <= pending_set;
      error_kp    <= pending_kp;
      error_ki    <= pending_ki;
    end
  end

  // GAINS
  // Shifts round half up. Shifts past the width of the step give zero.
  logic                      step_valid;
  integrator_t               int_step;
  nco_freq_t                 prop_step;
  gain_set_t                 step_set;
  logic        [SHIFT_W-1:0] ki;
  logic        [SHIFT_W-1:0] kp;
  logic signed [    INT_W:0] int_scaled;
  logic signed [    NCO_W:0] prop_scaled;

  assign ki = error_ki > EFF_SHIFT_W'(INT_SHIFT_MAX) ? SHIFT_W'(INT_SHIFT_MAX) : SHIFT_W'(error_ki);
  assign kp = error_kp > EFF_SHIFT_W'(PROP_SHIFT_MAX) ? SHIFT_W'(PROP_SHIFT_MAX) :
      SHIFT_W'(error_kp);

  always_comb begin
    int_scaled  = (INT_W + 1)'(phase_error) <<< INT_STEP_SHIFT;
    prop_scaled = (NCO_W + 1)'(phase_error) <<< PROP_STEP_SHIFT;
    if (ki != '0) int_scaled = (int_scaled + signed'((INT_W + 1)'(1) << (ki - 1'b1))) >>> ki;
    if (kp != '0) prop_scaled = (prop_scaled + signed'((NCO_W + 1)'(1) << (kp - 1'b1))) >>> kp;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      step_valid <= 1'b0;
    end else begin
      step_valid <= error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (error_valid) begin
      int_step  <= integrator_t'(int_scaled);
      prop_step <= nco_freq_t'(prop_scaled);
      step_set  <= error_set;
    end
  end

  // INTEGRATOR
  localparam integrator_t INT_MAX = {1'b0, {(INT_W - 1) {1'b1}}};
  localparam integrator_t INT_MIN = {1'b1, {(INT_W - 1) {1'b0}}};
  localparam int unsigned SMOOTH_W = INT_W + 2;

  typedef logic signed [SMOOTH_W-1:0] smooth_t;

  integrator_t           integrator;
  logic signed [INT_W:0] int_sum;
  logic                  int_sat;
  logic                  update;
  logic                  level_load;
  logic                  end_load;
  logic                  fit_load;
  integrator_t           fit_result;
  logic                  fit_sat;
  logic                  trend_valid;
  logic                  sts_result;
  smooth_t               level;
  integrator_t           level_clamped;

  // The smoothed preamble estimate replaces the integrator when the STS
  // phase is held and at the end of a frame without STS phase samples.
  assign level_load = trend_valid && (hold_load || end_load) && !front_ctrl.restart &&
      !front_ctrl.coarse_load && !fit_load;
  assign update = step_valid && !kill && !front_ctrl.coarse_load && !level_load && !fit_load;
  assign int_sum = (INT_W + 1)'(integrator) + (INT_W + 1)'(int_step);
  assign int_sat = int_sum > (INT_W + 1)'(INT_MAX) || int_sum < (INT_W + 1)'(INT_MIN);

  always_comb begin
    if (level > smooth_t'(INT_MAX)) level_clamped = INT_MAX;
    else if (level < smooth_t'(INT_MIN)) level_clamped = INT_MIN;
    else level_clamped = integrator_t'(level);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || front_ctrl.restart) begin
      integrator <= '0;
    end else if (front_ctrl.coarse_load) begin
      integrator <= integrator_t'(front_ctrl.coarse_freq) <<< INT_FRAC_W;
    end else if (fit_load) begin
      integrator <= fit_result;
    end else if (level_load) begin
      integrator <= level_clamped;
    end else if (update) begin
      if (int_sum > (INT_W + 1)'(INT_MAX)) integrator <= INT_MAX;
      else if (int_sum < (INT_W + 1)'(INT_MIN)) integrator <= INT_MIN;
      else integrator <= integrator_t'(int_sum);
    end
  end

  // FRONT CONTROL
  nco_freq_t phase_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_step <= '0;
    end else begin
      phase_step <= update ? prop_step : '0;
    end
  end

  // CLOCK OFFSET AND DRIFT
  clock_offset_t clock_offset;
  logic          offset_sat;
  logic          offset_sat_seen;
  drift_t        loop_drift;

  eu_loop_scale u_scale (
      .clk         (clk),
      .rst_n       (rst_n),
      .freq        (integrator[INT_W-1-:32]),
      .recip       (recip),
      .clock_offset(clock_offset),
      .offset_sat  (offset_sat),
      .drift       (loop_drift)
  );

  assign front_ctrl.fine_freq  = nco_freq_t'(integrator >>> INT_FRAC_W);
  assign acq.estimate_freeze   = enable;
  assign front_ctrl.phase_step = phase_step;
  assign front_ctrl.drift      = drift_live && drift_track ? loop_drift : csr.front_cfg.drift;

  // SATURATION
  logic frame_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_sat_seen <= 1'b0;
      csr.loop_sat    <= 1'b0;
    end else begin
      offset_sat_seen <= offset_sat;
      csr.loop_sat    <= (update && int_sat) || (offset_sat && !offset_sat_seen) || fit_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || front_ctrl.restart) begin
      frame_sat <= 1'b0;
    end else if ((update && int_sat) || offset_sat || fit_sat) begin
      frame_sat <= 1'b1;
    end
  end

  // OFFSET SMOOTHING
  eu_loop_smooth u_smooth (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (front_ctrl.restart || front_ctrl.coarse_load),
      .step       (update && step_set == gain_set_t'(GAIN_PRE_LAST)),
      .integrator (integrator),
      .trend_valid(trend_valid),
      .level      (level)
  );

  // STS RESULT
  // Any STS update makes the end of the STS the frame's clock offset.
  always_ff @(posedge clk) begin
    if (!rst_n || front_ctrl.restart || front_ctrl.coarse_load) begin
      sts_result <= 1'b0;
    end else if (update && step_set >= gain_set_t'(GAIN_STS)) begin
      sts_result <= 1'b1;
    end
  end

  // FRAME RESULT
  logic                      result_valid;
  logic                      fit_used;
  logic                      solving;
  logic      [UPDATES_W-1:0] updates;
  gain_set_t                 last_set;

  eu_loop_frame u_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .restart           (front_ctrl.restart),
      .coarse_load       (front_ctrl.coarse_load),
      .receiving         (frame.state == RX_SFD || frame.state == RX_STS),
      .sts_result        (sts_result),
      .fine_freq         (front_ctrl.fine_freq),
      .phase_step        (phase_step),
      .sym_samples       (csr.frame_cfg.sym_samples),
      .spacing8          (csr.sts_cfg.spacing8),
      .take              (take),
      .take_fit          (take_fit),
      .take_part         (!take_pre),
      .soft_re           (acq.soft_re),
      .soft_im           (acq.soft_im),
      .amplitude         (acq.amplitude),
      .block_re          (sts_ref.re),
      .block_im          (sts_ref.im),
      .ref_mag           (ref_mag),
      .error_valid       (error_valid),
      .phase_error       (phase_error),
      .fit_load          (fit_load),
      .fit_result        (fit_result),
      .end_load          (end_load),
      .fit_sat           (fit_sat),
      .fit_used          (fit_used),
      .solving           (solving),
      .busy              (csr.loop_busy),
      .clock_offset      (clock_offset),
      .offset_result     (offset_result),
      .freq_result       (freq_result),
      .result_valid      (result_valid),
      .clock_offset_valid(csr.clock_offset_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || frame.detect || front_ctrl.restart) begin
      updates  <= '0;
      last_set <= '0;
    end else if (update) begin
      if (updates != '1) updates <= updates + UPDATES_W'(1);
      last_set <= step_set;
    end
  end

  assign csr.clock_offset = apb_data_t'(offset_result);

  always_comb begin
    status        = '0;
    status[0]     = result_valid;
    status[1]     = tracking;
    status[2]     = phase_held;
    status[3]     = frame_sat;
    status[6:4]   = last_set;
    status[7]     = sts_result;
    status[8]     = fit_used;
    status[9]     = solving;
    status[31:16] = updates;
  end

endmodule

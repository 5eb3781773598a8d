// Integrator, saturation and hold invariants of the carrier and timing loop.
module eu_loop_checker
  import eu_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     restart,
    input logic                     detect,
    input logic                     coarse_load,
    input nco_freq_t                coarse_freq,
    input rx_state_e                state,
    input logic                     sts_active,
    input logic                     take_sts,
    input logic                     phase_held,
    input logic        [       3:0] ref_count,
    input logic                     busy,
    input logic                     pending,
    input logic                     error_valid,
    input logic                     step_valid,
    input logic                     update,
    input logic                     int_sat,
    input logic signed [NCO_W+15:0] integrator,
    input logic                     offset_sat,
    input drift_t                   loop_drift,
    input nco_freq_t                phase_step,
    input logic                     loop_sat,
    input logic                     level_step,
    input logic                     trend_valid,
    input logic                     take,
    input logic                     take_pre,
    input logic                     take_block,
    input sym_cnt_t                 sts_count,
    input sym_cnt_t                 sts_step1,
    input sym_cnt_t                 sts_step2,
    input logic        [       2:0] pending_set,
    input logic        [       2:0] step_set,
    input logic                     smooth_in,
    input logic                     sts_result,
    input logic        [       4:0] ref_accepted,
    input logic        [       3:0] pending_gear,
    input logic                     level_load,
    input logic                     hold_load,
    input logic                     end_load,
    input logic                     fit_load,
    input logic signed [NCO_W+15:0] fit_result,
    input logic                     fit_sat,
    input logic                     fit_solve,
    input logic                     fit_done,
    input logic                     fit_clear,
    input logic                     fit_offer,
    input logic                     result_copy,
    input logic signed [NCO_W+17:0] level
);

  localparam int unsigned INT_W = NCO_W + 16;
  localparam logic signed [INT_W-1:0] INT_MAX = {1'b0, {(INT_W - 1) {1'b1}}};
  localparam logic signed [INT_W-1:0] INT_MIN = {1'b1, {(INT_W - 1) {1'b0}}};
  localparam drift_t DRIFT_BOUND = drift_t'(1 << 20);

  logic in_flight;

  assign in_flight = busy || pending || error_valid || step_valid;

  // RESET EDGE
  logic was_reset;  // the last edge was in reset, so a past value is the state before it
  logic recent_reset;  // one of the last two edges was in reset

  always_ff @(posedge clk) begin
    was_reset    <= !rst_n;
    recent_reset <= !rst_n || was_reset;
  end

  // LOAD AND CLEAR
  a_load_at_detection :
  assert property (@(posedge clk) disable iff (!rst_n)
      coarse_load && !restart |=> integrator == INT_W'($past(
      coarse_freq
  )) <<< 16);

  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> integrator == '0);

  // HOLD
  a_change_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !restart && !coarse_load && !update && !level_load && !fit_load |=> $stable(
      integrator
  ));

  // LEVEL LOAD
  a_level_load_instant :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_load |-> trend_valid && (hold_load || end_load) && !fit_load);

  // FIT LOAD
  a_fit_load_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      fit_load && !restart && !coarse_load |=> integrator == $past(
      fit_result
  ));

  // The fit ends its solve within 700 cycles unless a clear aborts it, and
  // the frame's result is copied only after a solve.
  localparam int unsigned SOLVE_LIMIT = 700;

  logic        solving;
  int unsigned solve_cycles;
  logic        solved;
  int unsigned since_offer;

  always_ff @(posedge clk) begin
    if (!rst_n || fit_clear) begin
      solving      <= 1'b0;
      solve_cycles <= 0;
    end else if (fit_solve) begin
      solving      <= 1'b1;
      solve_cycles <= 0;
    end else if (fit_done) begin
      solving <= 1'b0;
    end else if (solving) begin
      solve_cycles <= solve_cycles + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      solved <= 1'b0;
    end else if (fit_done) begin
      solved <= 1'b1;
    end else if (result_copy) begin
      solved <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_offer <= 13;
    end else if (fit_offer) begin
      since_offer <= 1;
    end else if (since_offer < 13) begin
      since_offer <= since_offer + 1;
    end
  end

  a_solve_ends :
  assert property (@(posedge clk) disable iff (!rst_n) solving |-> solve_cycles < SOLVE_LIMIT);

  a_done_after_solve :
  assert property (@(posedge clk) disable iff (!rst_n) fit_done |-> solving);

  a_copy_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) result_copy |-> solved);

  a_offer_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fit_offer |-> since_offer >= 13);

  c_fit_load :
  cover property (@(posedge clk) disable iff (!rst_n) fit_load);

  a_end_load_without_fit :
  assert property (@(posedge clk) disable iff (!rst_n) end_load |-> !fit_load && !sts_result);

  a_level_load_wins :
  assert property (@(posedge clk) disable iff (!rst_n) level_load |-> !update);

  function automatic logic signed [INT_W-1:0] level_bound(logic signed [INT_W+1:0] value);
    if (value > (INT_W + 2)'(INT_MAX)) return INT_MAX;
    if (value < (INT_W + 2)'(INT_MIN)) return INT_MIN;
    return value[INT_W-1:0];
  endfunction

  a_level_load_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_load && !restart && !coarse_load |=> integrator == level_bound(
      $past(level)
  ));

  a_no_block_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !sts_active |-> !take_sts);

  // The first eight blocks form the channel phase, and only a held phase
  // lets a block steer.
  a_block_needs_phase :
  assert property (@(posedge clk) disable iff (!rst_n) take_sts |-> phase_held);

  a_reference_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count <= 4'd8);

  a_reference_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) ref_accepted <= 5'd8);

  a_hold_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == RX_STS && !sts_active && !in_flight && !restart && !coarse_load |=> $stable(
      integrator
  ));

  a_step_with_update :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) phase_step != '0 |-> $past(
      update
  ));

  // SATURATION
  a_integrator_sat_flag :
  assert property (@(posedge clk) disable iff (!rst_n) update && int_sat |=> loop_sat);

  a_integrator_clamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      update && int_sat && !restart && !coarse_load |=> integrator == INT_MAX || integrator == INT_MIN);

  a_offset_sat_flag :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $rose(offset_sat) |=> loop_sat);

  a_flag_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n || recent_reset) loop_sat |-> $past(
      update && int_sat
  ) || $past(
      $rose(offset_sat)
  ) || $past(
      fit_sat
  ));

  // The clock offset is clamped at 32 bits, which keeps the drift word far
  // inside its range.
  a_drift_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_drift <= DRIFT_BOUND && loop_drift >= -DRIFT_BOUND);

  // SMOOTHING
  a_smoothing_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) restart || coarse_load |=> !trend_valid);

  a_trend_after_level :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $rose(
      trend_valid
  ) |-> $past(
      level_step
  ));

  // STS GAIN STEPS
  logic [2:0] block_set;

  always_comb begin
    if (sts_count < sts_step1) block_set = 3'd3;
    else if (sts_count < sts_step2) block_set = 3'd4;
    else block_set = 3'd5;
  end

  a_block_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !restart && !detect |=> sts_count == $past(
      sts_count
  ) + sym_cnt_t'($past(
      take_block && sts_count != '1
  )));

  a_block_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) restart || detect |=> sts_count == '0);

  a_block_set :
  assert property (@(posedge clk) disable iff (!rst_n) take_block |=> pending_set == $past(
      block_set
  ));

  // floor(log2(x)), and zero for zero
  function automatic int unsigned octave(sym_cnt_t value);
    return value == '0 ? 0 : $clog2(32'(value) + 1) - 1;
  endfunction

  a_block_gear :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_block && block_set == 3'd4 |=> pending_gear == 4'($past(
      octave(sts_count) - octave(sts_step1)
  )));

  a_symbol_set :
  assert property (@(posedge clk) disable iff (!rst_n) take && take_pre |=> pending_set <= 3'd2);

  a_smoothing_set :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) smooth_in |-> $past(
      update && step_set == 3'd2
  ));

  a_sts_result_cause :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $rose(
      sts_result
  ) |-> $past(
      update && step_set >= 3'd3
  ));

  a_sts_result_clear :
  assert property (@(posedge clk) disable iff (!rst_n) restart || coarse_load |=> !sts_result);

  // COVER POINTS
  c_loop_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) loop_sat);

  c_sts_last_set :
  cover property (@(posedge clk) disable iff (!rst_n) take_block && block_set == 3'd5);

endmodule

bind eu_loop eu_loop_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart     (front_ctrl.restart),
    .detect      (frame.detect),
    .coarse_load (front_ctrl.coarse_load),
    .coarse_freq (front_ctrl.coarse_freq),
    .state       (frame.state),
    .sts_active  (sts_ref.active),
    .take_sts    (take_sts),
    .phase_held  (phase_held),
    .ref_count   (ref_count),
    .busy        (cordic_busy),
    .pending     (pending),
    .error_valid (error_valid),
    .step_valid  (step_valid),
    .update      (update),
    .int_sat     (int_sat),
    .integrator  (integrator),
    .offset_sat  (offset_sat),
    .loop_drift  (loop_drift),
    .phase_step  (phase_step),
    .loop_sat    (csr.loop_sat),
    .level_step  (u_smooth.level_step),
    .trend_valid (trend_valid),
    .take        (take),
    .take_pre    (take_pre),
    .take_block  (take_block),
    .sts_count   (sts_count),
    .sts_step1   (sts_step1),
    .sts_step2   (sts_step2),
    .pending_set (pending_set),
    .step_set    (step_set),
    .smooth_in   (u_smooth.smooth_in),
    .sts_result  (sts_result),
    .ref_accepted(ref_accepted),
    .pending_gear(pending_gear),
    .level_load  (level_load),
    .hold_load   (hold_load),
    .end_load    (end_load),
    .fit_load    (fit_load),
    .fit_result  (fit_result),
    .fit_sat     (fit_sat),
    .fit_solve   (u_frame.solve_req),
    .fit_done    (u_frame.fit_done),
    .fit_clear   (u_frame.clear),
    .fit_offer   (u_frame.sample_valid),
    .result_copy (csr.clock_offset_valid),
    .level       (level)
);

// Sample intake, solve sequencing and result invariants of the frame fit.
module eu_loop_fit_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       in_valid,
    input logic       solve_req,
    input logic       busy,
    input logic       done,
    input logic       result_valid,
    input logic       sat,
    input logic [3:0] sample_step,
    input logic       full_drop,
    input logic       clamped,
    input logic       solve_mul,
    input logic       acc_read,
    input logic       acc_settled,
    input logic       sums_read,
    input logic       sums_settled,
    input logic       prod_valid  [2],
    input logic [2:0] prod_target [2],
    input logic [2:0] prod_column [2]
);

  localparam int unsigned SOLVE_CYCLES_MAX = 700;

  // RESET EDGE
  logic was_reset;  // the last edge was in reset, so a past value is the state before it

  always_ff @(posedge clk) was_reset <= !rst_n;

  // SAMPLE INTAKE
  a_no_sample_while_solving :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !clear |-> !busy);

  a_no_sample_while_adding :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !clear |-> sample_step == '0);

  a_lanes_not_shared :
  assert property (@(posedge clk) disable iff (!rst_n) solve_mul |-> sample_step == '0);

  // Columns that each sum's shifter takes, by target (none, W, T, Q, P, R, V, product)
  function automatic logic [2:0] columns(input logic [2:0] target);
    case (target)
      3'd1: return 3'd1;
      3'd2, 3'd4, 3'd6: return 3'd2;
      3'd3, 3'd5: return 3'd4;
      3'd7: return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

  a_lane0_column :
  assert property (@(posedge clk) disable iff (!rst_n) prod_valid[0] |-> prod_column[0] < columns(
      prod_target[0]
  ));

  a_lane1_column :
  assert property (@(posedge clk) disable iff (!rst_n) prod_valid[1] |-> prod_column[1] < columns(
      prod_target[1]
  ));

  // SETTLED OPERANDS
  a_sums_settled :
  assert property (@(posedge clk) disable iff (!rst_n) sums_read |-> sums_settled);

  a_product_settled :
  assert property (@(posedge clk) disable iff (!rst_n) acc_read |-> acc_settled);

  // SOLVE
  logic [9:0] solve_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || !busy) solve_cycles <= '0;
    else solve_cycles <= solve_cycles + 1'b1;
  end

  a_solve_bound :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> solve_cycles < 10'(SOLVE_CYCLES_MAX));

  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) done |-> $past(busy) && !busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_busy_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $fell(
      busy
  ) |-> done || $past(
      clear
  ));

  a_no_done_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !done);

  a_solve_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_req && !busy && !clear |=> busy && !result_valid);

  // RESULT
  a_valid_changes_with_cause :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) !$stable(
      result_valid
  ) |-> done || $past(
      clear
  ) || $past(
      solve_req
  ));

  a_sat_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) sat |-> $past(
      full_drop || clamped
  ));

  // COVER POINTS
  c_clamped_result :
  cover property (@(posedge clk) disable iff (!rst_n) done && sat);

  c_clear_aborts :
  cover property (@(posedge clk) disable iff (!rst_n) busy && clear);

  c_full_part :
  cover property (@(posedge clk) disable iff (!rst_n) full_drop);

endmodule

bind eu_loop_fit eu_loop_fit_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .in_valid    (in_valid),
    .solve_req   (solve_req),
    .busy        (busy),
    .done        (done),
    .result_valid(result_valid),
    .sat         (sat),
    .sample_step (sample_step),
    .full_drop   (full_drop),
    .clamped     (solve_clamped),
    .solve_mul   (multiplying),
    .acc_read    (u_solve.acc_read),
    .acc_settled (u_solve.acc_settled),
    .sums_read   (u_solve.sums_read),
    .sums_settled(sums_settled),
    .prod_valid  (prod_valid),
    .prod_target (prod_target),
    .prod_column (prod_column)
);

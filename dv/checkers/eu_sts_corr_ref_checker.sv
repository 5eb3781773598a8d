// Reference-tap choice invariants of the STS correlator.
module eu_sts_corr_ref_checker
  import eu_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic [4:0] cand_ok,
    input logic [4:0] cand_last,
    input logic       pick_ready,
    input logic       picked,
    input logic [2:0] chosen,
    input logic       ref_valid
);

  localparam logic [2:0] CENTRE = 3'd2;

  // RESET EDGE
  logic was_reset;  // the last edge was in reset, so a past value is the state before it

  always_ff @(posedge clk) was_reset <= !rst_n;

  // CHOICE
  a_choice_valid :
  assert property (@(posedge clk) disable iff (!rst_n) picked |-> chosen <= 3'd4 && cand_ok[chosen]);

  a_choice_after_sums :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) $rose(
      picked
  ) |-> $past(
      pick_ready
  ));

  a_choice_holds :
  assert property (@(posedge clk) disable iff (!rst_n) picked && !clear |=> $stable(chosen));

  // SUMS
  logic chosen_last;

  assign chosen_last = chosen <= 3'd4 && cand_last[chosen];

  a_sum_after_choice :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) ref_valid |-> $past(picked));

  a_sum_with_block_end :
  assert property (@(posedge clk) disable iff (!rst_n || was_reset) ref_valid |-> $past(
      chosen_last
  ));

  // COVER POINTS
  c_tap_moved :
  cover property (@(posedge clk) disable iff (!rst_n) picked && chosen != CENTRE);

endmodule

bind eu_sts_corr_ref eu_sts_corr_ref_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .cand_ok   (cand_ok),
    .cand_last (cand_last),
    .pick_ready(pick_ready),
    .picked    (picked),
    .chosen    (chosen),
    .ref_valid (sts_ref.valid)
);

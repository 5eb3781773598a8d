// Admission, level and head-word properties of the result FIFO.
module eu_result_fifo_checker
  import eu_pkg::*;
#(
    parameter int unsigned RECORDS = 4,
    parameter int unsigned RECORD_WORDS = 8,
    parameter int unsigned LEVEL_W = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push,
    input logic                    pop,
    input apb_data_t               pop_data,
    input logic                    empty,
    input logic      [LEVEL_W-1:0] level,
    input logic                    overflow
);

  localparam int unsigned DEPTH = RECORDS * RECORD_WORDS;

  logic take_pop;
  logic fits;

  assign take_pop = pop && level != '0;
  assign fits = int'(level) - int'(take_pop) + int'(RECORD_WORDS) <= int'(DEPTH);

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= int'(DEPTH));

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (level == '0));

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> level == $past(
      level
  ) + LEVEL_W'($past(
      push && fits
  ) ? RECORD_WORDS : 0) - LEVEL_W'($past(
      take_pop
  )));

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> overflow == $past(push && !fits));

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop |=> $stable(pop_data));

  // COVER POINTS
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(level) == int'(DEPTH));
  c_fifo_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) push && !fits);
  c_fifo_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && take_pop);
  c_fifo_empty_pop :
  cover property (@(posedge clk) disable iff (!rst_n) pop && empty);

endmodule

bind eu_result_fifo eu_result_fifo_checker #(
    .RECORDS     (RECORDS),
    .RECORD_WORDS(RECORD_WORDS),
    .LEVEL_W     (LEVEL_W)
) u_eu_result_fifo_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .push    (push),
    .pop     (pop),
    .pop_data(pop_data),
    .empty   (empty),
    .level   (level),
    .overflow(overflow)
);

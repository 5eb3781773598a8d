// Admission, level and head-word properties of the result FIFO.
module eu_result_fifo_checker
  import eu_pkg::*;
#(
    parameter int unsigned RECORDS = 4,
    parameter int unsigned RECORD_WORDS = 8,
    parameter int unsigned LEVEL_W = 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         push,
    input apb_data_t [RECORD_WORDS-1:0] record,
    input logic                         pop,
    input apb_data_t                    pop_data,
    input logic                         empty,
    input logic      [     LEVEL_W-1:0] level,
    input logic                         overflow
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

  // WORD MODEL
  // Words leave in push order, each once, and a record is taken whole or not at all.
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  apb_data_t               model_words [DEPTH];
  logic      [ ADDR_W-1:0] model_head;
  logic      [ ADDR_W-1:0] model_tail;
  logic      [LEVEL_W-1:0] model_level;
  logic                    model_pop;
  logic                    model_fits;

  assign model_pop  = pop && model_level != '0;
  assign model_fits = int'(model_level) - int'(model_pop) + int'(RECORD_WORDS) <= int'(DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_head  <= '0;
      model_tail  <= '0;
      model_level <= '0;
    end else begin
      if (model_pop) model_head <= ADDR_W'((int'(model_head) + 1) % int'(DEPTH));
      if (push && model_fits) begin
        for (int unsigned w = 0; w < RECORD_WORDS; w++) begin
          model_words[(int'(model_tail)+w)%int'(DEPTH)] <= record[w];
        end
        model_tail <= ADDR_W'((int'(model_tail) + int'(RECORD_WORDS)) % int'(DEPTH));
      end
      model_level <= model_level - LEVEL_W'(model_pop) +
          ((push && model_fits) ? LEVEL_W'(RECORD_WORDS) : '0);
    end
  end

  a_level_model :
  assert property (@(posedge clk) disable iff (!rst_n) level == model_level);

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_level != '0 |-> pop_data == model_words[model_head]);

  a_drop_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !model_fits |=> overflow && level == $past(
      level
  ) - LEVEL_W'($past(
      model_pop
  )));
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
    .record  (record),
    .pop     (pop),
    .pop_data(pop_data),
    .empty   (empty),
    .level   (level),
    .overflow(overflow)
);

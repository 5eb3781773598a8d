// Formal harness of the result FIFO against a word-count model and two chosen words.
module eu_result_fifo_formal
  import eu_pkg::*;
#(
    parameter  int unsigned RECORDS = 2,
    localparam int unsigned DEPTH   = RECORDS * RECORD_LENGTH,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned POS_W   = $clog2(RECORD_LENGTH)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          push,
    input apb_data_t [RECORD_LENGTH-1:0] record,
    input logic                          pop,
    input logic                          mark_a,  // the chosen word a enters with this push
    input logic                          mark_b
);

  apb_data_t               pop_data;
  logic                    empty;
  logic      [LEVEL_W-1:0] level;
  logic                    overflow;

  eu_result_fifo #(
      .RECORDS(RECORDS)
  ) u_fifo (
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

  // RESET FIRST
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // CHOSEN WORDS
  // Registers without a reset or an initial value hold an arbitrary constant.
  apb_data_t             data_a;
  apb_data_t             data_b;
  logic      [POS_W-1:0] pos_a;
  logic      [POS_W-1:0] pos_b;

  always_ff @(posedge clk) begin
    data_a <= data_a;
    data_b <= data_b;
    pos_a  <= pos_a;
    pos_b  <= pos_b;
  end

  // WORD COUNT MODEL
  // A pop of a held word frees its place for a push in the same cycle, and a
  // record that finds fewer than eight free places is dropped whole.
  logic [LEVEL_W-1:0] model_level;
  logic               model_pop;
  logic               model_fits;
  logic               model_push;
  logic               model_dropped;

  assign model_pop  = pop && model_level != '0;
  assign model_fits = int'(model_level) - int'(model_pop) + RECORD_LENGTH <= DEPTH;
  assign model_push = push && model_fits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_level   <= '0;
      model_dropped <= 1'b0;
    end else begin
      model_level   <= model_level - LEVEL_W'(model_pop) +
          (model_push ? LEVEL_W'(RECORD_LENGTH) : '0);
      model_dropped <= push && !model_fits;
    end
  end

  // SCOREBOARD
  // Each chosen word counts the words ahead of it, and b is chosen after a.
  logic               held_a;
  logic               held_b;
  logic               seen_a;
  logic [LEVEL_W-1:0] ahead_a;
  logic [LEVEL_W-1:0] ahead_b;
  logic               enter_a;
  logic               enter_b;

  assign enter_a = model_push && mark_a && !seen_a;
  assign enter_b = model_push && mark_b && (seen_a || (enter_a && pos_b > pos_a));

  always_comb begin
    if (enter_a) assume (record[pos_a] == data_a);
    if (enter_b) assume (record[pos_b] == data_b);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_a <= 1'b0;
      held_b <= 1'b0;
      seen_a <= 1'b0;
    end else begin
      if (enter_a) begin
        held_a  <= 1'b1;
        seen_a  <= 1'b1;
        ahead_a <= model_level - LEVEL_W'(model_pop) + LEVEL_W'(pos_a);
      end else if (held_a && model_pop) begin
        held_a  <= ahead_a != '0;
        ahead_a <= ahead_a - 1'b1;
      end

      if (enter_b) begin
        held_b  <= 1'b1;
        ahead_b <= model_level - LEVEL_W'(model_pop) + LEVEL_W'(pos_b);
      end else if (held_b && model_pop) begin
        held_b  <= ahead_b != '0;
        ahead_b <= ahead_b - 1'b1;
      end
    end
  end

  // INDUCTION LEMMAS
  // Internal storage is tied to the model so that k-induction closes. They
  // constrain nothing the properties below rely on from outside.
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] addr_a;
  logic [ADDR_W-1:0] addr_b;

  assign write_addr = ADDR_W'(u_fifo.read_addr + ADDR_W'(model_level));
  assign addr_a = ADDR_W'(u_fifo.read_addr + ADDR_W'(ahead_a));
  assign addr_b = ADDR_W'(u_fifo.read_addr + ADDR_W'(ahead_b));

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (write_addr == ADDR_W'(u_fifo.write_slot * RECORD_LENGTH));
      if (held_a) assert (u_fifo.slots[addr_a/RECORD_LENGTH][addr_a%RECORD_LENGTH] == data_a);
      if (held_b) assert (u_fifo.slots[addr_b/RECORD_LENGTH][addr_b%RECORD_LENGTH] == data_b);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      // Level and flags
      assert (model_level <= LEVEL_W'(DEPTH));
      assert (level == model_level);
      assert (empty == (model_level == '0));
      assert (overflow == model_dropped);

      // Order, loss and duplication
      if (held_a) assert (ahead_a < model_level);
      if (held_b) assert (ahead_b < model_level);
      if (held_a && ahead_a == '0) assert (pop_data == data_a);
      if (held_b && ahead_b == '0) assert (pop_data == data_b);
      if (held_b) assert (seen_a);
      if (held_a && held_b) assert (ahead_a < ahead_b);
    end
  end

endmodule

// Formal harness of the STS sample FIFO against a quad-count model and two chosen quads.
module eu_sts_corr_fifo_formal
  import eu_pkg::*;
#(
    parameter  int unsigned BANK_DEPTH = 4,
    localparam int unsigned DEPTH      = 2 * BANK_DEPTH,
    localparam int unsigned COUNT_W    = $clog2(DEPTH) + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 quad_valid,
    input csample_t [LANES-1:0] quad,
    input logic                 pair_valid,
    input csample_t [LANES-1:0] pair,
    input logic                 pop,
    input logic                 mark_a,      // the chosen quad a is this cycle's first write
    input logic                 mark_b,
    input logic                 second_b     // b is the pair rather than the first quad
);

  typedef logic [LANES*2*SAMPLE_W-1:0] word_t;

  csample_t [LANES-1:0] pop_quad;
  logic                 empty;

  eu_sts_corr_fifo #(
      .BANK_DEPTH(BANK_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .quad_valid(quad_valid),
      .quad      (quad),
      .pair_valid(pair_valid),
      .pair      (pair),
      .pop       (pop),
      .pop_quad  (pop_quad),
      .empty     (empty)
  );

  // RESET FIRST
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // WRITER AND READER
  // The realigner sends a second quad only with a first one, and the
  // sequencer pops only a held quad.
  always_comb begin
    assume (!pair_valid || quad_valid);
    assume (!pop || !empty);
  end

  // CHOSEN QUADS
  word_t data_a;
  word_t data_b;

  always_ff @(posedge clk) begin
    data_a <= data_a;
    data_b <= data_b;
  end

  // QUAD COUNT MODEL
  // The two quads of a cycle are taken together or dropped together.
  logic [COUNT_W-1:0] model_count;
  logic [COUNT_W-1:0] writes;
  logic               fits;
  logic               model_pop;

  assign writes    = COUNT_W'(quad_valid) + COUNT_W'(pair_valid);
  assign model_pop = pop && model_count != '0;
  assign fits      = int'(model_count) + int'(writes) - int'(model_pop) <= DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      model_count <= '0;
    end else begin
      model_count <= model_count - COUNT_W'(model_pop) + (fits ? writes : '0);
    end
  end

  // SCOREBOARD
  // A chosen quad counts the quads ahead of it and is checked in the cycle
  // after its pop, when the RAM gives it.
  logic               held_a;
  logic               held_b;
  logic               seen_a;
  logic               due_a;
  logic               due_b;
  logic [COUNT_W-1:0] ahead_a;
  logic [COUNT_W-1:0] ahead_b;
  logic               enter_a;
  logic               enter_b;

  assign enter_a = fits && mark_a && quad_valid && !seen_a;
  assign enter_b = fits && mark_b && (second_b ? pair_valid : quad_valid) &&
      (seen_a || (second_b && enter_a));

  always_comb begin
    if (enter_a) assume (quad == data_a);
    if (enter_b) assume ((second_b ? pair : quad) == data_b);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held_a <= 1'b0;
      held_b <= 1'b0;
      seen_a <= 1'b0;
      due_a  <= 1'b0;
      due_b  <= 1'b0;
    end else begin
      due_a <= held_a && model_pop && ahead_a == '0;
      due_b <= held_b && model_pop && ahead_b == '0;

      if (enter_a) begin
        held_a  <= 1'b1;
        seen_a  <= 1'b1;
        ahead_a <= model_count - COUNT_W'(model_pop);
      end else if (held_a && model_pop) begin
        held_a  <= ahead_a != '0;
        ahead_a <= ahead_a - 1'b1;
      end

      if (enter_b) begin
        held_b  <= 1'b1;
        ahead_b <= model_count - COUNT_W'(model_pop) + COUNT_W'(second_b);
      end else if (held_b && model_pop) begin
        held_b  <= ahead_b != '0;
        ahead_b <= ahead_b - 1'b1;
      end
    end
  end

  // INDUCTION LEMMAS
  // Pointers and RAM words are tied to the model so that k-induction closes.
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] place_a;
  logic [PTR_W-1:0] place_b;

  assign place_a = u_fifo.read_q + PTR_W'(ahead_a);
  assign place_b = u_fifo.read_q + PTR_W'(ahead_b);

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (u_fifo.count_q == model_count);
      assert (u_fifo.write_q == PTR_W'(u_fifo.read_q + PTR_W'(model_count)));
      if (held_a) begin
        assert (u_fifo.g_bank[0].u_ram.mem[place_a[PTR_W-1:1]] == data_a || place_a[0]);
        assert (u_fifo.g_bank[1].u_ram.mem[place_a[PTR_W-1:1]] == data_a || !place_a[0]);
      end
      if (held_b) begin
        assert (u_fifo.g_bank[0].u_ram.mem[place_b[PTR_W-1:1]] == data_b || place_b[0]);
        assert (u_fifo.g_bank[1].u_ram.mem[place_b[PTR_W-1:1]] == data_b || !place_b[0]);
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      // Flags
      assert (model_count <= COUNT_W'(DEPTH));
      assert (empty == (model_count == '0));
      assert (u_fifo.room == fits);

      // Order, loss and duplication
      if (held_a) assert (ahead_a < model_count);
      if (held_b) assert (ahead_b < model_count);
      if (due_a) assert (pop_quad == data_a);
      if (due_b) assert (pop_quad == data_b);
      if (held_b || due_b) assert (seen_a);
      if (held_a && held_b) assert (ahead_a < ahead_b);
      if (due_b) assert (!held_a);
    end
  end

endmodule

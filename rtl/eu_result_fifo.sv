// Result FIFO in flops that takes whole eight-word records and gives back one word per read.
module eu_result_fifo
  import eu_pkg::*;
#(
    parameter  int unsigned RECORDS      = 4,
    localparam int unsigned RECORD_WORDS = 8,
    localparam int unsigned LEVEL_W      = $clog2(RECORDS * RECORD_WORDS + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         push,
    input  apb_data_t [RECORD_WORDS-1:0] record,    // word 0 is the header
    input  logic                         pop,
    output apb_data_t                    pop_data,  // head word, valid when not empty
    output logic                         empty,
    output logic      [     LEVEL_W-1:0] level,     // words held
    output logic                         overflow   // record dropped, one cycle
);

  localparam int unsigned DEPTH = RECORDS * RECORD_WORDS;
  localparam int unsigned WORD_ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORD_SEL_W = $clog2(RECORD_WORDS);
  localparam int unsigned SLOT_W = RECORDS > 1 ? $clog2(RECORDS) : 1;

  apb_data_t [RECORDS-1:0][RECORD_WORDS-1:0] slots;
  logic [WORD_ADDR_W-1:0] read_addr;
  logic [SLOT_W-1:0] write_slot;

  // ADMISSION
  // A pop in the same cycle frees its word in time for the push.
  logic take_pop;
  logic take_push;
  logic [LEVEL_W:0] room;

  assign empty = level == '0;
  assign take_pop = pop && !empty;
  assign room = (LEVEL_W + 1)'(DEPTH) - (LEVEL_W + 1)'(level) + (LEVEL_W + 1)'(take_pop);
  assign take_push = push && room >= (LEVEL_W + 1)'(RECORD_WORDS);

  // STORAGE
  always_ff @(posedge clk) begin
    if (take_push) slots[write_slot] <= record;
  end

  assign pop_data = slots[read_addr[WORD_ADDR_W-1:WORD_SEL_W]][read_addr[WORD_SEL_W-1:0]];

  // POINTERS AND LEVEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_addr  <= '0;
      write_slot <= '0;
      level      <= '0;
      overflow   <= 1'b0;
    end else begin
      overflow <= push && !take_push;
      if (take_pop) read_addr <= read_addr == WORD_ADDR_W'(DEPTH - 1) ? '0 : read_addr + 1'b1;
      if (take_push) write_slot <= write_slot == SLOT_W'(RECORDS - 1) ? '0 : write_slot + 1'b1;
      level <= level + (take_push ? LEVEL_W'(RECORD_WORDS) : '0) - LEVEL_W'(take_pop);
    end
  end

endmodule

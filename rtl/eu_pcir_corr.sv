// Block-wise cyclic correlation of the accumulator with the code on 32 add lanes.
module eu_pcir_corr
  import eu_pkg::*;
#(
    localparam int unsigned ROW_W    = $clog2(PCIR_BANK_DEPTH),
    localparam int unsigned BANK_W   = $clog2(PCIR_BANKS),
    localparam int unsigned BLOCK_W  = $clog2(PCIR_LANES),
    localparam int unsigned COUNT_W  = BLOCK_W + 1,
    localparam int unsigned BLOCKS_W = CIR_LEN_W - BLOCK_W + 1,
    localparam int unsigned GROUP_W  = 4,                        // adder group of a lane
    localparam int unsigned CARRY_W  = TAP_W / GROUP_W - 1,
    localparam int unsigned PART_W   = TAP_W + CARRY_W
) (
    input logic clk,
    input logic rst_n,

    input logic              start,
    input sym_len_t          sym_samples,
    input code_len_t         code_len,
    input delta_log2_t       delta_log2,
    input code_table_t       code,
    input cir_idx_t          tail_start,
    input logic        [3:0] tail_log2,
    input cir_idx_t          bound,
    input logic              shadow_empty,

    // ACCUMULATOR READS
    output logic [PCIR_BANKS-1:0]              read_enable,
    output logic [PCIR_BANKS-1:0][  ROW_W-1:0] read_row,
    input  logic [PCIR_BANKS-1:0][2*ACC_W-1:0] read_word,

    // FINISHED BLOCKS
    output logic                                    block_valid,
    output logic     [PCIR_LANES-1:0][2*PART_W-1:0] block_taps,   // sums and group carries
    output cir_idx_t                                block_start,
    output logic     [   COUNT_W-1:0]               block_count,
    output logic                                    block_final
);

  localparam int unsigned CHUNK_MAX = 8;
  localparam int unsigned CHUNK_W = $clog2(CHUNK_MAX);
  localparam int unsigned ELEMENT_W = CODE_IDX_W;
  localparam int unsigned WINDOW_MARGIN = D0_SAMPLES;
  localparam int unsigned WIDE_GAP = 32;  // words skipped between windows at delta 32

  typedef struct packed {
    logic signed [ACC_W-1:0] q;
    logic signed [ACC_W-1:0] i;
  } acc_pair_t;

  typedef struct packed {
    cir_idx_t           start;
    logic [COUNT_W-1:0] count;
    logic               final_block;
  } block_info_t;

  typedef struct packed {
    logic                   valid;
    logic                   element_done;
    logic                   first;
    logic                   handover;
    trit_t                  coef;
    logic                   wide;
    logic [BANK_W-1:0]      rotate;        // bank of the first chunk word
    logic [CHUNK_MAX/2-1:0] across;        // word wrapped into the other half of the banks
    block_info_t            info;
  } tag_t;

  typedef struct packed {
    logic        valid;
    logic        element_done;
    logic        first;
    logic        handover;
    trit_t       coef;
    block_info_t info;
  } lane_tag_t;

  // DERIVED CONFIGURATION
  // Settles within three cycles; the inputs are held from dec_last, long before start.
  logic                    wide_q;  // 8-word chunks
  logic     [   CHUNK_W:0] first_chunks_q;
  logic     [   CHUNK_W:0] element_chunks_q;
  logic                    skip_gap_q;
  logic     [BLOCKS_W-1:0] blocks_q;
  logic     [ COUNT_W-1:0] short_count_q;
  cir_idx_t                tail_start_q;
  sym_len_t                tail_len_q;
  logic     [BLOCKS_W-1:0] tail_blocks_q;
  sym_len_t                window_start_q;
  sym_len_t                window_pos_q;
  logic     [BLOCKS_W-1:0] window_block_q;

  always_ff @(posedge clk) begin
    sym_len_t window_limit;
    sym_len_t floor_pow2;
    wide_q           <= delta_log2 != DELTA_LOG2_W'(DELTA_LOG2_MIN);
    first_chunks_q   <= (delta_log2 == DELTA_LOG2_W'(DELTA_LOG2_MIN)) ? 4'd8 : 4'd4;
    element_chunks_q <= (delta_log2 <= 3'd2) ? 4'd1 : (delta_log2 == 3'd3) ? 4'd2 : 4'd4;
    skip_gap_q       <= delta_log2 == DELTA_LOG2_W'(DELTA_LOG2_MAX);
    blocks_q         <= BLOCKS_W'((sym_samples + SYM_LEN_W'(PCIR_LANES - 1)) >> BLOCK_W);
    short_count_q    <= COUNT_W'(sym_samples - SYM_LEN_W'({blocks_q - 1'b1, BLOCK_W'(0)}));
    tail_start_q     <= (SYM_LEN_W'(tail_start) >= sym_samples) ? '0 : tail_start;
    // Tail of 2^min(tail_log2, floor(log2 N)) taps, the first-path engine's own rule
    floor_pow2 = '0;
    for (int b = 0; b < SYM_LEN_W; b++) begin
      if (sym_samples[b]) begin
        floor_pow2 = SYM_LEN_W'(1) << b;
      end
    end
    if (tail_log2 >= 4'(SYM_LEN_W) || (SYM_LEN_W'(1) << tail_log2) > sym_samples) begin
      tail_len_q <= floor_pow2;
    end else begin
      tail_len_q <= SYM_LEN_W'(1) << tail_log2;
    end
    tail_blocks_q <= BLOCKS_W'((tail_len_q + SYM_LEN_W'(PCIR_LANES - 1)) >> BLOCK_W);
    window_limit = sym_samples - SYM_LEN_W'(WINDOW_MARGIN);
    window_start_q <= (window_limit > SYM_LEN_W'(bound)) ? window_limit - SYM_LEN_W'(bound) : '0;
    window_pos_q <= (window_start_q >= SYM_LEN_W'(tail_start_q)) ?
        window_start_q - SYM_LEN_W'(tail_start_q) :
        window_start_q + sym_samples - SYM_LEN_W'(tail_start_q);
    window_block_q <= (BLOCKS_W'(window_pos_q >> BLOCK_W) > tail_blocks_q) ?
        BLOCKS_W'(window_pos_q >> BLOCK_W) : tail_blocks_q;
  end

  // LOADER
  logic                        busy;
  logic        [ BLOCKS_W-1:0] block_pos_q;
  logic        [ BLOCKS_W-1:0] blocks_done_q;
  cir_idx_t                    block_start_q;
  cir_idx_t                    chunk_addr_q;
  logic        [ELEMENT_W-1:0] element_q;
  logic        [    CHUNK_W:0] chunk_q;
  logic                        result_pending_q;
  logic                        finished_q;  // a finished block waits in the lanes
  tag_t                        tag1_q;
  lane_tag_t                   tag2_q;
  logic                        block_valid_q;
  block_info_t                 block_info_q;

  logic                        first_element;
  logic                        element_done;
  logic                        block_done;
  logic                        issue;
  logic                        block_end;
  logic                        handover;

  assign first_element = element_q == '0;
  assign element_done = chunk_q == (first_element ? first_chunks_q : element_chunks_q) - 1'b1;
  assign block_done = element_done && {1'b0, element_q} == code_len - 1'b1;
  assign issue = busy && !finished_q;
  assign block_end = issue && block_done;

  // The last chunk of a block issues at once and the lanes keep the taps until the shadow register
  // takes them, while the next block waits at its first chunk. The sliding register then never
  // has to hold, because the first element of a block refills all of it.
  assign handover = (finished_q || block_end) && shadow_empty && !result_pending_q;

  function automatic cir_idx_t add_mod(cir_idx_t base, sym_len_t step, sym_len_t modulus);
    sym_len_t sum;
    sum = SYM_LEN_W'(base) + step;
    return (sum >= modulus) ? CIR_IDX_W'(sum - modulus) : CIR_IDX_W'(sum);
  endfunction

  // Chunk reads
  // Words of a chunk that wrap past N land in row 0 and, when N mod 8 is 4, four banks further on.
  logic     [CHUNK_W:0] chunk_words;
  sym_len_t             chunk_room;  // words before the wrap
  logic                 chunk_short;
  logic     [CHUNK_W:0] chunk_spill;
  logic     [ROW_W-1:0] chunk_row;

  always_comb begin
    chunk_words = wide_q ? (CHUNK_W + 1)'(CHUNK_MAX) : (CHUNK_W + 1)'(CHUNK_MAX / 2);
    chunk_room  = sym_samples - SYM_LEN_W'(chunk_addr_q);
    chunk_short = chunk_room < SYM_LEN_W'(chunk_words);
    chunk_spill = chunk_words - chunk_room[CHUNK_W:0];
    chunk_row   = chunk_addr_q[CIR_IDX_W-1:BANK_W];

    for (int b = 0; b < PCIR_BANKS; b++) begin
      logic [BANK_W-1:0] offset;
      logic              unwrapped;
      logic              wrapped;
      offset = BANK_W'(b) - chunk_addr_q[BANK_W-1:0];
      unwrapped = {1'b0, offset} < chunk_words &&
          (!chunk_short || {1'b0, offset} < chunk_room[CHUNK_W:0]);
      wrapped = chunk_short && (CHUNK_W + 1)'(b) < chunk_spill;
      read_enable[b] = issue && (unwrapped || wrapped);
      read_row[b] = wrapped ? '0 : chunk_row + ROW_W'(BANK_W'(b) < chunk_addr_q[BANK_W-1:0]);
    end
  end

  // Block order
  logic     [BLOCKS_W-1:0] next_pos;
  cir_idx_t                next_start;
  sym_len_t                chunk_step;

  always_comb begin
    if (block_pos_q + 1'b1 == tail_blocks_q) begin
      next_pos = (window_block_q < blocks_q) ? window_block_q : tail_blocks_q;
    end else if (block_pos_q + 1'b1 == blocks_q) begin
      next_pos = tail_blocks_q;
    end else begin
      next_pos = block_pos_q + 1'b1;
    end
    next_start = add_mod(tail_start_q, SYM_LEN_W'({next_pos, BLOCK_W'(0)}), sym_samples);
    chunk_step = wide_q ? SYM_LEN_W'(CHUNK_MAX) : SYM_LEN_W'(CHUNK_MAX / 2);
    if (element_done && skip_gap_q) begin
      chunk_step = chunk_step + SYM_LEN_W'(WIDE_GAP);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy             <= 1'b0;
      result_pending_q <= 1'b0;
      finished_q       <= 1'b0;
      block_pos_q      <= '0;
      blocks_done_q    <= '0;
      block_start_q    <= '0;
      chunk_addr_q     <= '0;
      element_q        <= '0;
      chunk_q          <= '0;
    end else if (start) begin
      busy             <= 1'b1;
      result_pending_q <= 1'b0;
      finished_q       <= 1'b0;
      block_pos_q      <= '0;
      blocks_done_q    <= '0;
      block_start_q    <= tail_start_q;
      chunk_addr_q     <= tail_start_q;
      element_q        <= '0;
      chunk_q          <= '0;
    end else begin
      if (block_valid) begin
        result_pending_q <= 1'b0;
      end
      if (handover) begin
        result_pending_q <= 1'b1;
        finished_q       <= 1'b0;
        blocks_done_q    <= blocks_done_q + 1'b1;
        if (blocks_done_q + 1'b1 == blocks_q) begin
          busy <= 1'b0;
        end
        block_pos_q   <= next_pos;
        block_start_q <= next_start;
        chunk_addr_q  <= next_start;
        element_q     <= '0;
        chunk_q       <= '0;
      end else if (block_end) begin
        finished_q <= 1'b1;
      end else if (issue) begin
        if (element_done) begin
          element_q    <= element_q + 1'b1;
          chunk_q      <= '0;
          chunk_addr_q <= add_mod(chunk_addr_q, chunk_step, sym_samples);
        end else begin
          chunk_q      <= chunk_q + 1'b1;
          chunk_addr_q <= add_mod(chunk_addr_q, chunk_step, sym_samples);
        end
      end
    end
  end

  // TAG PIPELINE
  tag_t tag0;

  always_comb begin
    tag0.valid        = issue;
    tag0.element_done = element_done;
    tag0.first        = first_element;
    tag0.handover     = handover;
    tag0.coef         = code[element_q];
    tag0.wide         = wide_q;
    tag0.rotate       = chunk_addr_q[BANK_W-1:0];
    for (int j = 0; j < CHUNK_MAX / 2; j++) begin
      tag0.across[j] = sym_samples[BANK_W-1] && chunk_short &&
          (CHUNK_W + 1)'(j) >= chunk_room[CHUNK_W:0];
    end
    tag0.info.start = block_start_q;
    tag0.info.count = (block_pos_q + 1'b1 == blocks_q) ? short_count_q : COUNT_W'(PCIR_LANES);
    tag0.info.final_block = blocks_done_q + 1'b1 == blocks_q;
  end

  always_ff @(posedge clk) begin
    tag1_q <= tag0;
    tag2_q <= '{
        valid: tag1_q.valid,
        element_done: tag1_q.element_done,
        first: tag1_q.first,
        handover: tag1_q.handover,
        coef: tag1_q.coef,
        info: tag1_q.info
    };
    block_valid_q <= tag2_q.handover;
    block_info_q <= tag2_q.info;

    if (!rst_n) begin
      tag1_q.valid    <= 1'b0;
      tag1_q.handover <= 1'b0;
      tag2_q.valid    <= 1'b0;
      tag2_q.handover <= 1'b0;
      block_valid_q <= 1'b0;
    end
  end

  // SLIDING REGISTER
  acc_pair_t [PCIR_LANES-1:0] window_q;
  acc_pair_t [ CHUNK_MAX-1:0] chunk;

  // Bank order to word order
  always_comb begin
    acc_pair_t [CHUNK_MAX-1:0] rotated;
    for (int j = 0; j < CHUNK_MAX; j++) begin
      rotated[j] = acc_pair_t'(read_word[j]);
    end
    for (int s = 0; s < BANK_W; s++) begin
      acc_pair_t [CHUNK_MAX-1:0] step;
      for (int j = 0; j < CHUNK_MAX; j++) begin
        step[j] = tag1_q.rotate[s] ? rotated[(j+(1<<s))%CHUNK_MAX] : rotated[j];
      end
      rotated = step;
    end
    chunk = rotated;
    for (int j = 0; j < CHUNK_MAX / 2; j++) begin
      if (tag1_q.across[j]) begin
        chunk[j] = rotated[j+CHUNK_MAX/2];
      end
    end
  end

  // Shift by a chunk in every cycle
  always_ff @(posedge clk) begin
    acc_pair_t [PCIR_LANES+CHUNK_MAX-1:0] source;
    source = {chunk, window_q};
    for (int k = 0; k < PCIR_LANES; k++) begin
      window_q[k] <= tag1_q.wide ? source[k+CHUNK_MAX] : source[k+CHUNK_MAX/2];
    end
  end

  // LANES
  // A lane keeps each tap as a sum and the carries out of its 4-bit groups. A step is then a row
  // of short adders, and the taps are resolved one at a time behind the shadow register. A tap
  // holds at most 128 words below 2^19 in magnitude and can't leave 28 bits, which is why the
  // lanes carry no clamp.
  typedef struct packed {
    logic [CARRY_W-1:0] carry;  // into groups 1 and up
    logic [TAP_W-1:0]   value;
  } part_t;

  typedef struct packed {
    part_t q;
    part_t i;
  } lane_t;

  function automatic part_t lane_step(part_t base, logic signed [ACC_W-1:0] word, logic add,
                                      logic negate);
    logic  [TAP_W-1:0] addend;
    logic              carry;
    part_t             next;
    addend = add ? TAP_W'(word) ^ {TAP_W{negate}} : '0;
    carry  = negate;
    for (int n = 0; n < TAP_W; n++) begin
      if (n > 0 && n % GROUP_W == 0) begin
        next.carry[n/GROUP_W-1] = carry;
        carry = base.carry[n/GROUP_W-1];
      end
      next.value[n] = base.value[n] ^ addend[n] ^ carry;
      carry = (base.value[n] & addend[n]) | (carry & (base.value[n] ^ addend[n]));
    end
    return next;
  endfunction

  lane_t [PCIR_LANES-1:0] lane_q;
  logic                   lane_update;
  logic                   lane_restart;
  logic                   lane_add;
  logic                   lane_negate;

  assign lane_update  = tag2_q.valid && tag2_q.element_done;
  assign lane_restart = lane_update && tag2_q.first;
  assign lane_add     = lane_update && (tag2_q.coef == TRIT_POS || tag2_q.coef == TRIT_NEG);
  assign lane_negate  = lane_update && tag2_q.coef == TRIT_NEG;

  // The lanes load in every cycle and add zero when no element finishes, which keeps their value.
  always_ff @(posedge clk) begin
    for (int j = 0; j < PCIR_LANES; j++) begin
      lane_t base;
      base = lane_restart ? '0 : lane_q[j];
      lane_q[j].i <= lane_step(base.i, window_q[j].i, lane_add, lane_negate);
      lane_q[j].q <= lane_step(base.q, window_q[j].q, lane_add, lane_negate);
    end
  end

  // BLOCK OUTPUT
  always_comb begin
    block_valid = block_valid_q;
    block_start = block_info_q.start;
    block_count = block_info_q.count;
    block_final = block_info_q.final_block;
    for (int j = 0; j < PCIR_LANES; j++) begin
      block_taps[j] = lane_q[j];
    end
  end

endmodule

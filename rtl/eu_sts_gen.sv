// STS generator: AES-128 counter-mode keystream for one frame at a time, with the key registers.
module eu_sts_gen
  import eu_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eu_csr_if.gen      csr,
          eu_reg_bus_if.unit key_bus,
          eu_sts_if.gen      tx,
          eu_sts_if.gen      rx
);

  localparam int unsigned KEY_WORD_W = 32;
  localparam int unsigned KEY_IDX_W = $clog2(KEY_WORDS);
  localparam int unsigned BIT_IDX_W = $clog2(AES_BLOCK_W);

  // KEY REGISTERS
  logic     [KEY_WORD_W-1:0] key_word    [KEY_WORDS];
  logic     [ KEY_WORDS-1:0] key_written;
  aes_key_t                  key;
  logic                      key_hit;
  logic     [ KEY_IDX_W-1:0] key_idx;
  logic                      key_write;

  assign key_hit = key_bus.offset[REG_RANGE_W-1:KEY_IDX_W+2] == '0 && key_bus.offset[1:0] == '0;
  assign key_idx = key_bus.offset[KEY_IDX_W+1:2];

  // A secure read is answered with zero and no error, and the read data is
  // tied off so that the key never reaches the register block.
  assign key_bus.ready = key_bus.sel;
  assign key_bus.err = key_bus.sel &&
      (!key_bus.secure || !key_hit || (key_bus.write && key_bus.locked));
  assign key_bus.rdata = '0;
  assign key_write = key_bus.sel && key_bus.write && !key_bus.err;

  always_ff @(posedge clk) begin
    if (!rst_n || csr.zeroize) begin
      for (int unsigned w = 0; w < KEY_WORDS; w++) key_word[w] <= '0;
      key_written <= '0;
    end else if (key_write) begin
      for (int unsigned b = 0; b < APB_STRB_W; b++) begin
        if (key_bus.strb[b]) key_word[key_idx][8*b+:8] <= key_bus.wdata[8*b+:8];
      end
      key_written[key_idx] <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < KEY_WORDS; w++) key[KEY_WORD_W*w+:KEY_WORD_W] = key_word[w];
  end

  assign csr.key_valid = &key_written;

  // FRAME OWNER
  // A start from either user takes the datapath, and the receiver wins when
  // both start in the same cycle.
  logic active;
  logic owner_rx;
  logic start_any;
  logic stop_owner;
  logic ready_owner;

  assign start_any   = tx.start || rx.start;
  assign stop_owner  = active && (owner_rx ? rx.stop : tx.stop);
  assign ready_owner = owner_rx ? rx.ready : tx.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || csr.zeroize) begin
      active   <= 1'b0;
      owner_rx <= 1'b0;
    end else if (start_any) begin
      active   <= 1'b1;
      owner_rx <= rx.start;
    end else if (stop_owner) begin
      active <= 1'b0;
    end
  end

  // COUNTER BLOCK AND AES
  aes_block_t counter;
  logic       restart;
  logic       aes_load;
  logic       aes_busy;
  logic       aes_done;
  aes_block_t aes_result;
  logic       cur_full;
  logic       next_full;

  assign restart  = start_any || stop_owner;
  assign aes_load = active && !restart && !aes_busy && !(cur_full && next_full);

  // The 128-bit increment is an AND prefix of seven levels, which is
  // shorter than a 32-bit add, so it is not split.
  always_ff @(posedge clk) begin
    if (!rst_n || csr.zeroize) begin
      counter <= '0;
    end else if (start_any) begin
      counter <= csr.sts_ctr;
    end else if (aes_load) begin
      counter <= counter + AES_BLOCK_W'(1);
    end
  end

  eu_sts_aes u_aes (
      .clk   (clk),
      .rst_n (rst_n),
      .wipe  (csr.zeroize),
      .abort (restart),
      .load  (aes_load),
      .block (counter),
      .key   (key),
      .busy  (aes_busy),
      .done  (aes_done),
      .result(aes_result)
  );

  // KEYSTREAM BUFFER
  // The current block shifts out from bit 127, and the next block waits
  // behind it, so a new block is started as soon as either slot is free.
  aes_block_t                 cur_block;
  aes_block_t                 next_block;
  logic       [BIT_IDX_W-1:0] bit_idx;
  logic                       valid;
  logic                       pop;
  logic                       pop_last;
  logic                       fill;

  assign valid    = active && cur_full;
  assign pop      = valid && ready_owner && !restart;
  assign pop_last = pop && bit_idx == '1;
  assign fill     = aes_done && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n || csr.zeroize) begin
      cur_block  <= '0;
      next_block <= '0;
      cur_full   <= 1'b0;
      next_full  <= 1'b0;
      bit_idx    <= '0;
    end else if (restart) begin
      cur_full  <= 1'b0;
      next_full <= 1'b0;
      bit_idx   <= '0;
    end else begin
      if (pop) bit_idx <= bit_idx + BIT_IDX_W'(1);

      if (pop_last) begin
        cur_block <= next_full ? next_block : aes_result;
        cur_full  <= next_full || fill;
        next_full <= next_full && fill;
        if (next_full) next_block <= aes_result;
      end else begin
        if (pop) cur_block <= cur_block << 1;

        if (fill && !cur_full) begin
          cur_block <= aes_result;
          cur_full  <= 1'b1;
        end else if (fill) begin
          next_block <= aes_result;
          next_full  <= 1'b1;
        end
      end
    end
  end

  // USER PORTS
  assign tx.valid = valid && !owner_rx;
  assign tx.pol   = tx.valid && cur_block[AES_BLOCK_W-1];
  assign rx.valid = valid && owner_rx;
  assign rx.pol   = rx.valid && cur_block[AES_BLOCK_W-1];

endmodule

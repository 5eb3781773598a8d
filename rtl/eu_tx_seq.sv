// Transmit sequencer: preamble and SFD chips from the code table and SFD pattern, two chips a cycle.
module eu_tx_seq
  import eu_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           eu_tx_if.seq                     tx,
           eu_csr_if.seq                    csr,
    output logic                            tx_en,
    output logic         [CHIP_LANES*2-1:0] tx_chip
);

  localparam int unsigned FRAME_SYMS_W = PRE_SYMS_W + 1;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_FLUSH
  } seq_state_e;

  // FRAME SETUP
  // Held for the whole frame, because the register block locks the
  // configuration while a TX is busy.
  code_len_t                      code_len;
  delta_log2_t                    delta_log2;
  logic        [FRAME_SYMS_W-1:0] pre_syms;
  logic        [FRAME_SYMS_W-1:0] frame_syms;

  // COUNTERS
  seq_state_e                     state;
  logic        [ CHIP_ADDR_W-1:0] chip_pos;  // even chip of the current pair
  logic        [FRAME_SYMS_W-1:0] symbol;
  logic                           late_lane;  // first chip goes into lane 1

  logic        [ CHIP_ADDR_W-1:0] delta_mask;
  logic        [   CHIP_ADDR_W:0] next_pos;
  logic                           symbol_end;
  logic                           frame_end;

  assign code_len   = csr.frame_cfg.code_len;
  assign delta_log2 = csr.frame_cfg.delta_log2;
  assign pre_syms   = FRAME_SYMS_W'(csr.frame_cfg.pre_syms);
  assign frame_syms = pre_syms + FRAME_SYMS_W'(csr.frame_cfg.sfd_len);

  assign delta_mask = CHIP_ADDR_W'((1 << delta_log2) - 1);
  assign next_pos   = {1'b0, chip_pos} + (CHIP_ADDR_W + 1)'(2);
  assign symbol_end = (next_pos >> delta_log2) >= (CHIP_ADDR_W + 1)'(code_len);
  assign frame_end  = symbol_end && (symbol == frame_syms - FRAME_SYMS_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= SEQ_IDLE;
      chip_pos  <= '0;
      symbol    <= '0;
      late_lane <= 1'b0;
    end else if (tx.abort) begin
      state <= SEQ_IDLE;
    end else begin
      case (state)
        SEQ_IDLE: begin
          if (tx.start) begin
            state     <= SEQ_RUN;
            chip_pos  <= '0;
            symbol    <= '0;
            late_lane <= tx.start_lane;
          end
        end
        SEQ_RUN: begin
          if (frame_end) begin
            state <= SEQ_FLUSH;
          end else if (symbol_end) begin
            chip_pos <= '0;
            symbol   <= symbol + FRAME_SYMS_W'(1);
          end else begin
            chip_pos <= next_pos[CHIP_ADDR_W-1:0];
          end
        end
        SEQ_FLUSH: state <= SEQ_IDLE;
        default:   state <= SEQ_IDLE;
      endcase
    end
  end

  // ELEMENT AND WEIGHT
  // Delta is at least 2 and the pair starts on an even chip, so only the
  // first chip of a pair can carry a code element.
  logic                   pick_valid;
  logic                   pick_element;
  logic  [CODE_IDX_W-1:0] pick_index;
  trit_t                  pick_weight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= (state == SEQ_RUN) && !tx.abort;
    end
  end

  always_ff @(posedge clk) begin
    pick_element <= (chip_pos & delta_mask) == '0;
    pick_index   <= CODE_IDX_W'(chip_pos >> delta_log2);
    pick_weight  <= (symbol < pre_syms) ? TRIT_POS : csr.sfd_pattern[SFD_IDX_W'(symbol-pre_syms)];
  end

  // CHIP
  trit_t element;
  trit_t pair_chip;
  logic  pair_valid;
  logic  held_valid;  // second chip of the last pair still to leave

  assign element = csr.code[pick_index];

  always_comb begin
    pair_chip = TRIT_ZERO;
    if (pick_valid && pick_element) begin
      case ({
        trit_value(element) == 2'sd0, trit_value(pick_weight) == 2'sd0
      })
        2'b00:   pair_chip = (trit_value(element) == trit_value(pick_weight)) ? TRIT_POS : TRIT_NEG;
        default: pair_chip = TRIT_ZERO;
      endcase
    end
  end
  assign pair_valid = pick_valid;

  // PORT
  logic                    tx_en_q;
  logic [CHIP_LANES*2-1:0] tx_chip_q;

  // A start on the odd chip shifts the whole stream by one lane, so lane 0
  // carries the second chip of the previous pair, which is always zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_en_q    <= 1'b0;
      tx_chip_q  <= '0;
      held_valid <= 1'b0;
    end else if (tx.abort) begin
      tx_en_q    <= 1'b0;
      tx_chip_q  <= '0;
      held_valid <= 1'b0;
    end else if (late_lane) begin
      tx_en_q    <= pair_valid || held_valid;
      tx_chip_q  <= {pair_chip, TRIT_ZERO};
      held_valid <= pair_valid;
    end else begin
      tx_en_q    <= pair_valid;
      tx_chip_q  <= {TRIT_ZERO, pair_chip};
      held_valid <= 1'b0;
    end
  end

  // Gated by the reset itself, so the pulse generator is quiet from the first
  // cycle of a reset and not only from its first clock edge.
  assign tx_en   = rst_n && tx_en_q;
  assign tx_chip = rst_n ? tx_chip_q : '0;

  // STATUS
  logic done_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_pending <= 1'b0;
      tx.done      <= 1'b0;
    end else begin
      done_pending <= (state == SEQ_FLUSH) && !tx.abort;
      tx.done      <= done_pending && !tx.abort;
    end
  end

  assign tx.busy = (state != SEQ_IDLE) || pick_valid || tx_en_q || done_pending;

endmodule

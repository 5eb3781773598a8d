// Transmit sequencer: preamble, SFD and STS chips, two chips a cycle.
module eu_tx_seq
  import eu_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
           eu_tx_if.seq                      tx,
           eu_csr_if.seq                     csr,
           eu_sts_if.user                    sts,
    output logic                             tx_en,
    output logic          [CHIP_LANES*2-1:0] tx_chip
);

  localparam int unsigned FRAME_SYMS_W = PRE_SYMS_W + 1;

  localparam int unsigned PART_W = STS_SEG_KCHIPS_W + 8;  // pairs in a segment or gap

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_GAP,
    SEQ_SEG,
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

  // STS LAYOUT
  // Every gap and segment holds a whole number of pairs, so a pulse always
  // falls on the first chip of a pair.
  logic [STS_SEGS_W-1:0] segs_left;
  logic [    PART_W-1:0] part_pos;  // pair within the gap or segment
  logic [    PART_W-1:0] gap_last;  // last pair of the current gap
  logic [    PART_W-1:0] gap0_pairs;
  logic [    PART_W-1:0] gap_pairs;
  logic [    PART_W-1:0] seg_last;
  logic [           1:0] pulse_mask;
  logic                  in_sts;
  logic                  gap_end;
  logic                  seg_end;
  logic                  pulse_pair;

  assign gap0_pairs = PART_W'({csr.sts_cfg.gap0[STS_GAP_W-1:STS_GAP_ALIGN], 2'b00});
  assign gap_pairs  = PART_W'({csr.sts_cfg.gap[STS_GAP_W-1:STS_GAP_ALIGN], 2'b00});
  assign seg_last   = PART_W'({csr.sts_cfg.seg_kchips, 9'h000} - 1);
  assign pulse_mask = csr.sts_cfg.spacing8 ? 2'b11 : 2'b01;
  assign in_sts     = state == SEQ_GAP || state == SEQ_SEG;
  assign gap_end    = state == SEQ_GAP && part_pos == gap_last;
  assign seg_end    = state == SEQ_SEG && part_pos == seg_last;
  assign pulse_pair = state == SEQ_SEG && (part_pos[1:0] & pulse_mask) == 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= SEQ_IDLE;
      chip_pos  <= '0;
      symbol    <= '0;
      late_lane <= 1'b0;
      segs_left <= '0;
      part_pos  <= '0;
      gap_last  <= '0;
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
          if (frame_end && csr.sts_cfg.segs == '0) begin
            state <= SEQ_FLUSH;
          end else if (frame_end) begin
            state     <= (gap0_pairs == '0) ? SEQ_SEG : SEQ_GAP;
            segs_left <= csr.sts_cfg.segs;
            part_pos  <= '0;
            gap_last  <= gap0_pairs - PART_W'(1);
          end else if (symbol_end) begin
            chip_pos <= '0;
            symbol   <= symbol + FRAME_SYMS_W'(1);
          end else begin
            chip_pos <= next_pos[CHIP_ADDR_W-1:0];
          end
        end
        SEQ_GAP: begin
          if (gap_end) begin
            state    <= SEQ_SEG;
            part_pos <= '0;
          end else begin
            part_pos <= part_pos + PART_W'(1);
          end
        end
        SEQ_SEG: begin
          if (seg_end && segs_left == STS_SEGS_W'(1)) begin
            state <= SEQ_FLUSH;
          end else if (seg_end) begin
            state     <= (gap_pairs == '0) ? SEQ_SEG : SEQ_GAP;
            segs_left <= segs_left - STS_SEGS_W'(1);
            part_pos  <= '0;
            gap_last  <= gap_pairs - PART_W'(1);
          end else begin
            part_pos <= part_pos + PART_W'(1);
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
  logic                   pick_sts;
  logic                   pick_pulse;
  logic                   pick_pol;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= (state == SEQ_RUN || in_sts) && !tx.abort;
    end
  end

  always_ff @(posedge clk) begin
    pick_element <= (chip_pos & delta_mask) == '0;
    pick_index   <= CODE_IDX_W'(chip_pos >> delta_log2);
    pick_weight  <= (symbol < pre_syms) ? TRIT_POS : csr.sfd_pattern[SFD_IDX_W'(symbol-pre_syms)];
    pick_sts     <= in_sts;
    pick_pulse   <= pulse_pair;
    pick_pol     <= sts.pol;
  end

  // STS GENERATOR
  // The generator is started on the first chip of GAP0, which is at least
  // 128 cycles ahead of the first pulse and far beyond its first-bit latency.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sts.start <= 1'b0;
      sts.stop  <= 1'b0;
    end else begin
      sts.start <= state == SEQ_RUN && frame_end && csr.sts_cfg.segs != '0 && !tx.abort;
      sts.stop  <= in_sts && (tx.abort || (seg_end && segs_left == STS_SEGS_W'(1)));
    end
  end

  assign sts.ready = pulse_pair && !tx.abort;

  // CHIP
  trit_t element;
  trit_t pair_chip;
  logic  pair_valid;
  logic  held_valid;  // second chip of the last pair still to leave

  assign element = csr.code[pick_index];

  always_comb begin
    pair_chip = TRIT_ZERO;
    if (pick_valid && pick_sts) begin
      if (pick_pulse) pair_chip = pick_pol ? TRIT_POS : TRIT_NEG;
    end else if (pick_valid && pick_element) begin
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

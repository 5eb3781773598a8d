// STS range registers: layout, window margin, STS first-path job and counter block.
module eu_sts_regs
  import eu_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eu_reg_bus_if.unit bus,
          eu_round_if.sts    round,
          eu_csr_if.sts_regs csr
);

  localparam int unsigned WORD_CFG = 0;
  localparam int unsigned WORD_GAP = 1;
  localparam int unsigned WORD_FP_CFG = 2;
  localparam int unsigned WORD_FP_TAIL = 3;
  localparam int unsigned WORD_CTR0 = 4;
  localparam int unsigned WORD_CTR3 = 7;
  localparam int unsigned CTR_HIGH_W = AES_BLOCK_W - APB_DATA_W;

  localparam int unsigned WORDS = 8;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned GAP_FIELD_W = STS_GAP_W - STS_GAP_ALIGN;
  localparam int unsigned FP_THRESH_MULT_LSB = 0;
  localparam int unsigned FP_SIDELOBE_SHIFT_LSB = 8;
  localparam int unsigned FP_FLOOR_MARGIN_LSB = 12;
  localparam int unsigned FP_BOUND_LSB = 16;
  localparam int unsigned FP_TAIL_START_LSB = 0;
  localparam int unsigned FP_TAIL_LOG2_LSB = 16;

  function automatic apb_data_t field(int unsigned value, int unsigned lsb, int unsigned width);
    apb_data_t ones;
    ones = (apb_data_t'(1) << width) - apb_data_t'(1);
    return (apb_data_t'(value) & ones) << lsb;
  endfunction

  // WRITABLE BITS AND RESET VALUES
  apb_data_t writable[WORDS];
  apb_data_t reset_value[WORDS];

  always_comb begin
    writable[WORD_CFG] = field('1, STS_CFG_SEGS_LSB, STS_SEGS_W) |
        field('1, STS_CFG_SPACING8_LSB, 1) | field('1, STS_CFG_KCHIPS_LSB, STS_SEG_KCHIPS_W) |
        field('1, STS_CFG_MARGIN_LSB, STS_MARGIN_W);
    writable[WORD_GAP] = field('1, STS_GAP_GAP0_LSB + STS_GAP_ALIGN, GAP_FIELD_W) |
        field('1, STS_GAP_GAP_LSB + STS_GAP_ALIGN, GAP_FIELD_W);
    writable[WORD_FP_CFG] = field('1, FP_THRESH_MULT_LSB, 8) | field('1, FP_SIDELOBE_SHIFT_LSB, 4) |
        field('1, FP_FLOOR_MARGIN_LSB, 4) | field('1, FP_BOUND_LSB, CIR_IDX_W);
    writable[WORD_FP_TAIL] = field('1, FP_TAIL_START_LSB, CIR_IDX_W) |
        field('1, FP_TAIL_LOG2_LSB, 4);
    for (int unsigned w = WORD_CTR0; w <= WORD_CTR3; w++) writable[w] = '1;

    reset_value[WORD_CFG] = 32'h0040_0100;
    reset_value[WORD_GAP] = 32'h0000_0100;
    reset_value[WORD_FP_CFG] = 32'h0020_44FF;
    reset_value[WORD_FP_TAIL] = 32'h0005_0000;
    for (int unsigned w = WORD_CTR0; w <= WORD_CTR3; w++) reset_value[w] = '0;
  end

  // ACCESS
  logic                       hit;
  logic      [WORD_IDX_W-1:0] word_idx;
  logic                       write;
  apb_data_t                  byte_mask;

  assign hit = bus.offset[REG_RANGE_W-1:WORD_IDX_W+2] == '0 && bus.offset[1:0] == '0;
  assign word_idx = bus.offset[WORD_IDX_W+1:2];
  assign write = bus.sel && bus.write && !bus.err;

  always_comb begin
    for (int unsigned b = 0; b < APB_STRB_W; b++) byte_mask[8*b+:8] = {8{bus.strb[b]}};
  end

  apb_data_t words[WORDS];

  // COUNTER BLOCK OF THE FRAME
  // During a round the frame at schedule index i takes STS_CTR + B i. The
  // low word and its carry are registered, and the carry then ripples
  // through an incrementer, so the sum lags the index by one more cycle.
  logic [APB_DATA_W:0] low_sum;
  logic [CTR_HIGH_W-1:0] ctr_high;
  aes_block_t frame_ctr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_sum <= '0;
    end else begin
      low_sum <= {1'b0, words[WORD_CTR0]} + (APB_DATA_W + 1)'(round.block_offset);
    end
  end

  always_comb begin
    for (int unsigned w = 1; w < STS_CTR_WORDS; w++) begin
      ctr_high[32*(w-1)+:32] = words[WORD_CTR0+w];
    end
  end

  assign frame_ctr = {ctr_high + CTR_HIGH_W'(low_sum[APB_DATA_W]), low_sum[APB_DATA_W-1:0]};

  // The advance lands while the round still locks the range, so it never
  // meets a write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned w = 0; w < WORDS; w++) words[w] <= reset_value[w];
    end else if (round.advance) begin
      for (int unsigned w = 0; w < STS_CTR_WORDS; w++) words[WORD_CTR0+w] <= frame_ctr[32*w+:32];
    end else if (write) begin
      words[word_idx] <= (words[word_idx] & ~(byte_mask & writable[word_idx])) |
          (bus.wdata & byte_mask & writable[word_idx]);
    end
  end

  assign bus.ready = bus.sel;
  assign bus.err   = bus.sel && (!hit || (bus.write && bus.locked));
  assign bus.rdata = (bus.sel && !bus.write && hit) ? words[word_idx] : '0;

  // FIELDS
  always_comb begin
    csr.sts_cfg.segs = words[WORD_CFG][STS_CFG_SEGS_LSB+:STS_SEGS_W];
    csr.sts_cfg.spacing8 = words[WORD_CFG][STS_CFG_SPACING8_LSB];
    csr.sts_cfg.seg_kchips = words[WORD_CFG][STS_CFG_KCHIPS_LSB+:STS_SEG_KCHIPS_W];
    csr.sts_cfg.margin = words[WORD_CFG][STS_CFG_MARGIN_LSB+:STS_MARGIN_W];
    csr.sts_cfg.gap0 = words[WORD_GAP][STS_GAP_GAP0_LSB+:STS_GAP_W];
    csr.sts_cfg.gap = words[WORD_GAP][STS_GAP_GAP_LSB+:STS_GAP_W];

    csr.fp_sts_cfg.thresh_mult = words[WORD_FP_CFG][FP_THRESH_MULT_LSB+:8];
    csr.fp_sts_cfg.sidelobe_shift = words[WORD_FP_CFG][FP_SIDELOBE_SHIFT_LSB+:4];
    csr.fp_sts_cfg.floor_margin = words[WORD_FP_CFG][FP_FLOOR_MARGIN_LSB+:4];
    csr.fp_sts_cfg.bound = words[WORD_FP_CFG][FP_BOUND_LSB+:CIR_IDX_W];
    csr.fp_sts_cfg.tail_start = words[WORD_FP_TAIL][FP_TAIL_START_LSB+:CIR_IDX_W];
    csr.fp_sts_cfg.tail_log2 = words[WORD_FP_TAIL][FP_TAIL_LOG2_LSB+:4];
  end

  // Outside a round the offset is zero and the sum is the register.
  assign csr.sts_ctr = frame_ctr;

endmodule

// Frame configuration registers of the register block.
module eu_regs_cfg
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          eu_regs_apb_if.cfg   apb,
          eu_csr_if.regs_cfg   csr,
          eu_round_if.regs_cfg round
);

  // FIELD POSITIONS
  localparam int unsigned FRAME_CODE_LEN_LSB = 0;
  localparam int unsigned FRAME_DELTA_LOG2_LSB = 8;
  localparam int unsigned FRAME_SFD_LEN_LSB = 16;
  localparam int unsigned PRE_SYMS_LSB = 0;
  localparam int unsigned SFD_TIMEOUT_LSB = 0;
  localparam int unsigned SFD_OFFSET_FRAC_LSB = 8;
  localparam int unsigned SFD_OFFSET_EN_BIT = 16;
  localparam int unsigned FRONT_DC_SHIFT_LSB = 0;
  localparam int unsigned FRONT_AGC_ENABLE_LSB = 4;
  localparam int unsigned FRONT_AGC_WINDOW_LSB = 8;
  localparam int unsigned FRONT_AGC_TARGET_LSB = 16;
  localparam int unsigned FRONT_AGC_INIT_LSB = 24;
  localparam int unsigned ACQ_CHIP_SHIFT_LSB = 0;
  localparam int unsigned ACQ_THRESH_MULT_LSB = 8;
  localparam int unsigned ACQ_CONFIRM_SYMS_LSB = 16;
  localparam int unsigned ACQ_CFO_PAIRS_LSB = 24;
  localparam int unsigned ACQ_RAKE_BEFORE_LSB = 0;
  localparam int unsigned ACQ_RAKE_AFTER_LSB = 8;
  localparam int unsigned ACQ_FP_GUARD_LSB = 16;
  localparam int unsigned FP_THRESH_MULT_LSB = 0;
  localparam int unsigned FP_SIDELOBE_SHIFT_LSB = 8;
  localparam int unsigned FP_FLOOR_MARGIN_LSB = 12;
  localparam int unsigned FP_BOUND_LSB = 16;
  localparam int unsigned FP_TAIL_START_LSB = 0;
  localparam int unsigned FP_TAIL_LOG2_LSB = 16;

  localparam int unsigned TS_HI_W = TS_W - APB_DATA_W;

  typedef logic [CFG_WORDS-1:0][APB_ADDR_W-1:0] cfg_addr_table_t;

  function automatic apb_data_t field(int unsigned value, int unsigned lsb, int unsigned width);
    apb_data_t ones;
    ones = (apb_data_t'(1) << width) - apb_data_t'(1);
    return (apb_data_t'(value) & ones) << lsb;
  endfunction

  function automatic cfg_addr_table_t cfg_addresses();
    cfg_addr_table_t words;
    words[CFG_FRAME] = REG_FRAME_CFG;
    words[CFG_PRE_LEN] = REG_PRE_LEN;
    words[CFG_RX_WINDOW] = REG_RX_WINDOW;
    words[CFG_SFD_TIMEOUT] = REG_SFD_TIMEOUT;
    words[CFG_FRONT] = REG_FRONT_CFG;
    words[CFG_DRIFT] = REG_DRIFT;
    words[CFG_NCO_FREQ] = REG_NCO_FREQ;
    words[CFG_ACQ0] = REG_ACQ_CFG0;
    words[CFG_ACQ1] = REG_ACQ_CFG1;
    words[CFG_PCIR] = REG_PCIR_CFG;
    words[CFG_SFD] = REG_SFD_CFG;
    words[CFG_FP_PRE] = REG_FP_PRE_CFG;
    words[CFG_FP_PRE_TAIL] = REG_FP_PRE_TAIL;
    words[CFG_TX_TIME_LO] = REG_TX_TIME_LO;
    words[CFG_TX_TIME_HI] = REG_TX_TIME_HI;
    words[CFG_TX_ANT_DLY] = REG_TX_ANT_DLY;
    words[CFG_RX_ANT_DLY] = REG_RX_ANT_DLY;
    words[CFG_TX_LEAD] = REG_TX_LEAD;
    for (int unsigned j = 0; j < CODE_WORDS; j++) begin
      words[CFG_CODE+j] = REG_CODE_BASE + apb_addr_t'(4 * j);
    end
    for (int unsigned j = 0; j < SFD_PATTERN_WORDS; j++) begin
      words[CFG_SFD_PATTERN+j] = REG_SFD_PATTERN_BASE + apb_addr_t'(4 * j);
    end
    return words;
  endfunction

  function automatic cfg_word_table_t cfg_masks();
    cfg_word_table_t words;
    words[CFG_FRAME] = field('1, FRAME_CODE_LEN_LSB, CODE_LEN_W) |
        field('1, FRAME_DELTA_LOG2_LSB, DELTA_LOG2_W) | field('1, FRAME_SFD_LEN_LSB, SFD_LEN_W);
    words[CFG_PRE_LEN] = field('1, PRE_SYMS_LSB, PRE_SYMS_W);
    words[CFG_RX_WINDOW] = '1;
    words[CFG_SFD_TIMEOUT] = field('1, SFD_TIMEOUT_LSB, PRE_SYMS_W);
    words[CFG_FRONT] = field('1, FRONT_DC_SHIFT_LSB, 4) | field('1, FRONT_AGC_ENABLE_LSB, 1) |
        field('1, FRONT_AGC_WINDOW_LSB, 4) | field('1, FRONT_AGC_TARGET_LSB, 8) |
        field('1, FRONT_AGC_INIT_LSB, AGC_W);
    words[CFG_DRIFT] = field('1, 0, DRIFT_W);
    words[CFG_NCO_FREQ] = field('1, 0, NCO_W);
    words[CFG_ACQ0] = field('1, ACQ_CHIP_SHIFT_LSB, 3) | field('1, ACQ_THRESH_MULT_LSB, 8) |
        field('1, ACQ_CONFIRM_SYMS_LSB, 4) | field('1, ACQ_CFO_PAIRS_LSB, 4);
    words[CFG_ACQ1] = field('1, ACQ_RAKE_BEFORE_LSB, 5) | field('1, ACQ_RAKE_AFTER_LSB, 5) |
        field('1, ACQ_FP_GUARD_LSB, 6);
    words[CFG_PCIR] = field('1, 0, 8);
    words[CFG_SFD] = field('1, 0, 8) | field('1, SFD_OFFSET_FRAC_LSB, 8) |
        field('1, SFD_OFFSET_EN_BIT, 1);
    words[CFG_FP_PRE] = field('1, FP_THRESH_MULT_LSB, 8) | field('1, FP_SIDELOBE_SHIFT_LSB, 4) |
        field('1, FP_FLOOR_MARGIN_LSB, 4) | field('1, FP_BOUND_LSB, CIR_IDX_W);
    words[CFG_FP_PRE_TAIL] = field('1, FP_TAIL_START_LSB, CIR_IDX_W) |
        field('1, FP_TAIL_LOG2_LSB, 4);
    words[CFG_TX_TIME_LO] = '1;
    words[CFG_TX_TIME_HI] = field('1, 0, TS_HI_W);
    words[CFG_TX_ANT_DLY] = field('1, 0, 16);
    words[CFG_RX_ANT_DLY] = field('1, 0, 16);
    words[CFG_TX_LEAD] = field('1, 0, 16);
    for (int unsigned j = CFG_CODE; j < CFG_WORDS; j++) begin
      words[j] = '1;
    end
    return words;
  endfunction

  // Reset values
  function automatic cfg_word_table_t cfg_resets();
    cfg_word_table_t words;
    words = '0;
    words[CFG_FRAME] = field(31, FRAME_CODE_LEN_LSB, CODE_LEN_W) |
        field(2, FRAME_DELTA_LOG2_LSB, DELTA_LOG2_W) | field(8, FRAME_SFD_LEN_LSB, SFD_LEN_W);
    words[CFG_PRE_LEN] = field(64, PRE_SYMS_LSB, PRE_SYMS_W);
    words[CFG_SFD_TIMEOUT] = field(96, SFD_TIMEOUT_LSB, PRE_SYMS_W);
    words[CFG_FRONT] = field(8, FRONT_DC_SHIFT_LSB, 4) | field(1, FRONT_AGC_ENABLE_LSB, 1) |
        field(6, FRONT_AGC_WINDOW_LSB, 4) | field(16, FRONT_AGC_TARGET_LSB, 8) |
        field(int'(AGC_INIT_RESET), FRONT_AGC_INIT_LSB, AGC_W);
    words[CFG_ACQ0] = field(3, ACQ_CHIP_SHIFT_LSB, 3) | field(44, ACQ_THRESH_MULT_LSB, 8) |
        field(3, ACQ_CONFIRM_SYMS_LSB, 4) | field(8, ACQ_CFO_PAIRS_LSB, 4);
    words[CFG_ACQ1] = field(2, ACQ_RAKE_BEFORE_LSB, 5) | field(4, ACQ_RAKE_AFTER_LSB, 5) |
        field(16, ACQ_FP_GUARD_LSB, 6);
    words[CFG_PCIR] = field(8, 0, 8);
    words[CFG_SFD] = field(128, 0, 8) | field(128, SFD_OFFSET_FRAC_LSB, 8) |
        field(1, SFD_OFFSET_EN_BIT, 1);
    words[CFG_FP_PRE] = field(255, FP_THRESH_MULT_LSB, 8) | field(4, FP_SIDELOBE_SHIFT_LSB, 4) |
        field(2, FP_FLOOR_MARGIN_LSB, 4) | field(32, FP_BOUND_LSB, CIR_IDX_W);
    words[CFG_FP_PRE_TAIL] = field(64, FP_TAIL_START_LSB, CIR_IDX_W) |
        field(5, FP_TAIL_LOG2_LSB, 4);
    words[CFG_TX_LEAD] = field(64, 0, 16);
    return words;
  endfunction

  localparam cfg_addr_table_t CFG_ADDR = cfg_addresses();
  localparam cfg_word_table_t CFG_MASK = cfg_masks();
  localparam cfg_word_table_t CFG_RESET = cfg_resets();

  // DECODE
  // The word is decoded from the pins in the setup cycle and held for the
  // access phase.
  logic [CFG_WORDS-1:0] setup_hit;
  logic [CFG_WORDS-1:0] cfg_hit;

  always_comb begin
    for (int unsigned k = 0; k < CFG_WORDS; k++) begin
      setup_hit[k] = apb.setup_addr == CFG_ADDR[k];
    end
  end

  assign apb.cfg_hit = |setup_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_hit <= '0;
    end else if (apb.start) begin
      cfg_hit <= setup_hit;
    end
  end

  // WORDS
  cfg_word_table_t cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= CFG_RESET;
    end else if (apb.reg_write && apb.sel == SEL_CFG) begin
      for (int unsigned k = 0; k < CFG_WORDS; k++) begin
        if (cfg_hit[k]) begin
          cfg[k] <= ((cfg[k] & ~apb.byte_mask) | apb.write_bits) & CFG_MASK[k];
        end
      end
    end
  end

  // The configuration addresses hold no other register, so the hit alone picks the word.
  always_comb begin
    apb.cfg_rdata = '0;
    for (int unsigned k = 0; k < CFG_WORDS; k++) begin
      apb.cfg_rdata |= cfg_hit[k] ? cfg[k] : '0;
    end
  end

  // FRAME
  // Recomputed every cycle, so N is ready one cycle after FRAME_CFG is written
  // and well before the earliest CTRL write can pulse a start.
  localparam sym_len_t SYM_SAMPLES_RESET =
      (sym_len_t'(CFG_RESET[CFG_FRAME][FRAME_CODE_LEN_LSB+:CODE_LEN_W]) <<
      CFG_RESET[CFG_FRAME][FRAME_DELTA_LOG2_LSB+:DELTA_LOG2_W]) << 1;

  sym_len_t   sym_samples;
  frame_cfg_t frame_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_samples <= SYM_SAMPLES_RESET;
    end else begin
      sym_samples <= (sym_len_t'(frame_cfg.code_len) << frame_cfg.delta_log2) << 1;
    end
  end

  always_comb begin
    frame_cfg.code_len = cfg[CFG_FRAME][FRAME_CODE_LEN_LSB+:CODE_LEN_W];
    frame_cfg.delta_log2 = cfg[CFG_FRAME][FRAME_DELTA_LOG2_LSB+:DELTA_LOG2_W];
    frame_cfg.sfd_len = cfg[CFG_FRAME][FRAME_SFD_LEN_LSB+:SFD_LEN_W];
    frame_cfg.pre_syms = cfg[CFG_PRE_LEN][PRE_SYMS_LSB+:PRE_SYMS_W];
    frame_cfg.sym_samples = sym_samples;
  end

  assign csr.frame_cfg = frame_cfg;

  // UNIT FIELDS
  always_comb begin
    csr.front_cfg.dc_shift = cfg[CFG_FRONT][FRONT_DC_SHIFT_LSB+:4];
    csr.front_cfg.agc_enable = cfg[CFG_FRONT][FRONT_AGC_ENABLE_LSB];
    csr.front_cfg.agc_window_log2 = cfg[CFG_FRONT][FRONT_AGC_WINDOW_LSB+:4];
    csr.front_cfg.agc_target = cfg[CFG_FRONT][FRONT_AGC_TARGET_LSB+:8];
    csr.front_cfg.agc_init = cfg[CFG_FRONT][FRONT_AGC_INIT_LSB+:AGC_W];
    csr.front_cfg.drift = cfg[CFG_DRIFT][DRIFT_W-1:0];
    csr.front_cfg.nco_freq = cfg[CFG_NCO_FREQ][NCO_W-1:0];

    csr.acq_cfg.chip_shift = cfg[CFG_ACQ0][ACQ_CHIP_SHIFT_LSB+:3];
    csr.acq_cfg.thresh_mult = cfg[CFG_ACQ0][ACQ_THRESH_MULT_LSB+:8];
    csr.acq_cfg.confirm_syms = cfg[CFG_ACQ0][ACQ_CONFIRM_SYMS_LSB+:4];
    csr.acq_cfg.cfo_pairs = cfg[CFG_ACQ0][ACQ_CFO_PAIRS_LSB+:4];
    csr.acq_cfg.rake_before = cfg[CFG_ACQ1][ACQ_RAKE_BEFORE_LSB+:5];
    csr.acq_cfg.rake_after = cfg[CFG_ACQ1][ACQ_RAKE_AFTER_LSB+:5];
    csr.acq_cfg.fp_guard = cfg[CFG_ACQ1][ACQ_FP_GUARD_LSB+:6];

    csr.sfd_cfg.detect_frac = cfg[CFG_SFD][7:0];
    csr.sfd_cfg.offset_frac = cfg[CFG_SFD][SFD_OFFSET_FRAC_LSB+:8];
    csr.sfd_cfg.offset_en = cfg[CFG_SFD][SFD_OFFSET_EN_BIT];
    csr.sfd_cfg.sfd_timeout = cfg[CFG_SFD_TIMEOUT][SFD_TIMEOUT_LSB+:PRE_SYMS_W];
    csr.sfd_cfg.rx_window = cfg[CFG_RX_WINDOW];

    csr.pcir_cfg.settle_syms = cfg[CFG_PCIR][7:0];

    csr.fp_pre_cfg.thresh_mult = cfg[CFG_FP_PRE][FP_THRESH_MULT_LSB+:8];
    csr.fp_pre_cfg.sidelobe_shift = cfg[CFG_FP_PRE][FP_SIDELOBE_SHIFT_LSB+:4];
    csr.fp_pre_cfg.floor_margin = cfg[CFG_FP_PRE][FP_FLOOR_MARGIN_LSB+:4];
    csr.fp_pre_cfg.bound = cfg[CFG_FP_PRE][FP_BOUND_LSB+:CIR_IDX_W];
    csr.fp_pre_cfg.tail_start = cfg[CFG_FP_PRE_TAIL][FP_TAIL_START_LSB+:CIR_IDX_W];
    csr.fp_pre_cfg.tail_log2 = cfg[CFG_FP_PRE_TAIL][FP_TAIL_LOG2_LSB+:4];

  end

  // TIMESTAMP FIELDS
  // Registered so that the timestamp unit and the relay checker take them
  // from a flop. The copy is one cycle behind the words and the round, which
  // is earlier than any start that can use it.
  localparam ts_cfg_t TS_CFG_RESET = '{
      tx_time: {CFG_RESET[CFG_TX_TIME_HI][TS_HI_W-1:0], CFG_RESET[CFG_TX_TIME_LO]},
      tx_ant_dly: CFG_RESET[CFG_TX_ANT_DLY][15:0],
      rx_ant_dly: CFG_RESET[CFG_RX_ANT_DLY][15:0],
      tx_lead: CFG_RESET[CFG_TX_LEAD][15:0]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.ts_cfg <= TS_CFG_RESET;
    end else begin
      csr.ts_cfg.tx_time <= round.active ? round.tx_time :
          {cfg[CFG_TX_TIME_HI][TS_HI_W-1:0], cfg[CFG_TX_TIME_LO]};
      csr.ts_cfg.tx_ant_dly <= cfg[CFG_TX_ANT_DLY][15:0];
      csr.ts_cfg.rx_ant_dly <= cfg[CFG_RX_ANT_DLY][15:0];
      csr.ts_cfg.tx_lead <= cfg[CFG_TX_LEAD][15:0];
    end
  end

  // Element j sits in word j/16 at bits 2(j%16)+1:2(j%16), which is the packed
  // order of the tables. A 2'b10 element is kept as written.
  assign csr.code = cfg[CFG_CODE+:CODE_WORDS];
  assign csr.sfd_pattern = cfg[CFG_SFD_PATTERN+:SFD_PATTERN_WORDS];

endmodule

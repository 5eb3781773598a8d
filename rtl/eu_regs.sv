// APB4 register block with commands, interrupt and preamble tap readout.
module eu_regs
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq,

    eu_csr_if.regs     csr,
    eu_tap_rd_if.regs  tap_rd,
    eu_sts_rd_if.user  sts_rd,
    eu_reg_bus_if.regs loop_bus,
    eu_reg_bus_if.regs sts_bus,
    eu_reg_bus_if.regs relay_bus,
    eu_reg_bus_if.regs key_bus,
    eu_reg_bus_if.regs round_bus,
    eu_reg_bus_if.regs fifo_bus,
    eu_round_if.regs   round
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
  localparam int unsigned PRE_FP_INDEX_LSB = 0;
  localparam int unsigned PRE_FP_PEAK_LSB = 16;
  localparam int unsigned PRE_FP_FOUND_LSB = 31;
  localparam int unsigned POWER_SHIFT = POWER_W - APB_DATA_W;  // top 32 bits of a power

  localparam int unsigned CTRL_BITS = CTRL_TIMER_LOAD + 1;
  localparam int unsigned STICKY_BITS = STICKY_LOOP_SAT + 1;
  localparam int unsigned TS_HI_W = TS_W - APB_DATA_W;
  localparam int unsigned TAP_HALF_LSB = 2;  // I word, then Q word
  localparam int unsigned TAP_IDX_LSB = 3;

  // UNIT RANGES
  localparam int unsigned LOOP_RANGE_LSB = 6;
  localparam int unsigned STS_RANGE_LSB = 6;
  localparam int unsigned RELAY_RANGE_LSB = 7;
  localparam int unsigned KEY_RANGE_LSB = 8;
  localparam int unsigned ROUND_RANGE_LSB = 8;
  localparam int unsigned FIFO_RANGE_LSB = 8;

  // CONFIGURATION WORDS
  typedef enum int unsigned {
    CFG_FRAME,
    CFG_PRE_LEN,
    CFG_RX_WINDOW,
    CFG_SFD_TIMEOUT,
    CFG_FRONT,
    CFG_DRIFT,
    CFG_NCO_FREQ,
    CFG_ACQ0,
    CFG_ACQ1,
    CFG_PCIR,
    CFG_SFD,
    CFG_FP_PRE,
    CFG_FP_PRE_TAIL,
    CFG_TX_TIME_LO,
    CFG_TX_TIME_HI,
    CFG_TX_ANT_DLY,
    CFG_RX_ANT_DLY,
    CFG_TX_LEAD,
    CFG_CODE
  } cfg_word_e;

  localparam int unsigned CFG_SFD_PATTERN = CFG_CODE + CODE_WORDS;
  localparam int unsigned CFG_WORDS = CFG_SFD_PATTERN + SFD_PATTERN_WORDS;

  typedef logic [CFG_WORDS-1:0][APB_ADDR_W-1:0] cfg_addr_table_t;
  typedef logic [CFG_WORDS-1:0][APB_DATA_W-1:0] cfg_word_table_t;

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
        field(32, FRONT_AGC_INIT_LSB, AGC_W);
    words[CFG_ACQ0] = field(4, ACQ_CHIP_SHIFT_LSB, 3) | field(64, ACQ_THRESH_MULT_LSB, 8) |
        field(3, ACQ_CONFIRM_SYMS_LSB, 4) | field(8, ACQ_CFO_PAIRS_LSB, 4);
    words[CFG_ACQ1] = field(2, ACQ_RAKE_BEFORE_LSB, 5) | field(4, ACQ_RAKE_AFTER_LSB, 5) |
        field(16, ACQ_FP_GUARD_LSB, 6);
    words[CFG_PCIR] = field(8, 0, 8);
    words[CFG_SFD] = field(128, 0, 8) | field(128, SFD_OFFSET_FRAC_LSB, 8) |
        field(1, SFD_OFFSET_EN_BIT, 1);
    words[CFG_FP_PRE] = field(64, FP_THRESH_MULT_LSB, 8) | field(4, FP_SIDELOBE_SHIFT_LSB, 4) |
        field(2, FP_FLOOR_MARGIN_LSB, 4) | field(32, FP_BOUND_LSB, CIR_IDX_W);
    words[CFG_FP_PRE_TAIL] = field(64, FP_TAIL_START_LSB, CIR_IDX_W) |
        field(5, FP_TAIL_LOG2_LSB, 4);
    words[CFG_TX_LEAD] = field(64, 0, 16);
    return words;
  endfunction

  localparam cfg_addr_table_t CFG_ADDR = cfg_addresses();
  localparam cfg_word_table_t CFG_MASK = cfg_masks();
  localparam cfg_word_table_t CFG_RESET = cfg_resets();

  // ADDRESS DECODE
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_STICKY,
    SEL_CFG,
    SEL_TIMER_LO,
    SEL_TIMER_HI,
    SEL_RX_TS_LO,
    SEL_RX_TS_HI,
    SEL_TX_TS_LO,
    SEL_TX_TS_HI,
    SEL_PRE_FP,
    SEL_PRE_FP_POWER,
    SEL_PRE_PEAK_POWER,
    SEL_PRE_NOISE,
    SEL_ACQ_STATUS,
    SEL_ACQ_EARLY,
    SEL_FRONT_STATUS,
    SEL_TAP,
    SEL_STS_TAP,
    SEL_LOOP,
    SEL_STS,
    SEL_RELAY,
    SEL_KEY,
    SEL_ROUND,
    SEL_FIFO
  } reg_sel_e;

  typedef enum logic [1:0] {
    TAP_IDLE,
    TAP_WAIT,
    TAP_DONE
  } tap_state_e;

  logic                      access;
  logic      [CFG_WORDS-1:0] cfg_hit;
  reg_sel_e                  sel;
  logic                      read_only;
  logic                      frame_active;
  logic                      config_locked;  // a frame or a round is active
  logic                      access_error;
  logic                      window_sel;  // a tap window, answered after a read
  logic                      range_sel;  // a unit range, answered by its unit
  logic                      reg_write;
  logic                      reg_read;
  apb_data_t                 byte_mask;
  apb_data_t                 write_bits;  // pwdata limited to strobed lanes

  assign access = rst_n && psel && penable;
  assign frame_active = csr.rx_state != RX_IDLE || csr.tx_busy || csr.cir_busy || csr.sts_busy ||
      csr.relay_busy;
  assign config_locked = frame_active || round.active;

  always_comb begin
    for (int unsigned k = 0; k < CFG_WORDS; k++) begin
      cfg_hit[k] = paddr == CFG_ADDR[k];
    end
  end

  always_comb begin
    case (paddr)
      REG_ID: sel = SEL_ID;
      REG_CTRL: sel = SEL_CTRL;
      REG_STATUS: sel = SEL_STATUS;
      REG_IRQ_STATUS: sel = SEL_IRQ_STATUS;
      REG_IRQ_ENABLE: sel = SEL_IRQ_ENABLE;
      REG_STICKY: sel = SEL_STICKY;
      REG_TIMER_LO: sel = SEL_TIMER_LO;
      REG_TIMER_HI: sel = SEL_TIMER_HI;
      REG_RX_TS_LO: sel = SEL_RX_TS_LO;
      REG_RX_TS_HI: sel = SEL_RX_TS_HI;
      REG_TX_TS_LO: sel = SEL_TX_TS_LO;
      REG_TX_TS_HI: sel = SEL_TX_TS_HI;
      REG_PRE_FP: sel = SEL_PRE_FP;
      REG_PRE_FP_POWER: sel = SEL_PRE_FP_POWER;
      REG_PRE_PEAK_POWER: sel = SEL_PRE_PEAK_POWER;
      REG_PRE_NOISE: sel = SEL_PRE_NOISE;
      REG_ACQ_STATUS: sel = SEL_ACQ_STATUS;
      REG_ACQ_EARLY: sel = SEL_ACQ_EARLY;
      REG_FRONT_STATUS: sel = SEL_FRONT_STATUS;
      default: begin
        if (|cfg_hit) begin
          sel = SEL_CFG;
        end else if (paddr[1:0] != 2'b00) begin
          sel = SEL_NONE;
        end else if (paddr >= TAP_WINDOW_BASE && paddr <= TAP_WINDOW_END) begin
          sel = SEL_TAP;
        end else if (paddr >= STS_TAP_WINDOW_BASE && paddr <= STS_TAP_WINDOW_END) begin
          sel = SEL_STS_TAP;
        end else if (paddr[APB_ADDR_W-1:LOOP_RANGE_LSB] == REG_LOOP_BASE[APB_ADDR_W-1:LOOP_RANGE_LSB])
        begin
          sel = SEL_LOOP;
        end else if (paddr[APB_ADDR_W-1:STS_RANGE_LSB] == REG_STS_BASE[APB_ADDR_W-1:STS_RANGE_LSB])
        begin
          sel = SEL_STS;
        end else if (paddr[APB_ADDR_W-1:RELAY_RANGE_LSB] ==
                     REG_RELAY_BASE[APB_ADDR_W-1:RELAY_RANGE_LSB]) begin
          sel = SEL_RELAY;
        end else if (paddr[APB_ADDR_W-1:KEY_RANGE_LSB] == REG_KEY_BASE[APB_ADDR_W-1:KEY_RANGE_LSB])
        begin
          sel = SEL_KEY;
        end else if (paddr[APB_ADDR_W-1:ROUND_RANGE_LSB] ==
                     REG_ROUND_BASE[APB_ADDR_W-1:ROUND_RANGE_LSB]) begin
          sel = SEL_ROUND;
        end else if (paddr[APB_ADDR_W-1:FIFO_RANGE_LSB] == REG_FIFO_BASE[APB_ADDR_W-1:FIFO_RANGE_LSB])
        begin
          sel = SEL_FIFO;
        end else begin
          sel = SEL_NONE;
        end
      end
    endcase
  end

  always_comb begin
    case (sel)
      SEL_CTRL, SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_STICKY, SEL_CFG, SEL_TIMER_LO, SEL_TIMER_HI,
          SEL_LOOP, SEL_STS, SEL_RELAY, SEL_KEY, SEL_ROUND, SEL_FIFO:
      read_only = 1'b0;
      default: read_only = 1'b1;
    endcase
  end

  assign window_sel = sel == SEL_TAP || sel == SEL_STS_TAP;
  assign range_sel = sel == SEL_LOOP || sel == SEL_STS || sel == SEL_RELAY || sel == SEL_KEY ||
      sel == SEL_ROUND || sel == SEL_FIFO;

  // Every mapped address is word aligned, so the exact compares above also
  // reject paddr[1:0] != 0.
  assign access_error = sel == SEL_NONE || (pwrite && read_only) ||
      (pwrite && sel == SEL_CFG && config_locked);
  assign reg_write = access && pwrite && !access_error && !range_sel;
  assign reg_read = access && !pwrite && !access_error && !window_sel && !range_sel;

  always_comb begin
    for (int unsigned b = 0; b < APB_STRB_W; b++) begin
      byte_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end
  assign write_bits = pwdata & byte_mask;

  // CONFIGURATION
  cfg_word_table_t cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= CFG_RESET;
    end else if (reg_write && sel == SEL_CFG) begin
      for (int unsigned k = 0; k < CFG_WORDS; k++) begin
        if (cfg_hit[k]) begin
          cfg[k] <= ((cfg[k] & ~byte_mask) | write_bits) & CFG_MASK[k];
        end
      end
    end
  end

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

    csr.ts_cfg.tx_time = round.active ? round.tx_time :
        {cfg[CFG_TX_TIME_HI][TS_HI_W-1:0], cfg[CFG_TX_TIME_LO]};
    csr.ts_cfg.tx_ant_dly = cfg[CFG_TX_ANT_DLY][15:0];
    csr.ts_cfg.rx_ant_dly = cfg[CFG_RX_ANT_DLY][15:0];
    csr.ts_cfg.tx_lead = cfg[CFG_TX_LEAD][15:0];
  end

  // Element j sits in word j/16 at bits 2(j%16)+1:2(j%16), which is the packed
  // order of the tables. A 2'b10 element is kept as written.
  assign csr.code = cfg[CFG_CODE+:CODE_WORDS];
  assign csr.sfd_pattern = cfg[CFG_SFD_PATTERN+:SFD_PATTERN_WORDS];

  // COMMANDS
  logic [CTRL_BITS-1:0] command;
  logic                 ctrl_write;
  logic                 abort_request;
  logic                 pair_ok;
  logic                 sts_ok;
  logic                 rx_allowed;
  logic                 tx_allowed;
  logic                 arm_error;

  assign ctrl_write = reg_write && sel == SEL_CTRL;
  assign command = ctrl_write ? write_bits[CTRL_BITS-1:0] : '0;
  assign abort_request = command[CTRL_ABORT] || command[CTRL_ZEROIZE];
  assign pair_ok = pair_legal(frame_cfg.code_len, frame_cfg.delta_log2);
  assign sts_ok = sts_legal(
      csr.sts_cfg.segs, csr.sts_cfg.seg_kchips, csr.sts_cfg.gap0
  ) && (csr.sts_cfg.segs == '0 || csr.key_valid);
  assign rx_allowed = pair_ok && sts_ok && !frame_active && !round.active;
  assign tx_allowed = pair_ok && sts_ok && !csr.tx_busy && !round.active;
  assign round.start_ok = pair_ok && sts_ok && !frame_active && csr.sfd_cfg.rx_window != '0;

  // A start that shares its write with ABORT or ZEROIZE is dropped without an
  // arm error, because the abort is what the write asked for.
  assign arm_error = (command[CTRL_RX_START] && !abort_request && !rx_allowed) ||
      (command[CTRL_TX_START] && !abort_request && !tx_allowed) ||
      (command[CTRL_TIMER_LOAD] && config_locked);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rx_start <= 1'b0;
      csr.tx_start <= 1'b0;
      csr.abort <= 1'b0;
      csr.zeroize <= 1'b0;
      csr.timer_load <= 1'b0;
    end else begin
      csr.rx_start <= (command[CTRL_RX_START] && !abort_request && rx_allowed) || round.rx_start;
      csr.tx_start <= (command[CTRL_TX_START] && !abort_request && tx_allowed) || round.tx_start;
      csr.abort <= abort_request || round.frame_abort;
      csr.zeroize <= command[CTRL_ZEROIZE];
      csr.timer_load <= command[CTRL_TIMER_LOAD] && !config_locked;
    end
  end

  // TIMER
  apb_data_t                 timer_lo;
  logic      [  TS_HI_W-1:0] timer_hi;
  logic      [  TS_HI_W-1:0] counter_hi_snapshot;
  logic      [CYCLE_LSB-1:0] unused_timer_lo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_lo <= '0;
      timer_hi <= '0;
      counter_hi_snapshot <= '0;
    end else begin
      if (reg_write && sel == SEL_TIMER_LO) begin
        timer_lo <= (timer_lo & ~byte_mask) | write_bits;
      end
      if (reg_write && sel == SEL_TIMER_HI) begin
        timer_hi <= (timer_hi & ~byte_mask[TS_HI_W-1:0]) | write_bits[TS_HI_W-1:0];
      end
      if (reg_read && sel == SEL_TIMER_LO) begin
        counter_hi_snapshot <= csr.counter[TS_W-1:APB_DATA_W];
      end
    end
  end

  assign csr.timer_value = {timer_hi, timer_lo[APB_DATA_W-1:CYCLE_LSB], CYCLE_LSB'(0)};
  assign unused_timer_lo = timer_lo[CYCLE_LSB-1:0];

  // INTERRUPTS AND STICKY FLAGS
  logic [   IRQ_BITS-1:0] irq_status;
  logic [   IRQ_BITS-1:0] irq_enable;
  logic [   IRQ_BITS-1:0] irq_set;
  logic [   IRQ_BITS-1:0] irq_clear;
  logic [STICKY_BITS-1:0] sticky;
  logic [STICKY_BITS-1:0] sticky_set;
  logic [STICKY_BITS-1:0] sticky_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_RX_DONE] = csr.rx_evt.rx_done;
    irq_set[IRQ_RX_TIMEOUT] = csr.rx_evt.rx_timeout;
    irq_set[IRQ_SFD_TIMEOUT] = csr.rx_evt.sfd_timeout;
    irq_set[IRQ_SAMPLE_GAP] = csr.rx_evt.sample_gap;
    irq_set[IRQ_PLL_LOSS] = csr.rx_evt.pll_loss || csr.tx_evt.pll_loss;
    irq_set[IRQ_TX_DONE] = csr.tx_evt.tx_done;
    irq_set[IRQ_TX_LATE] = csr.tx_evt.tx_late;
    irq_set[IRQ_ARM_ERROR] = arm_error || round.arm_error;
    irq_set[IRQ_CIR_DONE] = csr.cir_done;
    irq_set[IRQ_SATURATION] = csr.acc_sat || csr.tap_sat || csr.sts_sat || csr.loop_sat;
    irq_set[IRQ_DETECT] = csr.rx_evt.detect;
    irq_set[IRQ_SFD_DETECT] = csr.rx_evt.sfd_detect;
    irq_set[IRQ_RELAY_DONE] = csr.relay_done;
    irq_set[IRQ_ROUND_DONE] = round.round_done;
    irq_set[IRQ_RECORD] = round.record;

    sticky_set = '0;
    sticky_set[STICKY_ACC_SAT] = csr.acc_sat;
    sticky_set[STICKY_TAP_SAT] = csr.tap_sat;
    sticky_set[STICKY_STS_SAT] = csr.sts_sat;
    sticky_set[STICKY_FIFO_OVF] = round.fifo_ovf;
    sticky_set[STICKY_LOOP_SAT] = csr.loop_sat;
  end

  assign irq_clear = (reg_write && sel == SEL_IRQ_STATUS) ? write_bits[IRQ_BITS-1:0] : '0;
  assign sticky_clear = (reg_write && sel == SEL_STICKY) ? write_bits[STICKY_BITS-1:0] : '0;

  // Set wins over a clear in the same cycle, so no event is lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      sticky <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      sticky <= (sticky & ~sticky_clear) | sticky_set;
      if (reg_write && sel == SEL_IRQ_ENABLE) begin
        irq_enable <= (irq_enable & ~byte_mask[IRQ_BITS-1:0]) | write_bits[IRQ_BITS-1:0];
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // RESULTS
  ts_t       rx_ts;
  ts_t       tx_ts;
  apb_data_t pre_fp_word;
  apb_data_t pre_fp_power;
  apb_data_t pre_peak_power;
  apb_data_t pre_noise;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_ts <= '0;
      tx_ts <= '0;
      pre_fp_word <= '0;
      pre_fp_power <= '0;
      pre_peak_power <= '0;
      pre_noise <= '0;
    end else begin
      if (csr.rx_ts_valid) begin
        rx_ts <= csr.rx_ts;
      end
      if (csr.tx_ts_valid) begin
        tx_ts <= csr.tx_ts;
      end
      if (csr.pre_fp_valid) begin
        pre_fp_word <= '0;
        pre_fp_word[PRE_FP_INDEX_LSB+:FP_IDX_W] <= csr.pre_fp.first_path;
        pre_fp_word[PRE_FP_PEAK_LSB+:CIR_IDX_W] <= csr.pre_fp.peak_idx;
        pre_fp_word[PRE_FP_FOUND_LSB] <= csr.pre_fp.found;
        pre_fp_power <= csr.pre_fp.fp_power[POWER_W-1:POWER_SHIFT];
        pre_peak_power <= csr.pre_fp.peak_power[POWER_W-1:POWER_SHIFT];
        pre_noise <= csr.pre_fp.noise[POWER_W-1:POWER_SHIFT];
      end
    end
  end

  // TAP READOUT
  // One sequence serves both windows, so at most one tap read is in flight.
  tap_state_e tap_state;
  logic       tap_sts;  // the read goes to the STS taps
  logic       tap_q_half;
  apb_data_t  tap_word;
  logic       tap_error;
  logic       tap_start;
  logic       tap_answer;
  logic       tap_answer_err;

  assign tap_start = access && !pwrite && window_sel && tap_state == TAP_IDLE;
  assign tap_answer = tap_sts ? (sts_rd.ack || sts_rd.err) : (tap_rd.ack || tap_rd.err);
  assign tap_answer_err = tap_sts ? sts_rd.err : tap_rd.err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_state <= TAP_IDLE;
      tap_rd.req <= 1'b0;
      tap_rd.addr <= '0;
      sts_rd.req <= 1'b0;
      sts_rd.addr <= '0;
      tap_sts <= 1'b0;
      tap_q_half <= 1'b0;
      tap_word <= '0;
      tap_error <= 1'b0;
    end else begin
      case (tap_state)
        TAP_IDLE: begin
          if (tap_start) begin
            tap_state   <= TAP_WAIT;
            tap_rd.req  <= sel == SEL_TAP;
            tap_rd.addr <= paddr[TAP_IDX_LSB+:CIR_IDX_W];
            sts_rd.req  <= sel == SEL_STS_TAP;
            sts_rd.addr <= paddr[TAP_IDX_LSB+:STS_TAP_IDX_W];
            tap_sts     <= sel == SEL_STS_TAP;
            tap_q_half  <= paddr[TAP_HALF_LSB];
          end
        end
        TAP_WAIT: begin
          if (tap_answer) begin
            tap_state  <= TAP_DONE;
            tap_rd.req <= 1'b0;
            sts_rd.req <= 1'b0;
            tap_error  <= tap_answer_err;
            if (tap_answer_err) begin
              tap_word <= '0;
            end else if (tap_sts) begin
              tap_word <= tap_q_half ? APB_DATA_W'(sts_rd.data.q) : APB_DATA_W'(sts_rd.data.i);
            end else begin
              tap_word <= tap_q_half ? APB_DATA_W'(tap_rd.data.q) : APB_DATA_W'(tap_rd.data.i);
            end
          end
        end
        TAP_DONE: tap_state <= TAP_IDLE;
        default:  tap_state <= TAP_IDLE;
      endcase
    end
  end

  // UNIT RANGES
  // The access phase goes to the unit whose range holds the address, and the
  // unit answers in its own time with its own error.
  logic      range_ready;
  logic      range_err;
  apb_data_t range_rdata;

  always_comb begin
    loop_bus.sel  = access && sel == SEL_LOOP;
    sts_bus.sel   = access && sel == SEL_STS;
    relay_bus.sel = access && sel == SEL_RELAY;
    key_bus.sel   = access && sel == SEL_KEY;
    round_bus.sel = access && sel == SEL_ROUND;
    fifo_bus.sel  = access && sel == SEL_FIFO;
  end

  assign loop_bus.write = pwrite;
  assign loop_bus.offset = paddr[REG_RANGE_W-1:0] - REG_LOOP_BASE[REG_RANGE_W-1:0];
  assign loop_bus.wdata = pwdata;
  assign loop_bus.strb = pstrb;
  assign loop_bus.secure = !pprot[1];
  assign loop_bus.locked = config_locked;

  assign sts_bus.write = pwrite;
  assign sts_bus.offset = paddr[REG_RANGE_W-1:0] - REG_STS_BASE[REG_RANGE_W-1:0];
  assign sts_bus.wdata = pwdata;
  assign sts_bus.strb = pstrb;
  assign sts_bus.secure = !pprot[1];
  assign sts_bus.locked = config_locked;

  assign relay_bus.write = pwrite;
  assign relay_bus.offset = paddr[REG_RANGE_W-1:0] - REG_RELAY_BASE[REG_RANGE_W-1:0];
  assign relay_bus.wdata = pwdata;
  assign relay_bus.strb = pstrb;
  assign relay_bus.secure = !pprot[1];
  assign relay_bus.locked = config_locked;

  assign key_bus.write = pwrite;
  assign key_bus.offset = paddr[REG_RANGE_W-1:0] - REG_KEY_BASE[REG_RANGE_W-1:0];
  assign key_bus.wdata = pwdata;
  assign key_bus.strb = pstrb;
  assign key_bus.secure = !pprot[1];
  assign key_bus.locked = config_locked;

  // The round range adds its own round lock to this one.
  assign round_bus.write = pwrite;
  assign round_bus.offset = paddr[REG_RANGE_W-1:0] - REG_ROUND_BASE[REG_RANGE_W-1:0];
  assign round_bus.wdata = pwdata;
  assign round_bus.strb = pstrb;
  assign round_bus.secure = !pprot[1];
  assign round_bus.locked = frame_active;

  assign fifo_bus.write = pwrite;
  assign fifo_bus.offset = paddr[REG_RANGE_W-1:0] - REG_FIFO_BASE[REG_RANGE_W-1:0];
  assign fifo_bus.wdata = pwdata;
  assign fifo_bus.strb = pstrb;
  assign fifo_bus.secure = !pprot[1];
  assign fifo_bus.locked = frame_active;

  always_comb begin
    case (sel)
      SEL_LOOP: begin
        range_ready = loop_bus.ready;
        range_err   = loop_bus.err;
        range_rdata = loop_bus.rdata;
      end
      SEL_STS: begin
        range_ready = sts_bus.ready;
        range_err   = sts_bus.err;
        range_rdata = sts_bus.rdata;
      end
      SEL_RELAY: begin
        range_ready = relay_bus.ready;
        range_err   = relay_bus.err;
        range_rdata = relay_bus.rdata;
      end
      SEL_KEY: begin
        range_ready = key_bus.ready;
        range_err   = key_bus.err;
        range_rdata = key_bus.rdata;
      end
      SEL_ROUND: begin
        range_ready = round_bus.ready;
        range_err   = round_bus.err;
        range_rdata = round_bus.rdata;
      end
      SEL_FIFO: begin
        range_ready = fifo_bus.ready;
        range_err   = fifo_bus.err;
        range_rdata = fifo_bus.rdata;
      end
      default: begin
        range_ready = 1'b0;
        range_err   = 1'b0;
        range_rdata = '0;
      end
    endcase
  end

  // READ DATA
  apb_data_t status_word;
  apb_data_t read_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_RX_BUSY] = csr.rx_state != RX_IDLE;
    status_word[STATUS_TX_BUSY] = csr.tx_busy;
    status_word[STATUS_CIR_BUSY] = csr.cir_busy;
    status_word[STATUS_PLL_LOCKED] = csr.pll_locked;
    status_word[STATUS_LOCKED] = config_locked;
    status_word[STATUS_KEY_VALID] = csr.key_valid;
    status_word[STATUS_RX_STATE+:3] = csr.rx_state;
    status_word[STATUS_SFD_OFFSET+:SFD_OFFSET_W+1] = csr.sfd_offset;
  end

  always_comb begin
    read_word = '0;
    case (sel)
      SEL_ID: read_word = BLOCK_ID;
      SEL_STATUS: read_word = status_word;
      SEL_IRQ_STATUS: read_word = APB_DATA_W'(irq_status);
      SEL_IRQ_ENABLE: read_word = APB_DATA_W'(irq_enable);
      SEL_STICKY: read_word = APB_DATA_W'(sticky);
      SEL_CFG: begin
        for (int unsigned k = 0; k < CFG_WORDS; k++) begin
          read_word |= cfg_hit[k] ? cfg[k] : '0;
        end
      end
      SEL_TIMER_LO: read_word = csr.counter[APB_DATA_W-1:0];
      SEL_TIMER_HI: read_word = APB_DATA_W'(counter_hi_snapshot);
      SEL_RX_TS_LO: read_word = rx_ts[APB_DATA_W-1:0];
      SEL_RX_TS_HI: read_word = APB_DATA_W'(rx_ts[TS_W-1:APB_DATA_W]);
      SEL_TX_TS_LO: read_word = tx_ts[APB_DATA_W-1:0];
      SEL_TX_TS_HI: read_word = APB_DATA_W'(tx_ts[TS_W-1:APB_DATA_W]);
      SEL_PRE_FP: read_word = pre_fp_word;
      SEL_PRE_FP_POWER: read_word = pre_fp_power;
      SEL_PRE_PEAK_POWER: read_word = pre_peak_power;
      SEL_PRE_NOISE: read_word = pre_noise;
      SEL_ACQ_STATUS: read_word = APB_DATA_W'(csr.coarse_freq);
      SEL_ACQ_EARLY: read_word = APB_DATA_W'(csr.early_chips);
      SEL_FRONT_STATUS: read_word = APB_DATA_W'(csr.agc_code);
      SEL_TAP, SEL_STS_TAP: read_word = tap_word;
      SEL_LOOP, SEL_STS, SEL_RELAY, SEL_KEY, SEL_ROUND, SEL_FIFO: read_word = range_rdata;
      default: read_word = '0;
    endcase
  end

  // APB RESPONSE
  always_comb begin
    if (range_sel) begin
      pready = access && range_ready;
    end else begin
      pready = access && (pwrite || !window_sel || tap_state == TAP_DONE);
    end
    pslverr = pready && (access_error || (window_sel && tap_error) || (range_sel && range_err));
    prdata  = (pready && !pwrite && !pslverr) ? read_word : '0;
  end

  // UNUSED
  logic unused_inputs;

  assign unused_inputs = ^{pprot[2], pprot[0], csr.sts_cfg.spacing8, csr.sts_cfg.gap,
      csr.sts_cfg.margin, csr.pre_fp.src, csr.pre_fp.fp_power[POWER_SHIFT-1:0],
      csr.pre_fp.peak_power[POWER_SHIFT-1:0], csr.pre_fp.noise[POWER_SHIFT-1:0], unused_timer_lo};

endmodule

// Shared widths, encodings, types and register map of the baseband.
package eu_pkg;

  // TIME BASE
  localparam int unsigned LANES = 4;  // samples per cycle
  localparam int unsigned CHIP_LANES = 2;  // chips per cycle
  localparam int unsigned LANE_W = 2;
  localparam int unsigned TS_W = 40;
  localparam int unsigned UNITS_PER_SAMPLE = 64;
  localparam int unsigned UNITS_PER_CHIP = 128;
  localparam int unsigned UNITS_PER_CYCLE = 256;
  localparam int unsigned FRAC_W = 6;  // 1/64 sample, one time unit
  localparam int unsigned CYCLE_LSB = 8;  // first counter bit that counts cycles

  typedef logic [TS_W-1:0] ts_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [FRAC_W-1:0] frac_t;

  // Fixed pipeline latencies, in cycles. Each unit pads its path to exactly
  // this figure, and the timestamp unit subtracts the sum from the RX time.
  localparam int unsigned FRONT_LATENCY = 12;  // ADC port to stream output
  localparam int unsigned TIMEBASE_LATENCY = 2;  // stream to frame timebase output
  localparam int unsigned RX_PORT_LATENCY = FRONT_LATENCY + TIMEBASE_LATENCY;
  localparam int unsigned TX_PORT_LATENCY = 3;  // start pulse to first chip at the port

  // SAMPLES AND CHIPS
  localparam int unsigned ADC_W = 6;
  localparam int unsigned SAMPLE_W = 8;
  localparam int signed SAMPLE_MAX = 127;
  localparam int unsigned CHIP_SUM_W = 4;  // requantized chip sums in acquisition
  localparam int unsigned CORR_W = 11;  // acquisition correlator output, |Y| <= 128 * 7 per rail

  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef struct packed {
    sample_t q;
    sample_t i;
  } csample_t;

  typedef struct packed {
    logic signed [CORR_W-1:0] q;
    logic signed [CORR_W-1:0] i;
  } corr_t;

  // A ternary element is its own value in two's complement; 2'b10 is never loaded
  // and reads as zero.
  typedef logic [1:0] trit_t;
  localparam trit_t TRIT_ZERO = 2'b00;
  localparam trit_t TRIT_POS = 2'b01;
  localparam trit_t TRIT_NEG = 2'b11;

  // FRAME FORMAT
  localparam int unsigned CODE_LEN_MIN = 15;
  localparam int unsigned CODE_LEN_MAX = 128;
  localparam int unsigned CODE_LEN_W = 8;
  localparam int unsigned CODE_IDX_W = 7;
  localparam int unsigned DELTA_LOG2_MIN = 1;
  localparam int unsigned DELTA_LOG2_MAX = 5;
  localparam int unsigned DELTA_LOG2_W = 3;
  localparam int unsigned SYM_CHIPS_MAX = 512;
  localparam int unsigned SYM_SAMPLES_MIN = 60;
  localparam int unsigned SYM_SAMPLES_MAX = 1024;
  localparam int unsigned SYM_ADDR_W = 10;  // sample address within a symbol
  localparam int unsigned SYM_LEN_W = 11;  // N up to 1,024
  localparam int unsigned CHIP_ADDR_W = 9;  // chip address within a symbol
  localparam int unsigned PRE_SYMS_MIN = 16;
  localparam int unsigned PRE_SYMS_MAX = 4096;
  localparam int unsigned PRE_SYMS_W = 13;
  localparam int unsigned SFD_LEN_MIN = 4;
  localparam int unsigned SFD_LEN_MAX = 64;
  localparam int unsigned SFD_LEN_W = 7;
  localparam int unsigned SFD_IDX_W = 6;
  localparam int unsigned SFD_OFFSETS = 32;  // chip offsets of the SFD search
  localparam int unsigned SFD_OFFSET_W = 5;
  localparam int unsigned SYM_CNT_W = 14;

  // The frame origin sits D0 samples after the code start of the reference
  // path. D0 is the time acquisition has, after a symbol's last sample, to
  // deliver its soft value, and it must stay below the shortest symbol.
  localparam int unsigned D0_SAMPLES = 48;

  typedef logic [CODE_LEN_W-1:0] code_len_t;
  typedef logic [DELTA_LOG2_W-1:0] delta_log2_t;
  typedef logic [SYM_ADDR_W-1:0] sym_addr_t;
  typedef logic [SYM_LEN_W-1:0] sym_len_t;
  typedef logic [SYM_CNT_W-1:0] sym_cnt_t;
  typedef trit_t [CODE_LEN_MAX-1:0] code_table_t;
  typedef trit_t [SFD_LEN_MAX-1:0] sfd_pattern_t;

  // STS
  localparam int unsigned STS_SEGS_MAX = 4;
  localparam int unsigned STS_SEGS_W = 3;  // 0 is a frame with no STS, 1 to 4 segments
  localparam int unsigned STS_SEG_KCHIPS_W = 8;  // segment length in 1,024-chip blocks, 1 to 128
  localparam int unsigned STS_SEG_KCHIPS_MAX = 128;
  localparam int unsigned STS_GAP_W = 16;  // gaps in chips
  localparam int unsigned STS_GAP_ALIGN = 3;  // gaps are multiples of 8 chips, bits 2:0 ignored
  localparam int unsigned STS_GAP0_MIN = 256;  // chips from RMARKER to the first segment
  localparam int unsigned STS_MARGIN_W = 8;  // window margin in samples
  localparam int unsigned STS_PULSES_W = 18;  // up to 131,072 pulses in a frame
  localparam int unsigned STS_BLOCKS_W = 11;  // up to 1,024 keystream blocks in a frame
  localparam int unsigned STS_POS_W = 22;  // samples from the reference RMARKER to the frame end
  localparam int unsigned STS_TAPS_MAX = 256;
  localparam int unsigned STS_TAP_IDX_W = 8;
  localparam int unsigned STS_TAP_W = 25;
  localparam int unsigned STS_LANES = 64;  // complex accumulate lanes
  localparam int unsigned STS_ROWS = STS_LANES / LANES;  // 16 pulses overlap a sample
  localparam int unsigned STS_ROW_W = $clog2(STS_ROWS);
  localparam int unsigned AES_BLOCK_W = 128;
  localparam int unsigned AES_KEY_W = 128;
  localparam int unsigned KEY_WORDS = AES_KEY_W / 32;
  localparam int unsigned STS_CTR_WORDS = AES_BLOCK_W / 32;

  typedef logic [AES_BLOCK_W-1:0] aes_block_t;
  typedef logic [AES_KEY_W-1:0] aes_key_t;

  typedef struct packed {
    logic [STS_SEGS_W-1:0] segs;  // 0 no STS, 1 to 4 segments
    logic spacing8;  // pulse every 8 chips, else every 4
    logic [STS_SEG_KCHIPS_W-1:0] seg_kchips;  // 1 to 128
    logic [STS_GAP_W-1:0] gap0;  // RMARKER to the first segment, chips
    logic [STS_GAP_W-1:0] gap;  // between segments, chips
    logic [STS_MARGIN_W-1:0] margin;  // window start ahead of the early first path, samples
  } sts_cfg_t;

  typedef struct packed {
    logic signed [STS_TAP_W-1:0] q;
    logic signed [STS_TAP_W-1:0] i;
  } sts_tap_t;

  // CIR
  localparam int unsigned ACC_W = 20;
  localparam int unsigned TAP_W = 28;
  localparam int unsigned CIR_TAPS_MAX = 1024;
  localparam int unsigned CIR_IDX_W = 10;
  localparam int unsigned CIR_LEN_W = 11;
  localparam int unsigned FP_IDX_W = CIR_IDX_W + FRAC_W;  // index with 1/64 sample fraction
  localparam int unsigned ACC_SYMS_MAX = 4128;
  localparam int unsigned PCIR_BANKS = 8;
  localparam int unsigned PCIR_BANK_DEPTH = 128;
  localparam int unsigned PCIR_WORD_W = 2 * ACC_W + 2 * SAMPLE_W;
  localparam int unsigned PCIR_LANES = 32;
  localparam int unsigned POWER_W = 2 * TAP_W + 1;  // exact squared magnitude

  localparam int unsigned FP_LEVEL_W = 6;  // floor(log2) of a power
  localparam int unsigned FP_MAP_TAPS = 256;  // crossing map slots, window index modulo 256
  localparam int unsigned FP_MAP_SEL_W = $clog2(FP_MAP_TAPS);
  localparam int unsigned FP_PRE_BOUND_MAX = FP_MAP_TAPS - D0_SAMPLES - 1;  // keeps the window in the map
  localparam int unsigned FP_READS = 7;  // neighbourhood reads per job
  localparam int unsigned FP_SLOT_W = $clog2(FP_READS);

  typedef logic [CIR_IDX_W-1:0] cir_idx_t;
  typedef logic [CIR_LEN_W-1:0] cir_len_t;
  typedef logic [FP_IDX_W-1:0] fp_idx_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef struct packed {
    logic signed [TAP_W-1:0] q;
    logic signed [TAP_W-1:0] i;
  } tap_t;

  // FRONT
  localparam int unsigned NCO_W = 24;
  localparam int unsigned AGC_W = 6;
  localparam logic [AGC_W-1:0] AGC_INIT_RESET = 6'd32;  // FRONT_CFG AGC_INIT at reset
  localparam int unsigned DRIFT_W = 24;  // drift in 2^-24 sample per sample
  localparam int unsigned SOFT_W = 24;  // rake soft values and amplitudes

  localparam int unsigned CLOCK_OFFSET_W = 32;  // clock offset, signed, 2^-16 ppm

  typedef logic signed [NCO_W-1:0] nco_freq_t;
  // Remote oscillator rate relative to ours, positive when the remote runs fast
  typedef logic signed [CLOCK_OFFSET_W-1:0] clock_offset_t;
  typedef logic signed [DRIFT_W-1:0] drift_t;
  typedef logic signed [SOFT_W-1:0] soft_t;

  // FRAME FIT
  localparam int unsigned FIT_TIME_W = 21;  // cycles from the fit's clear, longest legal frame
  localparam int unsigned FIT_PHASE_W = 32;  // unwrapped carrier phase, 2^-16 turn
  localparam int unsigned FIT_WEIGHT_W = 12;  // energy of a phase sample, scale fixed per part
  localparam int unsigned FIT_PARTS = 2;  // preamble and SFD, STS

  typedef logic [FIT_TIME_W-1:0] fit_time_t;
  typedef logic signed [FIT_PHASE_W-1:0] fit_phase_t;
  typedef logic [FIT_WEIGHT_W-1:0] fit_weight_t;

  // RANGING
  localparam int unsigned TOF_W = 32;  // ToF words, signed, 2^-6 time unit
  typedef logic signed [TOF_W-1:0] tof_t;

  // ROUNDS
  localparam int unsigned ROUND_SLOTS_MAX = 8;
  localparam int unsigned ROUND_SLOT_W = 3;
  localparam int unsigned ROUND_NUM_W = 8;
  localparam int unsigned ROUND_INDEX_W = 4;  // Poll 0, slots 1 to M, Final M + 1
  localparam int unsigned STS_BLOCK_STEP_W = STS_BLOCKS_W;  // B, AES blocks per frame
  localparam int unsigned STS_BLOCK_OFFSET_W = STS_BLOCK_STEP_W + ROUND_INDEX_W;  // B i

  typedef logic [ROUND_SLOT_W-1:0] slot_t;
  typedef logic [ROUND_NUM_W-1:0] round_num_t;
  typedef logic [ROUND_INDEX_W-1:0] round_index_t;

  typedef enum logic [2:0] {
    END_NONE,
    END_DONE,
    END_CMD_ABORT,
    END_CTRL_ABORT,
    END_PLL_LOSS,
    END_POLL_LATE,
    END_NO_POLL
  } round_end_e;

  typedef struct packed {
    slot_t slots;  // M - 1
    logic responder;
    slot_t own_slot;
  } round_cfg_t;

  // RECEIVE STATE
  typedef enum logic [2:0] {
    RX_IDLE,
    RX_SEARCH,
    RX_PREAMBLE,
    RX_SFD,
    RX_STS,
    RX_CIR
  } rx_state_e;

  // CONFIGURATION
  typedef struct packed {
    code_len_t code_len;
    delta_log2_t delta_log2;
    logic [SFD_LEN_W-1:0] sfd_len;
    logic [PRE_SYMS_W-1:0] pre_syms;
    sym_len_t sym_samples;  // N = 2 L delta, formed at arm
  } frame_cfg_t;

  typedef struct packed {
    logic [3:0] dc_shift;
    logic agc_enable;
    logic [3:0] agc_window_log2;
    logic [7:0] agc_target;
    logic [AGC_W-1:0] agc_init;
    drift_t drift;
    nco_freq_t nco_freq;
  } front_cfg_t;

  typedef struct packed {
    logic [2:0] chip_shift;
    logic [7:0] thresh_mult;  // u4.4
    logic [3:0] confirm_syms;
    logic [3:0] cfo_pairs;
    logic [4:0] rake_before;  // chips
    logic [4:0] rake_after;  // chips
    logic [5:0] fp_guard;  // delay-spread guard in chips
  } acq_cfg_t;

  typedef struct packed {
    logic offset_en;  // SFD search per chip offset
    logic [7:0] offset_frac;  // u0.8 of the differential positions
    logic [7:0] detect_frac;  // u0.8 of the ideal score
    logic [PRE_SYMS_W-1:0] sfd_timeout;  // symbols after detection
    logic [31:0] rx_window;  // cycles, zero keeps the window open
  } sfd_cfg_t;

  typedef struct packed {logic [7:0] settle_syms;} pcir_cfg_t;

  typedef struct packed {
    logic [7:0] thresh_mult;  // u4.4 of the noise floor
    logic [3:0] sidelobe_shift;  // a tap 2^shift below a close later tap is a sidelobe, 0 disables
    logic [3:0] floor_margin;  // octaves of the peak-relative floor, 0 disables
    cir_idx_t bound;  // back-search bound in taps
    cir_idx_t tail_start;
    logic [3:0] tail_log2;  // tail length is 2^tail_log2 taps
  } fp_cfg_t;

  typedef struct packed {
    ts_t tx_time;  // RMARKER chip time, bits 6:0 ignored
    logic [15:0] tx_ant_dly;
    logic [15:0] rx_ant_dly;
    logic [15:0] tx_lead;  // cycles
  } ts_cfg_t;

  // FIRST-PATH JOBS AND RESULTS
  typedef enum logic {
    CIR_PRE,
    CIR_STS
  } cir_src_e;

  typedef struct packed {
    cir_src_e src;
    cir_len_t size;
    fp_cfg_t  cfg;
  } fp_job_t;

  typedef struct packed {
    cir_src_e src;
    logic found;  // a crossing exists within the bound
    fp_idx_t first_path;
    cir_idx_t peak_idx;
    power_t peak_power;
    power_t fp_power;
    power_t noise;
  } fp_result_t;

  // RELAY VERDICT
  localparam int unsigned RELAY_CHECKS = 4;
  localparam int unsigned CHECK_FP_DIFF = 0;  // preamble first path ahead of the STS first path
  localparam int unsigned CHECK_GAIN = 1;  // STS peak and floor against what the preamble and pulse count predict
  localparam int unsigned CHECK_EARLY = 2;  // energy ahead of the STS first path
  localparam int unsigned CHECK_POWER = 3;  // power ratio at the preamble first path's instant

  typedef struct packed {
    logic pre_late;  // preamble first path after the STS first path, a quality bit
    logic sts_short;  // preamble first path deeper than the STS can confirm
    logic sfd_missing;  // acquired, but no SFD came
    logic sfd_late;  // SFD found on a path later than the preamble first path
    logic pass;  // every check evaluated, none failed, not aliased, SFD not late or missing, STS not short
    logic aliased;  // channel longer than the preamble symbol allows
    logic low_gain;  // some check could not be evaluated for lack of STS gain
    logic no_sts_fp;  // the STS first-path job found no path
    logic [RELAY_CHECKS-1:0] failed;
    logic [RELAY_CHECKS-1:0] evaluated;
  } relay_verdict_t;

  localparam int unsigned VERDICT_W = $bits(relay_verdict_t);

  // EVENTS
  typedef struct packed {
    logic detect;
    logic sfd_detect;
    logic rx_done;
    logic rx_timeout;
    logic sfd_timeout;
    logic sample_gap;
    logic pll_loss;
  } rx_evt_t;

  typedef struct packed {
    logic pll_loss;
    logic tx_done;
    logic tx_late;
  } tx_evt_t;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  // RESULT RECORDS
  localparam int unsigned RECORD_LENGTH = 8;
  localparam int unsigned FIFO_RECORDS = 16;
  localparam int unsigned FIFO_LEVEL_W = 8;  // words held, up to 128

  typedef apb_data_t [RECORD_LENGTH-1:0] record_t;

  // Header bits
  localparam int unsigned HDR_SLOT_LSB = 0;
  localparam int unsigned HDR_RESPONDER = 3;
  localparam int unsigned HDR_RANGING = 4;
  localparam int unsigned HDR_MISSED = 5;
  localparam int unsigned HDR_ROUND_LSB = 8;
  localparam int unsigned HDR_DS_VALID = 16;
  localparam int unsigned HDR_SS_VALID = 17;
  localparam int unsigned HDR_OFFSET_VALID = 18;
  localparam int unsigned HDR_PRE_FP_VALID = 19;
  localparam int unsigned HDR_STS_FP_VALID = 20;
  localparam int unsigned HDR_VERDICT_VALID = 21;
  localparam int unsigned HDR_TS_UNRELIABLE = 22;
  localparam int unsigned HDR_TOF_OVERFLOW = 23;
  localparam int unsigned HDR_DS_ZERO = 24;
  localparam int unsigned HDR_LENGTH_LSB = 28;

  // REGISTER MAP
  localparam apb_addr_t REG_ID = 16'h0000;
  localparam apb_addr_t REG_CTRL = 16'h0004;
  localparam apb_addr_t REG_STATUS = 16'h0008;
  localparam apb_addr_t REG_IRQ_STATUS = 16'h000C;
  localparam apb_addr_t REG_IRQ_ENABLE = 16'h0010;
  localparam apb_addr_t REG_STICKY = 16'h0014;

  localparam apb_addr_t REG_FRAME_CFG = 16'h0100;
  localparam apb_addr_t REG_PRE_LEN = 16'h0104;
  localparam apb_addr_t REG_RX_WINDOW = 16'h0108;
  localparam apb_addr_t REG_SFD_TIMEOUT = 16'h010C;
  localparam apb_addr_t REG_FRONT_CFG = 16'h0110;
  localparam apb_addr_t REG_DRIFT = 16'h0114;
  localparam apb_addr_t REG_NCO_FREQ = 16'h0118;
  localparam apb_addr_t REG_ACQ_CFG0 = 16'h0120;
  localparam apb_addr_t REG_ACQ_CFG1 = 16'h0124;
  localparam apb_addr_t REG_PCIR_CFG = 16'h0128;
  localparam apb_addr_t REG_SFD_CFG = 16'h012C;
  localparam apb_addr_t REG_FP_PRE_CFG = 16'h0130;
  localparam apb_addr_t REG_FP_PRE_TAIL = 16'h0134;

  localparam apb_addr_t REG_TX_TIME_LO = 16'h0140;
  localparam apb_addr_t REG_TX_TIME_HI = 16'h0144;
  localparam apb_addr_t REG_TX_ANT_DLY = 16'h0148;
  localparam apb_addr_t REG_RX_ANT_DLY = 16'h014C;
  localparam apb_addr_t REG_TX_LEAD = 16'h0150;
  localparam apb_addr_t REG_TIMER_LO = 16'h0154;
  localparam apb_addr_t REG_TIMER_HI = 16'h0158;

  localparam apb_addr_t REG_RX_TS_LO = 16'h0180;
  localparam apb_addr_t REG_RX_TS_HI = 16'h0184;
  localparam apb_addr_t REG_TX_TS_LO = 16'h0188;
  localparam apb_addr_t REG_TX_TS_HI = 16'h018C;
  localparam apb_addr_t REG_PRE_FP = 16'h0190;
  localparam apb_addr_t REG_PRE_FP_POWER = 16'h0194;
  localparam apb_addr_t REG_PRE_PEAK_POWER = 16'h0198;
  localparam apb_addr_t REG_PRE_NOISE = 16'h019C;
  localparam apb_addr_t REG_ACQ_STATUS = 16'h01A0;
  localparam apb_addr_t REG_FRONT_STATUS = 16'h01A4;
  localparam apb_addr_t REG_ACQ_EARLY = 16'h01A8;  // early first-path chips

  localparam apb_addr_t REG_CODE_BASE = 16'h0200;  // 8 words, 16 elements each
  localparam int unsigned CODE_WORDS = 8;
  localparam apb_addr_t REG_SFD_PATTERN_BASE = 16'h0220;  // 4 words
  localparam int unsigned SFD_PATTERN_WORDS = 4;

  // Unit ranges, each decoded by its own unit through eu_reg_bus_if. A range
  // whose unit is absent answers every access with PSLVERR.
  localparam int unsigned REG_RANGE_W = 8;  // byte offset within a range
  localparam apb_addr_t REG_LOOP_BASE = 16'h0300;  // 0x0300 to 0x033F
  localparam apb_addr_t REG_STS_BASE = 16'h0340;  // 0x0340 to 0x037F
  localparam apb_addr_t REG_RELAY_BASE = 16'h0380;  // 0x0380 to 0x03FF
  localparam apb_addr_t REG_ROUND_BASE = 16'h0400;  // 0x0400 to 0x04FF
  localparam apb_addr_t REG_KEY_BASE = 16'h0500;  // 0x0500 to 0x05FF
  localparam apb_addr_t REG_FIFO_BASE = 16'h0600;  // 0x0600 to 0x06FF

  // Carrier and timing loop range
  localparam apb_addr_t REG_CLOCK_OFFSET = 16'h0320;  // RO, clock_offset_t
  localparam apb_addr_t REG_LOOP_FREQ = 16'h0324;  // RO, integrator in NCO units
  localparam apb_addr_t REG_LOOP_STATUS = 16'h0328;  // RO

  // STS range, locked while a frame is active
  localparam apb_addr_t REG_STS_CFG = 16'h0340;
  localparam apb_addr_t REG_STS_GAP = 16'h0344;
  localparam apb_addr_t REG_FP_STS_CFG = 16'h0348;  // layout of FP_PRE_CFG
  localparam apb_addr_t REG_FP_STS_TAIL = 16'h034C;  // layout of FP_PRE_TAIL
  localparam apb_addr_t REG_STS_CTR_BASE = 16'h0350;  // 4 words, bits 31:0 first
  localparam int unsigned STS_CFG_SEGS_LSB = 0;
  localparam int unsigned STS_CFG_SPACING8_LSB = 4;
  localparam int unsigned STS_CFG_KCHIPS_LSB = 8;
  localparam int unsigned STS_CFG_MARGIN_LSB = 16;
  localparam int unsigned STS_GAP_GAP0_LSB = 0;
  localparam int unsigned STS_GAP_GAP_LSB = 16;

  // Relay range, results read only
  localparam apb_addr_t REG_RELAY_VERDICT = 16'h03C0;  // relay_verdict_t
  localparam apb_addr_t REG_RELAY_PRE_FP = 16'h03C4;  // signed units from the reference RMARKER
  localparam apb_addr_t REG_RELAY_STS_FP = 16'h03C8;  // signed units from the reference RMARKER
  localparam apb_addr_t REG_STS_FP = 16'h03CC;  // layout of PRE_FP
  localparam apb_addr_t REG_STS_FP_POWER = 16'h03D0;
  localparam apb_addr_t REG_STS_PEAK_POWER = 16'h03D4;
  localparam apb_addr_t REG_STS_NOISE = 16'h03D8;
  localparam apb_addr_t REG_STS_TS_LO = 16'h03DC;
  localparam apb_addr_t REG_STS_TS_HI = 16'h03E0;

  // Round range
  localparam apb_addr_t REG_ROUND_CFG = 16'h0400;
  localparam apb_addr_t REG_ROUND_CMD = 16'h0404;
  localparam apb_addr_t REG_ROUND_STATUS = 16'h0408;
  localparam apb_addr_t REG_ROUND_NUM = 16'h040C;
  localparam apb_addr_t REG_ROUND_TIME_LO = 16'h0410;
  localparam apb_addr_t REG_ROUND_TIME_HI = 16'h0414;
  localparam apb_addr_t REG_RESP_OFFSET = 16'h0418;
  localparam apb_addr_t REG_SLOT_SPACING = 16'h041C;
  localparam apb_addr_t REG_FINAL_OFFSET = 16'h0420;
  localparam apb_addr_t REG_RX_LEAD = 16'h0424;
  localparam apb_addr_t REG_REMOTE_R_LO = 16'h0440;
  localparam apb_addr_t REG_REMOTE_R_HI = 16'h0444;
  localparam apb_addr_t REG_REMOTE_D_LO = 16'h0448;
  localparam apb_addr_t REG_REMOTE_D_HI = 16'h044C;
  localparam apb_addr_t REG_REMOTE_COMMIT = 16'h0450;
  localparam apb_addr_t REG_REMOTE_STATUS = 16'h0454;
  localparam int unsigned ROUND_CFG_SLOTS_LSB = 0;
  localparam int unsigned ROUND_CFG_RESPONDER_LSB = 4;
  localparam int unsigned ROUND_CFG_OWN_SLOT_LSB = 8;
  localparam int unsigned ROUND_CMD_START = 0;
  localparam int unsigned ROUND_CMD_ABORT = 1;
  localparam int unsigned ROUND_STATUS_ACTIVE = 0;
  localparam int unsigned ROUND_STATUS_INDEX_LSB = 4;
  localparam int unsigned ROUND_STATUS_ROUND_LSB = 8;
  localparam int unsigned ROUND_STATUS_END_LSB = 16;
  localparam int unsigned ROUND_STATUS_MISSED_LSB = 24;
  localparam int unsigned COMMIT_SLOT_LSB = 0;
  localparam int unsigned COMMIT_ROUND_LSB = 8;
  localparam int unsigned COMMIT_R_VALID = 16;
  localparam int unsigned COMMIT_D_VALID = 17;

  // Result FIFO range
  localparam apb_addr_t REG_FIFO_DATA = 16'h0600;  // RO, pops one word
  localparam apb_addr_t REG_FIFO_LEVEL = 16'h0604;  // RO, words held

  // Key range, write only with a secure access, reads as zero
  localparam apb_addr_t REG_KEY0 = 16'h0500;  // 4 words, bits 31:0 first

  // Preamble taps, two words each (I then Q, sign-extended)
  localparam apb_addr_t TAP_WINDOW_BASE = 16'h8000;
  localparam apb_addr_t TAP_WINDOW_END = 16'h9FFF;
  localparam apb_addr_t STS_TAP_WINDOW_BASE = 16'hA000;  // STS taps, same layout
  localparam apb_addr_t STS_TAP_WINDOW_END = 16'hA7FF;

  localparam apb_data_t BLOCK_ID = 32'h4555_0100;

  // CTRL command bits, write one to trigger
  localparam int unsigned CTRL_RX_START = 0;
  localparam int unsigned CTRL_TX_START = 1;
  localparam int unsigned CTRL_ABORT = 2;
  localparam int unsigned CTRL_ZEROIZE = 3;
  localparam int unsigned CTRL_TIMER_LOAD = 4;

  // STATUS bits
  localparam int unsigned STATUS_RX_BUSY = 0;
  localparam int unsigned STATUS_TX_BUSY = 1;
  localparam int unsigned STATUS_CIR_BUSY = 2;
  localparam int unsigned STATUS_PLL_LOCKED = 3;
  localparam int unsigned STATUS_LOCKED = 4;
  localparam int unsigned STATUS_KEY_VALID = 5;
  localparam int unsigned STATUS_RX_STATE = 8;  // 3 bits, rx_state_e
  localparam int unsigned STATUS_SFD_OFFSET = 16;  // offset in 20:16, found by the offset search in 21

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IRQ_RX_DONE = 0;
  localparam int unsigned IRQ_RX_TIMEOUT = 1;
  localparam int unsigned IRQ_SFD_TIMEOUT = 2;
  localparam int unsigned IRQ_SAMPLE_GAP = 3;
  localparam int unsigned IRQ_PLL_LOSS = 4;
  localparam int unsigned IRQ_TX_DONE = 5;
  localparam int unsigned IRQ_TX_LATE = 6;
  localparam int unsigned IRQ_ARM_ERROR = 7;
  localparam int unsigned IRQ_CIR_DONE = 8;
  localparam int unsigned IRQ_SATURATION = 9;
  localparam int unsigned IRQ_DETECT = 10;
  localparam int unsigned IRQ_SFD_DETECT = 11;
  localparam int unsigned IRQ_RELAY_DONE = 12;
  localparam int unsigned IRQ_ROUND_DONE = 13;
  localparam int unsigned IRQ_RECORD = 14;
  localparam int unsigned IRQ_BITS = 15;

  // STICKY bits
  localparam int unsigned STICKY_ACC_SAT = 0;
  localparam int unsigned STICKY_TAP_SAT = 1;
  localparam int unsigned STICKY_STS_SAT = 2;
  localparam int unsigned STICKY_FIFO_OVF = 3;
  localparam int unsigned STICKY_LOOP_SAT = 4;

  // HELPERS
  function automatic logic signed [1:0] trit_value(trit_t t);
    return (t == TRIT_POS) ? 2'sd1 : (t == TRIT_NEG) ? -2'sd1 : 2'sd0;
  endfunction

  function automatic logic pair_legal(code_len_t code_len, delta_log2_t delta_log2);
    logic [CODE_LEN_W+DELTA_LOG2_MAX:0] chips;
    chips = {{DELTA_LOG2_MAX + 1{1'b0}}, code_len} << delta_log2;
    return code_len >= CODE_LEN_W'(CODE_LEN_MIN) && code_len <= CODE_LEN_W'(CODE_LEN_MAX) &&
        delta_log2 >= DELTA_LOG2_W'(DELTA_LOG2_MIN) && delta_log2 <= DELTA_LOG2_W'(DELTA_LOG2_MAX)
        && chips <= (CODE_LEN_W + DELTA_LOG2_MAX + 1)'(SYM_CHIPS_MAX);
  endfunction

  function automatic logic sts_legal(logic [STS_SEGS_W-1:0] segs,
                                     logic [STS_SEG_KCHIPS_W-1:0] seg_kchips,
                                     logic [STS_GAP_W-1:0] gap0);
    return segs == '0 || (segs <= STS_SEGS_W'(STS_SEGS_MAX) && seg_kchips != '0 &&
        seg_kchips <= STS_SEG_KCHIPS_W'(STS_SEG_KCHIPS_MAX) && gap0 >= STS_GAP_W'(STS_GAP0_MIN));
  endfunction

  // A preamble first path more than half a sample after its peak comes from a
  // wrapped back-search and stands one symbol earlier.
  function automatic logic first_path_wrapped(fp_idx_t first_path, cir_idx_t peak_idx);
    return first_path > {peak_idx, FRAC_W'(1) << (FRAC_W - 1)};
  endfunction

endpackage

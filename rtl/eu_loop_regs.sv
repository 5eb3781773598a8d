// Configuration and result registers of the carrier and timing loop.
module eu_loop_regs
  import eu_pkg::*;
#(
    localparam int unsigned GAIN_SETS = 6,  // three preamble stages and three STS stages
    localparam int unsigned SHIFT_W   = 6
) (
    input  logic                            clk,
    input  logic                            rst_n,
           eu_reg_bus_if.unit               bus,
    output logic                            enable,
    output logic                            drift_track,
    output logic                            sts_enable,
    output logic                            gain_auto,
    output logic              [        7:0] sts_coherence,
    output logic              [SHIFT_W-1:0] kp_shift     [GAIN_SETS],
    output logic              [SHIFT_W-1:0] ki_shift     [GAIN_SETS],
    output sym_cnt_t                        step1,
    output sym_cnt_t                        step2,
    output sym_cnt_t                        sts_step1,
    output sym_cnt_t                        sts_step2,
    output logic              [       31:0] recip,
    input  clock_offset_t                   clock_offset,
    input  nco_freq_t                       loop_freq,
    input  apb_data_t                       status
);

  typedef enum logic [3:0] {
    LOOP_CFG,
    LOOP_GAIN0,
    LOOP_GAIN1,
    LOOP_GAIN2,
    LOOP_GAIN_STS,
    LOOP_STEP,
    LOOP_RECIP,
    LOOP_GAIN_STS1,
    LOOP_GAIN_STS2,
    LOOP_STS_STEP,
    LOOP_WORDS
  } word_e;

  localparam int unsigned WORDS = int'(LOOP_WORDS);
  localparam int unsigned CFG_ENABLE = 0;
  localparam int unsigned CFG_DRIFT_TRACK = 1;
  localparam int unsigned CFG_STS_ENABLE = 2;
  localparam int unsigned CFG_GAIN_AUTO = 3;
  localparam int unsigned CFG_STS_COHERENCE_LSB = 8;
  localparam int unsigned GAIN_KP_LSB = 0;
  localparam int unsigned GAIN_KI_LSB = 8;
  localparam int unsigned STEP2_LSB = 16;
  localparam logic [REG_RANGE_W-1:0] OFFSET_CLOCK_OFFSET = REG_CLOCK_OFFSET[REG_RANGE_W-1:0];
  localparam logic [REG_RANGE_W-1:0] OFFSET_LOOP_FREQ = REG_LOOP_FREQ[REG_RANGE_W-1:0];
  localparam logic [REG_RANGE_W-1:0] OFFSET_LOOP_STATUS = REG_LOOP_STATUS[REG_RANGE_W-1:0];

  localparam logic [REG_RANGE_W-1:0] OFFSET[WORDS] = '{
      8'h00,
      8'h04,
      8'h08,
      8'h0C,
      8'h10,
      8'h14,
      8'h18,
      8'h1C,
      8'h30,
      8'h34
  };
  localparam int unsigned GAIN_WORD[GAIN_SETS] = '{
      int'(LOOP_GAIN0),
      int'(LOOP_GAIN1),
      int'(LOOP_GAIN2),
      int'(LOOP_GAIN_STS),
      int'(LOOP_GAIN_STS1),
      int'(LOOP_GAIN_STS2)
  };

  localparam apb_data_t GAIN_MASK = 32'h0000_3F3F;
  localparam apb_data_t STEP_MASK = 32'h3FFF_3FFF;
  localparam apb_data_t MASK[WORDS] = '{
      32'h0000_FF0F,
      GAIN_MASK,
      GAIN_MASK,
      GAIN_MASK,
      GAIN_MASK,
      STEP_MASK,
      32'hFFFF_FFFF,
      GAIN_MASK,
      GAIN_MASK,
      STEP_MASK
  };
  localparam apb_data_t RESET[WORDS] = '{
      32'h0000_9A08,  // STS coherence 0.6, gain offsets of the configuration
      32'h0000_0B01,  // KP 1, KI 11
      32'h0000_0E02,  // KP 2, KI 14
      32'h0000_1104,  // KP 4, KI 17
      32'h0000_2803,  // KP 3, integral path off
      32'h0020_0010,  // 16 and 32 symbols
      32'h3D09_0000,  // 488.28125, the 7,987.2 MHz carrier
      32'h0000_1104,  // KP 4, KI 17, plus the gear
      32'h0000_1808,  // KP 8, KI 24
      32'h0400_0040  // 64 and 1,024 STS blocks
  };

  // DECODE
  logic      config_hit;
  word_e     word;
  logic      result_hit;
  apb_data_t result;
  apb_data_t byte_mask;

  always_comb begin
    config_hit = 1'b0;
    word       = LOOP_CFG;
    for (int k = 0; k < WORDS; k++) begin
      if (bus.offset == OFFSET[k]) begin
        config_hit = 1'b1;
        word       = word_e'(k);
      end
    end
  end

  always_comb begin
    result_hit = 1'b1;
    case (bus.offset)
      OFFSET_CLOCK_OFFSET: result = apb_data_t'(clock_offset);
      OFFSET_LOOP_FREQ: result = apb_data_t'(loop_freq);
      OFFSET_LOOP_STATUS: result = status;
      default: begin
        result_hit = 1'b0;
        result     = '0;
      end
    endcase
  end

  always_comb begin
    for (int b = 0; b < APB_STRB_W; b++) byte_mask[8*b+:8] = {8{bus.strb[b]}};
  end

  // RESPONSE
  logic      write_ok;
  apb_data_t words    [WORDS];

  assign bus.ready = 1'b1;
  assign bus.err = bus.sel && (bus.write ? !config_hit || bus.locked : !config_hit && !result_hit);
  assign bus.rdata = !bus.sel || bus.write || bus.err ? '0 : config_hit ? words[word] : result;
  assign write_ok = bus.sel && bus.write && config_hit && !bus.locked;

  // CONFIGURATION WORDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < WORDS; k++) words[k] <= RESET[k];
    end else if (write_ok) begin
      words[word] <= ((words[word] & ~byte_mask) | (bus.wdata & byte_mask)) & MASK[word];
    end
  end

  // FIELDS
  assign enable        = words[LOOP_CFG][CFG_ENABLE];
  assign drift_track   = words[LOOP_CFG][CFG_DRIFT_TRACK];
  assign sts_enable    = words[LOOP_CFG][CFG_STS_ENABLE];
  assign gain_auto     = words[LOOP_CFG][CFG_GAIN_AUTO];
  assign sts_coherence = words[LOOP_CFG][CFG_STS_COHERENCE_LSB+:8];
  assign step1         = words[LOOP_STEP][SYM_CNT_W-1:0];
  assign step2         = words[LOOP_STEP][STEP2_LSB+:SYM_CNT_W];
  assign sts_step1     = words[LOOP_STS_STEP][SYM_CNT_W-1:0];
  assign sts_step2     = words[LOOP_STS_STEP][STEP2_LSB+:SYM_CNT_W];
  assign recip         = words[LOOP_RECIP];

  for (genvar set = 0; set < GAIN_SETS; set++) begin : g_gain
    assign kp_shift[set] = words[GAIN_WORD[set]][GAIN_KP_LSB+:SHIFT_W];
    assign ki_shift[set] = words[GAIN_WORD[set]][GAIN_KI_LSB+:SHIFT_W];
  end

endmodule

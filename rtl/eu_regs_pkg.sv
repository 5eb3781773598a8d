// Register selects and configuration words of the register block.
package eu_regs_pkg;
  import eu_pkg::*;

  // REGISTER SELECTS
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

  typedef logic [CFG_WORDS-1:0][APB_DATA_W-1:0] cfg_word_table_t;
endpackage

// Register block to units: configuration, commands, events and status.
interface eu_csr_if;
  import eu_pkg::*;

  // CONFIGURATION
  frame_cfg_t                     frame_cfg;
  front_cfg_t                     front_cfg;
  acq_cfg_t                       acq_cfg;
  sfd_cfg_t                       sfd_cfg;
  pcir_cfg_t                      pcir_cfg;
  fp_cfg_t                        fp_pre_cfg;
  ts_cfg_t                        ts_cfg;
  code_table_t                    code;
  sfd_pattern_t                   sfd_pattern;

  // STS CONFIGURATION, from the STS range
  sts_cfg_t                       sts_cfg;
  aes_block_t                     sts_ctr;  // counter block of the next frame
  fp_cfg_t                        fp_sts_cfg;

  // COMMANDS, one-cycle pulses
  logic                           rx_start;  // only with a legal (L, delta) pair and the CIR idle
  logic                           tx_start;
  logic                           abort;
  logic                           zeroize;
  logic                           timer_load;
  ts_t                            timer_value;

  // FRAME TIMER STATUS
  rx_state_e                      rx_state;
  rx_evt_t                        rx_evt;
  logic         [ SFD_OFFSET_W:0] sfd_offset;  // SFD found by the offset search, and its offset

  // ACQUISITION STATUS
  nco_freq_t                      coarse_freq;
  logic         [CHIP_ADDR_W-1:0] early_chips;

  // FRONT STATUS
  logic         [      AGC_W-1:0] agc_code;

  // PREAMBLE CIR STATUS
  logic                           cir_busy;  // from arm until the first-path job is done
  logic                           cir_done;
  logic                           acc_sat;
  logic                           tap_sat;

  // FIRST PATH
  logic                           pre_fp_valid;
  fp_result_t                     pre_fp;

  // TIMESTAMPS
  ts_t                            counter;  // timestamp counter now
  logic                           rx_ts_valid;
  ts_t                            rx_ts;
  logic                           tx_ts_valid;
  ts_t                            tx_ts;
  tx_evt_t                        tx_evt;
  logic                           tx_busy;

  // STS PATH STATUS
  logic                           key_valid;  // all four key words written since reset or zeroize
  logic                           sts_busy;  // from the STS start until the taps are released
  logic                           sts_sat;  // one pulse per saturating frame
  logic                           relay_busy;
  logic                           relay_done;

  // CARRIER AND TIMING LOOP STATUS
  logic                           loop_sat;  // one pulse per saturation
  logic                           loop_busy;  // a frame's result is not yet copied

  // CLOCKING
  logic                           pll_locked;

  // FRAME FIGURES FOR THE ROUND CONTROLLER
  logic                           clock_offset_valid;  // one pulse per frame result
  apb_data_t                      clock_offset;  // clock_offset_t
  logic         [  VERDICT_W-1:0] relay_verdict;  // relay_verdict_t, valid with relay_done

  modport regs(
      output frame_cfg, front_cfg, acq_cfg, sfd_cfg, pcir_cfg, fp_pre_cfg, ts_cfg, code, sfd_pattern,
      output rx_start, tx_start, abort, zeroize, timer_load, timer_value,
      input rx_state, rx_evt, coarse_freq, early_chips, agc_code, cir_busy, cir_done, acc_sat,
      input tap_sat, pre_fp_valid, pre_fp, counter, rx_ts_valid, rx_ts, tx_ts_valid, tx_ts, tx_evt,
      input tx_busy, pll_locked, sts_cfg, key_valid, sts_busy, sts_sat, relay_busy, relay_done,
      input loop_sat, sfd_offset
  );
  // Parts of the register block, each with what it drives
  modport regs_cfg(
      output frame_cfg, front_cfg, acq_cfg, sfd_cfg, pcir_cfg, fp_pre_cfg, ts_cfg, code, sfd_pattern
  );
  modport regs_ctrl(
      output rx_start, tx_start, abort, zeroize, timer_load, timer_value,
      input counter, frame_cfg, key_valid, sfd_cfg, sts_cfg, tx_busy
  );
  modport regs_status(
      input rx_state, rx_evt, coarse_freq, early_chips, agc_code, cir_busy, cir_done, acc_sat,
      input tap_sat, pre_fp_valid, pre_fp, rx_ts_valid, rx_ts, tx_ts_valid, tx_ts, tx_evt,
      input tx_busy, pll_locked, key_valid, sts_sat, relay_done, loop_sat, sfd_offset
  );
  modport sts_regs(output sts_cfg, sts_ctr, fp_sts_cfg);
  modport gen(input sts_ctr, zeroize, output key_valid);
  modport sts_corr(input frame_cfg, sts_cfg, fp_sts_cfg, abort, output sts_busy, sts_sat);
  modport relay(
      input frame_cfg, sts_cfg, ts_cfg, code,
      output relay_busy, relay_done, relay_verdict
  );
  modport loop(
      input frame_cfg, front_cfg, sts_cfg, abort,
      output loop_sat, clock_offset_valid, clock_offset, loop_busy
  );
  modport round(
      input sts_cfg, abort, rx_state, rx_evt, cir_busy, sts_busy, relay_busy, relay_done,
      input relay_verdict, clock_offset_valid, clock_offset, loop_busy, counter, rx_ts_valid, rx_ts,
      input tx_ts_valid, tx_ts, tx_evt, tx_busy, pll_locked
  );
  modport front(input frame_cfg, front_cfg, output agc_code);
  modport acq(input frame_cfg, acq_cfg, pcir_cfg, code, output coarse_freq, early_chips);
  modport timer(
      input frame_cfg, sfd_cfg, sfd_pattern, sts_cfg, rx_start, abort, pll_locked,
      output rx_state, rx_evt, sfd_offset
  );
  modport pcir(
      input frame_cfg, pcir_cfg, fp_pre_cfg, code,
      output cir_busy, cir_done, acc_sat, tap_sat
  );
  modport fp(input frame_cfg, code, sts_cfg, rx_start, output pre_fp_valid, pre_fp);
  modport tsr(
      input frame_cfg, ts_cfg, tx_start, abort, timer_load, timer_value, pll_locked,
      output counter, rx_ts_valid, rx_ts, tx_ts_valid, tx_ts, tx_evt, tx_busy
  );
  modport seq(input frame_cfg, code, sfd_pattern, sts_cfg);
  modport sync(output pll_locked);
endinterface

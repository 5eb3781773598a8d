// Acquisition unit and its correlator with their interfaces opened out into flat ports for the C++ testbench.
module eu_acq_tb
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // STREAM
    input logic                        stream_valid,
    input logic [LANES*2*SAMPLE_W-1:0] stream_sample,
    input logic [           LANES-1:0] stream_lane_valid,
    input logic [           LANES-1:0] stream_skip,
    input logic [    LANES*FRAC_W-1:0] stream_phase,

    // FRAME TIMEBASE
    input logic                        frame_valid,
    input logic [LANES*2*SAMPLE_W-1:0] frame_sample,
    input logic [           LANES-1:0] frame_lane_valid,
    input logic [LANES*SYM_ADDR_W-1:0] frame_addr,
    input logic [           LANES-1:0] frame_sym_start,
    input logic [       SYM_CNT_W-1:0] frame_sym_count,
    input logic                        frame_detect,
    input logic [                 2:0] frame_state,
    input logic                        frame_dec_valid,
    input logic [       SYM_CNT_W-1:0] frame_dec_sym,
    input logic [                 1:0] frame_dec,
    input logic                        frame_dec_last,

    // SEARCH CONTROL
    input logic search,

    // CONFIGURATION
    input logic [    CODE_LEN_W-1:0] code_len,
    input logic [  DELTA_LOG2_W-1:0] delta_log2,
    input logic [     SFD_LEN_W-1:0] sfd_len,
    input logic [    PRE_SYMS_W-1:0] pre_syms,
    input logic [     SYM_LEN_W-1:0] sym_samples,
    input logic [               2:0] chip_shift,
    input logic [               7:0] thresh_mult,
    input logic [               3:0] confirm_syms,
    input logic [               3:0] cfo_pairs,
    input logic [               7:0] settle_syms,
    input logic                      estimate_freeze,
    input logic [               4:0] rake_before,
    input logic [               4:0] rake_after,
    input logic [               5:0] fp_guard,
    input logic [2*CODE_LEN_MAX-1:0] code,

    // RESULTS
    output logic                   detect,
    output logic [ SYM_ADDR_W-1:0] origin_addr,
    output logic                   soft_valid,
    output logic [  SYM_CNT_W-1:0] soft_sym,
    output logic [     SOFT_W-1:0] soft_re,
    output logic [     SOFT_W-1:0] soft_im,
    output logic [     SOFT_W-1:0] amplitude,
    output logic                   early_valid,
    output logic [CHIP_ADDR_W-1:0] early_chips,
    output logic                   coarse_load,
    output logic [      NCO_W-1:0] coarse_freq,
    output logic [      NCO_W-1:0] csr_coarse_freq,
    output logic [CHIP_ADDR_W-1:0] csr_early_chips,
    output logic                   pair_phase,
    output logic                   lost
);

  eu_stream_if stream ();
  eu_frame_if frame ();
  eu_acq_if acq ();
  eu_front_ctrl_if front_ctrl ();
  eu_csr_if csr ();
  eu_acq_corr_if corr ();

  // STREAM AND TIMEBASE
  assign stream.valid = stream_valid;
  assign stream.sample = stream_sample;
  assign stream.lane_valid = stream_lane_valid;
  assign stream.skip = stream_skip;
  assign stream.phase = stream_phase;

  assign frame.valid = frame_valid;
  assign frame.sample = frame_sample;
  assign frame.lane_valid = frame_lane_valid;
  assign frame.addr = frame_addr;
  assign frame.sym_start = frame_sym_start;
  assign frame.sym_count = frame_sym_count;
  assign frame.detect = frame_detect;
  assign frame.state = rx_state_e'(frame_state);
  assign frame.dec_valid = frame_dec_valid;
  assign frame.dec_sym = frame_dec_sym;
  assign frame.dec = frame_dec;
  assign frame.dec_last = frame_dec_last;

  assign acq.search = search;

  // CONFIGURATION
  assign csr.frame_cfg.code_len = code_len;
  assign csr.frame_cfg.delta_log2 = delta_log2;
  assign csr.frame_cfg.sfd_len = sfd_len;
  assign csr.frame_cfg.pre_syms = pre_syms;
  assign csr.frame_cfg.sym_samples = sym_samples;
  assign csr.acq_cfg.chip_shift = chip_shift;
  assign csr.acq_cfg.thresh_mult = thresh_mult;
  assign csr.acq_cfg.confirm_syms = confirm_syms;
  assign csr.acq_cfg.cfo_pairs = cfo_pairs;
  assign csr.pcir_cfg.settle_syms = settle_syms;
  assign acq.estimate_freeze = estimate_freeze;
  assign csr.acq_cfg.rake_before = rake_before;
  assign csr.acq_cfg.rake_after = rake_after;
  assign csr.acq_cfg.fp_guard = fp_guard;
  assign csr.code = code;

  // Fields that other units would drive are tied off.
  assign csr.front_cfg = '0;
  assign csr.sfd_cfg = '0;
  assign csr.fp_pre_cfg = '0;
  assign csr.ts_cfg = '0;
  assign csr.sfd_pattern = '0;
  assign csr.rx_start = 1'b0;
  assign csr.tx_start = 1'b0;
  assign csr.abort = 1'b0;
  assign csr.zeroize = 1'b0;
  assign csr.timer_load = 1'b0;
  assign csr.timer_value = '0;
  assign csr.rx_state = RX_IDLE;
  assign csr.rx_evt = '0;
  assign csr.agc_code = '0;
  assign csr.cir_busy = 1'b0;
  assign csr.cir_done = 1'b0;
  assign csr.acc_sat = 1'b0;
  assign csr.tap_sat = 1'b0;
  assign csr.pre_fp_valid = 1'b0;
  assign csr.pre_fp = '0;
  assign csr.counter = '0;
  assign csr.rx_ts_valid = 1'b0;
  assign csr.rx_ts = '0;
  assign csr.tx_ts_valid = 1'b0;
  assign csr.tx_ts = '0;
  assign csr.tx_evt = '0;
  assign csr.tx_busy = 1'b0;
  assign csr.pll_locked = 1'b1;
  assign front_ctrl.restart = 1'b0;
  assign front_ctrl.agc_freeze = 1'b0;
  assign front_ctrl.fine_freq = '0;
  assign front_ctrl.drift = '0;

  eu_acq u_acq (
      .clk       (clk),
      .rst_n     (rst_n),
      .frame     (frame.snk),
      .acq       (acq.acq),
      .front_ctrl(front_ctrl.acq),
      .csr       (csr.acq),
      .corr      (corr.acq)
  );

  eu_acq_corr u_corr (
      .clk   (clk),
      .stream(stream.snk),
      .corr  (corr.corr)
  );

  // RESULTS
  assign detect = acq.detect;
  assign origin_addr = acq.origin_addr;
  assign soft_valid = acq.soft_valid;
  assign soft_sym = acq.soft_sym;
  assign soft_re = acq.soft_re;
  assign soft_im = acq.soft_im;
  assign amplitude = acq.amplitude;
  assign early_valid = acq.early_valid;
  assign early_chips = acq.early_chips;
  assign coarse_load = front_ctrl.coarse_load;
  assign coarse_freq = front_ctrl.coarse_freq;
  assign csr_coarse_freq = csr.coarse_freq;
  assign csr_early_chips = csr.early_chips;
  assign lost = acq.lost;
  assign pair_phase = acq.pair_phase;

endmodule

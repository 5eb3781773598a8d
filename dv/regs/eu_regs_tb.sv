// Register block with its unit interfaces brought out as flat ports.
module eu_regs_tb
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
    output logic                  irq,

    // FRAME CONFIGURATION
    output logic [    CODE_LEN_W-1:0] code_len,
    output logic [  DELTA_LOG2_W-1:0] delta_log2,
    output logic [     SFD_LEN_W-1:0] sfd_len,
    output logic [    PRE_SYMS_W-1:0] pre_syms,
    output logic [     SYM_LEN_W-1:0] sym_samples,
    output logic [2*CODE_LEN_MAX-1:0] code,
    output logic [ 2*SFD_LEN_MAX-1:0] sfd_pattern,

    // FRONT CONFIGURATION
    output logic [        3:0] dc_shift,
    output logic               agc_enable,
    output logic [        3:0] agc_window_log2,
    output logic [        7:0] agc_target,
    output logic [  AGC_W-1:0] agc_init,
    output logic [DRIFT_W-1:0] drift,
    output logic [  NCO_W-1:0] nco_freq,

    // ACQUISITION CONFIGURATION
    output logic [2:0] chip_shift,
    output logic [7:0] acq_thresh_mult,
    output logic [3:0] confirm_syms,
    output logic [3:0] cfo_pairs,
    output logic [4:0] rake_before,
    output logic [4:0] rake_after,
    output logic [5:0] fp_guard,

    // SFD, CIR AND FIRST-PATH CONFIGURATION
    output logic [           7:0] detect_frac,
    output logic [PRE_SYMS_W-1:0] sfd_timeout,
    output logic [          31:0] rx_window,
    output logic [           7:0] settle_syms,
    output logic [           7:0] fp_thresh_mult,
    output logic [           3:0] fp_sidelobe_shift,
    output logic [ CIR_IDX_W-1:0] fp_bound,
    output logic [ CIR_IDX_W-1:0] fp_tail_start,
    output logic [           3:0] fp_tail_log2,

    // TIMESTAMP CONFIGURATION
    output logic [TS_W-1:0] tx_time,
    output logic [    15:0] tx_ant_dly,
    output logic [    15:0] rx_ant_dly,
    output logic [    15:0] tx_lead,

    // COMMANDS
    output logic            rx_start,
    output logic            tx_start,
    output logic            abort_pulse,
    output logic            zeroize,
    output logic            timer_load,
    output logic [TS_W-1:0] timer_value,

    // UNIT STATUS
    input logic [                2:0] rx_state,
    input logic [$bits(rx_evt_t)-1:0] rx_evt,
    input logic [$bits(tx_evt_t)-1:0] tx_evt,
    input logic [          NCO_W-1:0] coarse_freq,
    input logic [    CHIP_ADDR_W-1:0] early_chips,
    input logic [          AGC_W-1:0] agc_code,
    input logic                       cir_busy,
    input logic                       cir_done,
    input logic                       acc_sat,
    input logic                       tap_sat,
    input logic                       tx_busy,
    input logic                       pll_locked,

    // RESULTS
    input logic                 pre_fp_valid,
    input logic                 pre_fp_found,
    input logic [ FP_IDX_W-1:0] pre_fp_first_path,
    input logic [CIR_IDX_W-1:0] pre_fp_peak_idx,
    input logic [  POWER_W-1:0] pre_fp_peak_power,
    input logic [  POWER_W-1:0] pre_fp_fp_power,
    input logic [  POWER_W-1:0] pre_fp_noise,
    input logic [     TS_W-1:0] counter,
    input logic                 rx_ts_valid,
    input logic [     TS_W-1:0] rx_ts,
    input logic                 tx_ts_valid,
    input logic [     TS_W-1:0] tx_ts,

    // UNIT RANGES, bit 0 to 5 for loop, STS, relay, key, round and FIFO
    output logic [             5:0] range_sel,
    output logic                    range_write,
    output logic [ REG_RANGE_W-1:0] range_offset,
    output logic [  APB_DATA_W-1:0] range_wdata,
    output logic [  APB_STRB_W-1:0] range_strb,
    output logic                    range_secure,
    output logic                    range_locked,
    input  logic [             5:0] range_err,
    input  logic [  APB_DATA_W-1:0] range_rdata,
    // TAP READ
    output logic                 tap_req,
    output logic [CIR_IDX_W-1:0] tap_addr,
    input  logic                 tap_ack,
    input  logic                 tap_err,
    input  logic [    TAP_W-1:0] tap_data_i,
    input  logic [    TAP_W-1:0] tap_data_q
);

  eu_csr_if csr ();
  eu_tap_rd_if tap_rd ();
  eu_sts_rd_if sts_rd ();
  eu_reg_bus_if loop_bus ();
  eu_reg_bus_if sts_bus ();
  eu_reg_bus_if relay_bus ();
  eu_reg_bus_if key_bus ();
  eu_reg_bus_if round_bus ();
  eu_reg_bus_if fifo_bus ();
  eu_round_if round ();

  eu_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .csr      (csr.regs),
      .tap_rd   (tap_rd.regs),
      .sts_rd   (sts_rd.user),
      .loop_bus (loop_bus.regs),
      .sts_bus  (sts_bus.regs),
      .relay_bus(relay_bus.regs),
      .key_bus  (key_bus.regs),
      .round_bus(round_bus.regs),
      .fifo_bus (fifo_bus.regs),
      .round    (round.regs)
  );

  // CONFIGURATION OUT
  assign code_len = csr.frame_cfg.code_len;
  assign delta_log2 = csr.frame_cfg.delta_log2;
  assign sfd_len = csr.frame_cfg.sfd_len;
  assign pre_syms = csr.frame_cfg.pre_syms;
  assign sym_samples = csr.frame_cfg.sym_samples;
  assign code = csr.code;
  assign sfd_pattern = csr.sfd_pattern;

  assign dc_shift = csr.front_cfg.dc_shift;
  assign agc_enable = csr.front_cfg.agc_enable;
  assign agc_window_log2 = csr.front_cfg.agc_window_log2;
  assign agc_target = csr.front_cfg.agc_target;
  assign agc_init = csr.front_cfg.agc_init;
  assign drift = csr.front_cfg.drift;
  assign nco_freq = csr.front_cfg.nco_freq;

  assign chip_shift = csr.acq_cfg.chip_shift;
  assign acq_thresh_mult = csr.acq_cfg.thresh_mult;
  assign confirm_syms = csr.acq_cfg.confirm_syms;
  assign cfo_pairs = csr.acq_cfg.cfo_pairs;
  assign rake_before = csr.acq_cfg.rake_before;
  assign rake_after = csr.acq_cfg.rake_after;
  assign fp_guard = csr.acq_cfg.fp_guard;

  assign detect_frac = csr.sfd_cfg.detect_frac;
  assign sfd_timeout = csr.sfd_cfg.sfd_timeout;
  assign rx_window = csr.sfd_cfg.rx_window;
  assign settle_syms = csr.pcir_cfg.settle_syms;
  assign fp_thresh_mult = csr.fp_pre_cfg.thresh_mult;
  assign fp_sidelobe_shift = csr.fp_pre_cfg.sidelobe_shift;
  assign fp_bound = csr.fp_pre_cfg.bound;
  assign fp_tail_start = csr.fp_pre_cfg.tail_start;
  assign fp_tail_log2 = csr.fp_pre_cfg.tail_log2;

  assign tx_time = csr.ts_cfg.tx_time;
  assign tx_ant_dly = csr.ts_cfg.tx_ant_dly;
  assign rx_ant_dly = csr.ts_cfg.rx_ant_dly;
  assign tx_lead = csr.ts_cfg.tx_lead;

  assign rx_start = csr.rx_start;
  assign tx_start = csr.tx_start;
  assign abort_pulse = csr.abort;
  assign zeroize = csr.zeroize;
  assign timer_load = csr.timer_load;
  assign timer_value = csr.timer_value;

  // STATUS IN
  assign csr.rx_state = rx_state_e'(rx_state);
  assign csr.rx_evt = rx_evt;
  assign csr.tx_evt = tx_evt;
  assign csr.coarse_freq = coarse_freq;
  assign csr.early_chips = early_chips;
  assign csr.agc_code = agc_code;
  assign csr.cir_busy = cir_busy;
  assign csr.cir_done = cir_done;
  assign csr.acc_sat = acc_sat;
  assign csr.tap_sat = tap_sat;
  assign csr.tx_busy = tx_busy;
  assign csr.pll_locked = pll_locked;

  assign csr.pre_fp_valid = pre_fp_valid;
  assign csr.pre_fp.src = CIR_PRE;
  assign csr.pre_fp.found = pre_fp_found;
  assign csr.pre_fp.first_path = pre_fp_first_path;
  assign csr.pre_fp.peak_idx = pre_fp_peak_idx;
  assign csr.pre_fp.peak_power = pre_fp_peak_power;
  assign csr.pre_fp.fp_power = pre_fp_fp_power;
  assign csr.pre_fp.noise = pre_fp_noise;
  assign csr.counter = counter;
  assign csr.rx_ts_valid = rx_ts_valid;
  assign csr.rx_ts = rx_ts;
  assign csr.tx_ts_valid = tx_ts_valid;
  assign csr.tx_ts = tx_ts;

  // The unit ranges answer at once, as every unit present now does, with the
  // error and data the harness drives. The fields of the selected range are
  // brought out alone.
  assign range_sel = {fifo_bus.sel, round_bus.sel, key_bus.sel, relay_bus.sel, sts_bus.sel, loop_bus.sel};
  always_comb begin
    range_write  = 1'b0;
    range_offset = '0;
    range_wdata  = '0;
    range_strb   = '0;
    range_secure = 1'b0;
    range_locked = 1'b0;
    case (1'b1)
      loop_bus.sel: begin
        range_write  = loop_bus.write;
        range_offset = loop_bus.offset;
        range_wdata  = loop_bus.wdata;
        range_strb   = loop_bus.strb;
        range_secure = loop_bus.secure;
        range_locked = loop_bus.locked;
      end
      sts_bus.sel: begin
        range_write  = sts_bus.write;
        range_offset = sts_bus.offset;
        range_wdata  = sts_bus.wdata;
        range_strb   = sts_bus.strb;
        range_secure = sts_bus.secure;
        range_locked = sts_bus.locked;
      end
      relay_bus.sel: begin
        range_write  = relay_bus.write;
        range_offset = relay_bus.offset;
        range_wdata  = relay_bus.wdata;
        range_strb   = relay_bus.strb;
        range_secure = relay_bus.secure;
        range_locked = relay_bus.locked;
      end
      key_bus.sel: begin
        range_write  = key_bus.write;
        range_offset = key_bus.offset;
        range_wdata  = key_bus.wdata;
        range_strb   = key_bus.strb;
        range_secure = key_bus.secure;
        range_locked = key_bus.locked;
      end
      round_bus.sel: begin
        range_write  = round_bus.write;
        range_offset = round_bus.offset;
        range_wdata  = round_bus.wdata;
        range_strb   = round_bus.strb;
        range_secure = round_bus.secure;
        range_locked = round_bus.locked;
      end
      fifo_bus.sel: begin
        range_write  = fifo_bus.write;
        range_offset = fifo_bus.offset;
        range_wdata  = fifo_bus.wdata;
        range_strb   = fifo_bus.strb;
        range_secure = fifo_bus.secure;
        range_locked = fifo_bus.locked;
      end
      default: ;
    endcase
  end

  assign loop_bus.ready = 1'b1;
  assign loop_bus.err = range_err[0];
  assign loop_bus.rdata = range_rdata;
  assign sts_bus.ready = 1'b1;
  assign sts_bus.err = range_err[1];
  assign sts_bus.rdata = range_rdata;
  assign relay_bus.ready = 1'b1;
  assign relay_bus.err = range_err[2];
  assign relay_bus.rdata = range_rdata;
  assign key_bus.ready = 1'b1;
  assign key_bus.err = range_err[3];
  assign key_bus.rdata = range_rdata;
  assign round_bus.ready = 1'b1;
  assign round_bus.err = range_err[4];
  assign round_bus.rdata = range_rdata;
  assign fifo_bus.ready = 1'b1;
  assign fifo_bus.err = range_err[5];
  assign fifo_bus.rdata = range_rdata;
  assign round.active = 1'b0;
  assign round.rx_start = 1'b0;
  assign round.tx_start = 1'b0;
  assign round.tx_time = '0;
  assign round.frame_abort = 1'b0;
  assign round.arm_error = 1'b0;
  assign round.round_done = 1'b0;
  assign round.record = 1'b0;
  assign round.fifo_ovf = 1'b0;
  // STS taps, answered as by an absent unit
  assign sts_rd.ack = 1'b0;
  assign sts_rd.err = 1'b1;
  assign sts_rd.data = '0;
  assign csr.sts_cfg = '0;
  assign csr.key_valid = 1'b0;
  assign csr.sts_busy = 1'b0;
  assign csr.sts_sat = 1'b0;
  assign csr.relay_busy = 1'b0;
  assign csr.relay_done = 1'b0;
  assign csr.loop_sat = 1'b0;
  assign csr.sfd_offset = '0;

  // TAP READ
  assign tap_req = tap_rd.req;
  assign tap_addr = tap_rd.addr;
  assign tap_rd.ack = tap_ack;
  assign tap_rd.err = tap_err;
  assign tap_rd.data.i = tap_data_i;
  assign tap_rd.data.q = tap_data_q;

endmodule

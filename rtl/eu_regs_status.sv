// Status, interrupts, sticky flags and frame results of the register block.
module eu_regs_status
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
           eu_regs_apb_if.status   apb,
           eu_csr_if.regs_status   csr,
           eu_round_if.regs_status round,
    input  logic                   arm_error,
    output logic                   irq
);

  localparam int unsigned STICKY_BITS = STICKY_LOOP_SAT + 1;
  localparam int unsigned PRE_FP_INDEX_LSB = 0;
  localparam int unsigned PRE_FP_PEAK_LSB = 16;
  localparam int unsigned PRE_FP_FOUND_LSB = 31;
  localparam int unsigned POWER_SHIFT = POWER_W - APB_DATA_W;  // top 32 bits of a power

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

  assign irq_clear = apb.reg_write && apb.sel == SEL_IRQ_STATUS ? apb.write_bits[IRQ_BITS-1:0] : '0;
  assign sticky_clear = apb.reg_write && apb.sel == SEL_STICKY ? apb.write_bits[STICKY_BITS-1:0] : '0;

  // Set wins over a clear in the same cycle, so no event is lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      sticky <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      sticky <= (sticky & ~sticky_clear) | sticky_set;
      if (apb.reg_write && apb.sel == SEL_IRQ_ENABLE) begin
        irq_enable <= (irq_enable & ~apb.byte_mask[IRQ_BITS-1:0]) | apb.write_bits[IRQ_BITS-1:0];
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

  // READ DATA
  apb_data_t status_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_RX_BUSY] = csr.rx_state != RX_IDLE;
    status_word[STATUS_TX_BUSY] = csr.tx_busy;
    status_word[STATUS_CIR_BUSY] = csr.cir_busy;
    status_word[STATUS_PLL_LOCKED] = csr.pll_locked;
    status_word[STATUS_LOCKED] = apb.locked_now;
    status_word[STATUS_KEY_VALID] = csr.key_valid;
    status_word[STATUS_RX_STATE+:3] = csr.rx_state;
    status_word[STATUS_SFD_OFFSET+:SFD_OFFSET_W+1] = csr.sfd_offset;
  end

  always_comb begin
    case (apb.sel)
      SEL_ID: apb.status_rdata = BLOCK_ID;
      SEL_STATUS: apb.status_rdata = status_word;
      SEL_IRQ_STATUS: apb.status_rdata = APB_DATA_W'(irq_status);
      SEL_IRQ_ENABLE: apb.status_rdata = APB_DATA_W'(irq_enable);
      SEL_STICKY: apb.status_rdata = APB_DATA_W'(sticky);
      SEL_RX_TS_LO: apb.status_rdata = rx_ts[APB_DATA_W-1:0];
      SEL_RX_TS_HI: apb.status_rdata = APB_DATA_W'(rx_ts[TS_W-1:APB_DATA_W]);
      SEL_TX_TS_LO: apb.status_rdata = tx_ts[APB_DATA_W-1:0];
      SEL_TX_TS_HI: apb.status_rdata = APB_DATA_W'(tx_ts[TS_W-1:APB_DATA_W]);
      SEL_PRE_FP: apb.status_rdata = pre_fp_word;
      SEL_PRE_FP_POWER: apb.status_rdata = pre_fp_power;
      SEL_PRE_PEAK_POWER: apb.status_rdata = pre_peak_power;
      SEL_PRE_NOISE: apb.status_rdata = pre_noise;
      SEL_ACQ_STATUS: apb.status_rdata = APB_DATA_W'(csr.coarse_freq);
      SEL_ACQ_EARLY: apb.status_rdata = APB_DATA_W'(csr.early_chips);
      SEL_FRONT_STATUS: apb.status_rdata = APB_DATA_W'(csr.agc_code);
      default: apb.status_rdata = '0;
    endcase
  end

  // UNUSED
  logic unused_inputs;

  assign unused_inputs = ^{csr.pre_fp.src, csr.pre_fp.fp_power[POWER_SHIFT-1:0],
      csr.pre_fp.peak_power[POWER_SHIFT-1:0], csr.pre_fp.noise[POWER_SHIFT-1:0]};

endmodule

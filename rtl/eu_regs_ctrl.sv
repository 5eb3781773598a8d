// Commands and timer load of the register block.
module eu_regs_ctrl
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
           eu_regs_apb_if.ctrl   apb,
           eu_csr_if.regs_ctrl   csr,
           eu_round_if.regs_ctrl round,
    output logic                 arm_error
);

  localparam int unsigned CTRL_BITS = CTRL_TIMER_LOAD + 1;
  localparam int unsigned TS_HI_W = TS_W - APB_DATA_W;

  // START CHECKS
  // The frame and STS settings and the key change only by register writes and
  // commands, which take effect at least two cycles before the first access
  // cycle of the next transfer, so the checks can be registered.
  logic pair_ok;
  logic sts_ok;
  logic start_legal;  // the frame settings allow a start
  logic window_set;

  assign pair_ok = pair_legal(csr.frame_cfg.code_len, csr.frame_cfg.delta_log2);
  assign sts_ok = sts_legal(
      csr.sts_cfg.segs, csr.sts_cfg.seg_kchips, csr.sts_cfg.gap0
  ) && (csr.sts_cfg.segs == '0 || csr.key_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_legal <= 1'b0;
      window_set  <= 1'b0;
    end else begin
      start_legal <= pair_ok && sts_ok;
      window_set  <= csr.sfd_cfg.rx_window != '0;
    end
  end

  // COMMANDS
  logic [CTRL_BITS-1:0] command;
  logic                 ctrl_write;
  logic                 abort_request;
  logic                 rx_allowed;
  logic                 tx_allowed;

  assign ctrl_write = apb.reg_write && apb.sel == SEL_CTRL;
  assign command = ctrl_write ? apb.write_bits[CTRL_BITS-1:0] : '0;
  assign abort_request = command[CTRL_ABORT] || command[CTRL_ZEROIZE];
  assign rx_allowed = start_legal && !apb.frame_active && !apb.round_active;
  assign tx_allowed = start_legal && !apb.tx_busy && !apb.round_active;
  assign round.start_ok = start_legal && window_set && !apb.frame_active;

  // A start that shares its write with ABORT or ZEROIZE is dropped without an
  // arm error, because the abort is what the write asked for.
  assign arm_error = (command[CTRL_RX_START] && !abort_request && !rx_allowed) ||
      (command[CTRL_TX_START] && !abort_request && !tx_allowed) ||
      (command[CTRL_TIMER_LOAD] && apb.locked);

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
      csr.timer_load <= command[CTRL_TIMER_LOAD] && !apb.locked;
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
      if (apb.reg_write && apb.sel == SEL_TIMER_LO) begin
        timer_lo <= (timer_lo & ~apb.byte_mask) | apb.write_bits;
      end
      if (apb.reg_write && apb.sel == SEL_TIMER_HI) begin
        timer_hi <= (timer_hi & ~apb.byte_mask[TS_HI_W-1:0]) | apb.write_bits[TS_HI_W-1:0];
      end
      if (apb.reg_read && apb.sel == SEL_TIMER_LO) begin
        counter_hi_snapshot <= csr.counter[TS_W-1:APB_DATA_W];
      end
    end
  end

  assign csr.timer_value = {timer_hi, timer_lo[APB_DATA_W-1:CYCLE_LSB], CYCLE_LSB'(0)};
  assign unused_timer_lo = timer_lo[CYCLE_LSB-1:0];

  // READ DATA
  always_comb begin
    case (apb.sel)
      SEL_TIMER_LO: apb.ctrl_rdata = csr.counter[APB_DATA_W-1:0];
      SEL_TIMER_HI: apb.ctrl_rdata = APB_DATA_W'(counter_hi_snapshot);
      default: apb.ctrl_rdata = '0;
    endcase
  end

  // UNUSED
  logic unused_inputs;

  assign unused_inputs = ^{csr.sts_cfg.spacing8, csr.sts_cfg.gap, csr.sts_cfg.margin,
      csr.tx_busy, round.active, unused_timer_lo};

endmodule

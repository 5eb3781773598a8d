// APB4 register block with commands, interrupt and preamble tap readout.
module eu_regs
  import eu_pkg::*;
  import eu_regs_pkg::*;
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

  // UNIT RANGES
  localparam int unsigned LOOP_RANGE_LSB = 6;
  localparam int unsigned STS_RANGE_LSB = 6;
  localparam int unsigned RELAY_RANGE_LSB = 7;
  localparam int unsigned KEY_RANGE_LSB = 8;
  localparam int unsigned ROUND_RANGE_LSB = 8;
  localparam int unsigned FIFO_RANGE_LSB = 8;

  typedef enum int unsigned {
    RANGE_LOOP,
    RANGE_STS,
    RANGE_RELAY,
    RANGE_KEY,
    RANGE_ROUND,
    RANGE_FIFO,
    RANGES
  } range_e;

  eu_regs_apb_if apb ();

  // LOCKS
  logic frame_active;
  logic config_locked;  // a frame or a round is active

  assign frame_active = csr.rx_state != RX_IDLE || csr.tx_busy || csr.cir_busy || csr.sts_busy ||
      csr.relay_busy;
  assign config_locked = frame_active || round.active;

  // TRANSFER STATE
  // A transfer is taken in the first cycle with psel high that is neither in
  // its access phase nor its completing cycle. This is its setup cycle, or
  // the first access cycle when the setup phase fell in reset.
  logic start;
  logic pending;  // from the first access cycle until the answer
  logic done;  // the completing cycle
  logic answer;

  assign start = psel && !pending && !done;

  // ADDRESS DECODE
  reg_sel_e setup_sel;
  logic     setup_read_only;
  logic     setup_error;

  always_comb begin
    case (paddr)
      REG_ID: setup_sel = SEL_ID;
      REG_CTRL: setup_sel = SEL_CTRL;
      REG_STATUS: setup_sel = SEL_STATUS;
      REG_IRQ_STATUS: setup_sel = SEL_IRQ_STATUS;
      REG_IRQ_ENABLE: setup_sel = SEL_IRQ_ENABLE;
      REG_STICKY: setup_sel = SEL_STICKY;
      REG_TIMER_LO: setup_sel = SEL_TIMER_LO;
      REG_TIMER_HI: setup_sel = SEL_TIMER_HI;
      REG_RX_TS_LO: setup_sel = SEL_RX_TS_LO;
      REG_RX_TS_HI: setup_sel = SEL_RX_TS_HI;
      REG_TX_TS_LO: setup_sel = SEL_TX_TS_LO;
      REG_TX_TS_HI: setup_sel = SEL_TX_TS_HI;
      REG_PRE_FP: setup_sel = SEL_PRE_FP;
      REG_PRE_FP_POWER: setup_sel = SEL_PRE_FP_POWER;
      REG_PRE_PEAK_POWER: setup_sel = SEL_PRE_PEAK_POWER;
      REG_PRE_NOISE: setup_sel = SEL_PRE_NOISE;
      REG_ACQ_STATUS: setup_sel = SEL_ACQ_STATUS;
      REG_ACQ_EARLY: setup_sel = SEL_ACQ_EARLY;
      REG_FRONT_STATUS: setup_sel = SEL_FRONT_STATUS;
      default: begin
        if (apb.cfg_hit) begin
          setup_sel = SEL_CFG;
        end else if (paddr[1:0] != 2'b00) begin
          setup_sel = SEL_NONE;
        end else if (paddr >= TAP_WINDOW_BASE && paddr <= TAP_WINDOW_END) begin
          setup_sel = SEL_TAP;
        end else if (paddr >= STS_TAP_WINDOW_BASE && paddr <= STS_TAP_WINDOW_END) begin
          setup_sel = SEL_STS_TAP;
        end else if (paddr[APB_ADDR_W-1:LOOP_RANGE_LSB] == REG_LOOP_BASE[APB_ADDR_W-1:LOOP_RANGE_LSB])
        begin
          setup_sel = SEL_LOOP;
        end else if (paddr[APB_ADDR_W-1:STS_RANGE_LSB] == REG_STS_BASE[APB_ADDR_W-1:STS_RANGE_LSB])
        begin
          setup_sel = SEL_STS;
        end else if (paddr[APB_ADDR_W-1:RELAY_RANGE_LSB] ==
                     REG_RELAY_BASE[APB_ADDR_W-1:RELAY_RANGE_LSB]) begin
          setup_sel = SEL_RELAY;
        end else if (paddr[APB_ADDR_W-1:KEY_RANGE_LSB] == REG_KEY_BASE[APB_ADDR_W-1:KEY_RANGE_LSB])
        begin
          setup_sel = SEL_KEY;
        end else if (paddr[APB_ADDR_W-1:ROUND_RANGE_LSB] ==
                     REG_ROUND_BASE[APB_ADDR_W-1:ROUND_RANGE_LSB]) begin
          setup_sel = SEL_ROUND;
        end else if (paddr[APB_ADDR_W-1:FIFO_RANGE_LSB] == REG_FIFO_BASE[APB_ADDR_W-1:FIFO_RANGE_LSB])
        begin
          setup_sel = SEL_FIFO;
        end else begin
          setup_sel = SEL_NONE;
        end
      end
    endcase
  end

  always_comb begin
    case (setup_sel)
      SEL_CTRL, SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_STICKY, SEL_CFG, SEL_TIMER_LO, SEL_TIMER_HI,
          SEL_LOOP, SEL_STS, SEL_RELAY, SEL_KEY, SEL_ROUND, SEL_FIFO:
      setup_read_only = 1'b0;
      default: setup_read_only = 1'b1;
    endcase
  end

  // Every mapped address is word aligned, so the exact compares above also
  // reject paddr[1:0] != 0.
  assign setup_error = setup_sel == SEL_NONE || (pwrite && setup_read_only) ||
      (pwrite && setup_sel == SEL_CFG && config_locked);

  // SETUP PHASE
  logic                       write;
  apb_addr_t                  addr;
  apb_data_t                  wdata;
  logic      [APB_STRB_W-1:0] strb;
  logic                       secure;
  reg_sel_e                   sel;
  logic                       access_error;
  logic                       window_sel;  // a tap window, answered after a read
  logic                       range_sel;  // a unit range, answered by its unit
  logic                       frame_active_setup;
  logic                       tx_busy_setup;
  logic                       round_active_setup;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write <= 1'b0;
      sel <= SEL_NONE;
      access_error <= 1'b0;
      window_sel <= 1'b0;
      range_sel <= 1'b0;
      frame_active_setup <= 1'b0;
      tx_busy_setup <= 1'b0;
      round_active_setup <= 1'b0;
    end else if (start) begin
      write <= pwrite;
      sel <= setup_sel;
      access_error <= setup_error;
      window_sel <= setup_sel == SEL_TAP || setup_sel == SEL_STS_TAP;
      range_sel <= setup_sel inside {SEL_LOOP, SEL_STS, SEL_RELAY, SEL_KEY, SEL_ROUND, SEL_FIFO};
      frame_active_setup <= frame_active;
      tx_busy_setup <= csr.tx_busy;
      round_active_setup <= round.active;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      addr   <= paddr;
      wdata  <= pwdata;
      strb   <= pstrb;
      secure <= !pprot[1];
    end
  end

  // LOCAL ACCESS
  logic      reg_write;
  logic      reg_read;
  apb_data_t byte_mask;

  assign reg_write = pending && write && !access_error && !range_sel;
  assign reg_read  = pending && !write && !access_error && !window_sel && !range_sel;

  always_comb begin
    for (int unsigned b = 0; b < APB_STRB_W; b++) begin
      byte_mask[8*b+:8] = {8{strb[b]}};
    end
  end

  // GROUP AND RANGE ACCESS
  assign apb.start = start;
  assign apb.setup_addr = paddr;
  assign apb.setup_sel = setup_sel;
  assign apb.access = pending;
  assign apb.write = write;
  assign apb.addr = addr;
  assign apb.wdata = wdata;
  assign apb.strb = strb;
  assign apb.secure = secure;
  assign apb.sel = sel;
  assign apb.reg_write = reg_write;
  assign apb.reg_read = reg_read;
  assign apb.byte_mask = byte_mask;
  assign apb.write_bits = wdata & byte_mask;
  assign apb.frame_active = frame_active_setup;
  assign apb.tx_busy = tx_busy_setup;
  assign apb.round_active = round_active_setup;
  assign apb.locked = frame_active_setup || round_active_setup;
  assign apb.locked_now = config_locked;

  // REGISTER GROUPS
  // The parts meet csr and round through local copies, each part through the
  // modport of what it drives, so a kept module boundary has one driver per
  // output.
  eu_csr_if part ();
  eu_round_if round_part ();

  assign csr.frame_cfg = part.frame_cfg;
  assign csr.front_cfg = part.front_cfg;
  assign csr.acq_cfg = part.acq_cfg;
  assign csr.sfd_cfg = part.sfd_cfg;
  assign csr.pcir_cfg = part.pcir_cfg;
  assign csr.fp_pre_cfg = part.fp_pre_cfg;
  assign csr.ts_cfg = part.ts_cfg;
  assign csr.code = part.code;
  assign csr.sfd_pattern = part.sfd_pattern;
  assign csr.rx_start = part.rx_start;
  assign csr.tx_start = part.tx_start;
  assign csr.abort = part.abort;
  assign csr.zeroize = part.zeroize;
  assign csr.timer_load = part.timer_load;
  assign csr.timer_value = part.timer_value;

  assign part.counter = csr.counter;
  assign part.key_valid = csr.key_valid;
  assign part.sts_cfg = csr.sts_cfg;
  assign part.tx_busy = csr.tx_busy;
  assign part.rx_state = csr.rx_state;
  assign part.rx_evt = csr.rx_evt;
  assign part.coarse_freq = csr.coarse_freq;
  assign part.early_chips = csr.early_chips;
  assign part.agc_code = csr.agc_code;
  assign part.cir_busy = csr.cir_busy;
  assign part.cir_done = csr.cir_done;
  assign part.acc_sat = csr.acc_sat;
  assign part.tap_sat = csr.tap_sat;
  assign part.pre_fp_valid = csr.pre_fp_valid;
  assign part.pre_fp = csr.pre_fp;
  assign part.rx_ts_valid = csr.rx_ts_valid;
  assign part.rx_ts = csr.rx_ts;
  assign part.tx_ts_valid = csr.tx_ts_valid;
  assign part.tx_ts = csr.tx_ts;
  assign part.tx_evt = csr.tx_evt;
  assign part.pll_locked = csr.pll_locked;
  assign part.sts_sat = csr.sts_sat;
  assign part.relay_done = csr.relay_done;
  assign part.loop_sat = csr.loop_sat;
  assign part.sfd_offset = csr.sfd_offset;

  assign round.start_ok = round_part.start_ok;
  assign round_part.active = round.active;
  assign round_part.rx_start = round.rx_start;
  assign round_part.tx_start = round.tx_start;
  assign round_part.tx_time = round.tx_time;
  assign round_part.frame_abort = round.frame_abort;
  assign round_part.arm_error = round.arm_error;
  assign round_part.round_done = round.round_done;
  assign round_part.record = round.record;
  assign round_part.fifo_ovf = round.fifo_ovf;

  logic arm_error;

  eu_regs_cfg u_cfg (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb.cfg),
      .csr  (part.regs_cfg),
      .round(round_part.regs_cfg)
  );

  eu_regs_ctrl u_ctrl (
      .clk      (clk),
      .rst_n    (rst_n),
      .apb      (apb.ctrl),
      .csr      (part.regs_ctrl),
      .round    (round_part.regs_ctrl),
      .arm_error(arm_error)
  );

  eu_regs_status u_status (
      .clk      (clk),
      .rst_n    (rst_n),
      .apb      (apb.status),
      .csr      (part.regs_status),
      .round    (round_part.regs_status),
      .arm_error(arm_error),
      .irq      (irq)
  );

  eu_regs_tap u_tap (
      .clk   (clk),
      .rst_n (rst_n),
      .apb   (apb.tap),
      .tap_rd(tap_rd),
      .sts_rd(sts_rd)
  );

  // UNIT RANGES
  // The access phase goes to the unit whose range holds the address, and the
  // unit answers in its own time with its own error.
  logic      [RANGES-1:0] range_ready;
  logic      [RANGES-1:0] range_err;
  apb_data_t              range_rdata [RANGES];

  eu_regs_range #(
      .SEL (SEL_LOOP),
      .BASE(REG_LOOP_BASE)
  ) u_loop_range (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb.range),
      .bus  (loop_bus),
      .ready(range_ready[RANGE_LOOP]),
      .err  (range_err[RANGE_LOOP]),
      .rdata(range_rdata[RANGE_LOOP])
  );

  eu_regs_range #(
      .SEL (SEL_STS),
      .BASE(REG_STS_BASE)
  ) u_sts_range (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb.range),
      .bus  (sts_bus),
      .ready(range_ready[RANGE_STS]),
      .err  (range_err[RANGE_STS]),
      .rdata(range_rdata[RANGE_STS])
  );

  eu_regs_range #(
      .SEL (SEL_RELAY),
      .BASE(REG_RELAY_BASE)
  ) u_relay_range (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb.range),
      .bus  (relay_bus),
      .ready(range_ready[RANGE_RELAY]),
      .err  (range_err[RANGE_RELAY]),
      .rdata(range_rdata[RANGE_RELAY])
  );

  eu_regs_range #(
      .SEL (SEL_KEY),
      .BASE(REG_KEY_BASE)
  ) u_key_range (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb.range),
      .bus  (key_bus),
      .ready(range_ready[RANGE_KEY]),
      .err  (range_err[RANGE_KEY]),
      .rdata(range_rdata[RANGE_KEY])
  );

  eu_regs_range #(
      .SEL            (SEL_ROUND),
      .BASE           (REG_ROUND_BASE),
      .FRAME_LOCK_ONLY(1'b1)
  ) u_round_range (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb.range),
      .bus  (round_bus),
      .ready(range_ready[RANGE_ROUND]),
      .err  (range_err[RANGE_ROUND]),
      .rdata(range_rdata[RANGE_ROUND])
  );

  eu_regs_range #(
      .SEL            (SEL_FIFO),
      .BASE           (REG_FIFO_BASE),
      .FRAME_LOCK_ONLY(1'b1)
  ) u_fifo_range (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb.range),
      .bus  (fifo_bus),
      .ready(range_ready[RANGE_FIFO]),
      .err  (range_err[RANGE_FIFO]),
      .rdata(range_rdata[RANGE_FIFO])
  );

  // READ DATA
  apb_data_t read_word;

  always_comb begin
    read_word = apb.cfg_rdata | apb.ctrl_rdata | apb.status_rdata | apb.tap_rdata;
    for (int unsigned r = 0; r < RANGES; r++) begin
      read_word |= range_rdata[r];
    end
  end

  // APB RESPONSE
  // The answer of the access is taken into flops, so pready, pslverr and
  // prdata leave flops. They are gated with rst_n to stay low in reset.
  logic      answer_error;
  logic      error_q;
  apb_data_t read_q;

  always_comb begin
    if (access_error) begin
      answer = 1'b1;
    end else if (range_sel) begin
      answer = |range_ready;
    end else if (window_sel) begin
      answer = apb.tap_done;
    end else begin
      answer = 1'b1;
    end
  end

  assign answer_error = access_error || (window_sel && apb.tap_err) || (range_sel && |range_err);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      done    <= 1'b0;
      error_q <= 1'b0;
      read_q  <= '0;
    end else begin
      pending <= start || (pending && !answer);
      done    <= pending && answer;
      error_q <= pending && answer && answer_error;
      read_q  <= (pending && answer && !write && !answer_error) ? read_word : '0;
    end
  end

  assign pready  = rst_n && done;
  assign pslverr = rst_n && error_q;
  assign prdata  = rst_n ? read_q : '0;

  // UNUSED
  // penable is left out, because psel alone tells the setup cycle apart once
  // the block knows where it is in the transfer.
  logic unused_inputs;

  assign unused_inputs = ^{penable, pprot[2], pprot[0]};

endmodule

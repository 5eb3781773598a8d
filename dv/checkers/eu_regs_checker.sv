// APB4 protocol and register invariants of eu_regs.
module eu_regs_checker
  import eu_pkg::*;
#(
    parameter int unsigned CFG_WORDS = 30
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,

    // UNIT SIDE
    input logic                        rx_start,
    input logic                        tx_start,
    input logic                        abort,
    input logic                        zeroize,
    input logic                        timer_load,
    input logic        [CYCLE_LSB-1:0] timer_value_low,
    input rx_state_e                   rx_state,
    input logic                        tx_busy,
    input logic                        cir_busy,
    input code_len_t                   code_len,
    input delta_log2_t                 delta_log2,
    input sym_len_t                    sym_samples,
    input logic                        tap_req,
    input cir_idx_t                    tap_addr,
    input logic                        tap_ack,
    input logic                        tap_err,
    input logic                        sts_req,
    input logic                        sts_ack,
    input logic                        sts_err,
    input logic                        sts_busy,
    input logic                        relay_busy,
    input logic                        loop_err,
    input logic                        sts_range_err,
    input logic                        relay_err,
    input logic                        key_err,
    input logic                        round_err,
    input logic                        fifo_err,
    input logic                        range_answer,     // a unit range answers in this cycle
    input logic                        round_active,
    input logic                        round_rx_start,
    input logic                        round_tx_start,
    input logic                        round_abort,
    input logic                        round_fifo_ovf,

    // INTERNAL STATE
    input logic [ CFG_WORDS-1:0][APB_DATA_W-1:0] cfg,
    input logic [  IRQ_BITS-1:0]                 irq_status,
    input logic [  IRQ_BITS-1:0]                 irq_enable,
    input logic [  IRQ_BITS-1:0]                 irq_set,
    input logic [  IRQ_BITS-1:0]                 irq_clear,
    input logic [           4:0]                 sticky,
    input logic [APB_DATA_W-1:0]                 timer_lo,
    input logic [           7:0]                 timer_hi
);

  logic access;
  logic tap_window;
  logic tap_read;
  logic reserved;
  logic frame_cfg_addr;
  logic frame_active;
  localparam int unsigned WIDE_W = CODE_LEN_W + 2 ** DELTA_LOG2_W + 1;

  logic [WIDE_W-1:0] expected_samples;

  assign access = psel && penable;
  // Tap windows and unit ranges may take wait states
  assign tap_window = (paddr >= TAP_WINDOW_BASE && paddr <= TAP_WINDOW_END) ||
      (paddr >= STS_TAP_WINDOW_BASE && paddr <= STS_TAP_WINDOW_END);
  assign tap_read = (tap_window && !pwrite && paddr[1:0] == 2'b00) ||
      (paddr >= REG_LOOP_BASE && paddr < REG_FIFO_BASE + 16'h0100);
  assign reserved = paddr > STS_TAP_WINDOW_END && paddr <= 16'hBFFF;
  assign frame_cfg_addr = (paddr >= REG_FRAME_CFG && paddr <= REG_TX_LEAD) ||
      (paddr >= REG_CODE_BASE && paddr < REG_SFD_PATTERN_BASE + 16'(4 * SFD_PATTERN_WORDS));
  assign frame_active = rx_state != RX_IDLE || tx_busy || cir_busy;
  assign expected_samples = WIDE_W'(code_len) << ({1'b0, delta_log2} + 4'd1);

  // TRANSFER PHASES
  // The block takes the setup phase into flops, so a transfer completes in its
  // second access cycle at the earliest, or in its third when its setup phase
  // fell in reset and the block took its first access cycle as the setup.
  localparam int unsigned AGE_W = 8;

  logic             was_reset;
  logic             recent_reset;  // one of the last two edges was in reset
  logic [AGE_W-1:0] age;  // access cycles before this one
  logic             late_q;
  logic             late;
  logic [AGE_W-1:0] first_age;
  logic             first_access;  // the cycle in which the block reads or writes
  logic             setup;  // the cycle whose lock and busy state the transfer uses

  always_ff @(posedge clk) begin
    was_reset <= !rst_n;
    recent_reset <= !rst_n || was_reset;
    if (!rst_n || !access || pready) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 1'b1;
    end
    if (access && age == '0) begin
      late_q <= was_reset;
    end
  end

  assign late = age == '0 ? was_reset : late_q;
  assign first_age = late ? AGE_W'(1) : AGE_W'(0);
  assign first_access = access && age == first_age;
  assign setup = (psel && !penable) || (access && age == '0 && was_reset);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB MASTER
  a_enable_needs_select :
  assert property (penable |-> psel);
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);
  a_hold_until_ready :
  assert property (access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));
  a_enable_drops :
  assert property (access && pready |=> !penable);

  // APB TARGET
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);
  a_error_only_at_end :
  assert property (pslverr |-> access && pready);
  a_error_reads_zero :
  assert property (pslverr |-> prdata == '0);
  a_registers_one_wait :
  assert property (access && !tap_read |-> pready == (age == first_age + 1'b1));
  a_no_early_ready :
  assert property (access && age <= first_age |-> !pready);
  a_unaligned_error :
  assert property (access && pready && paddr[1:0] != 2'b00 |-> pslverr);
  a_tap_write_error :
  assert property (access && pready && pwrite && tap_window |-> pslverr);
  a_reserved_error :
  assert property (access && pready && reserved |-> pslverr);
  a_ctrl_reads_zero :
  assert property (access && !pwrite && paddr == REG_CTRL |-> !pslverr && prdata == '0);
  a_id_reads_block :
  assert property (access && pready && !pwrite && paddr == REG_ID |-> !pslverr &&
      prdata == BLOCK_ID);

  // REGISTER MAP
  logic map_read_only;
  logic map_frame_locked;
  logic map_writable;
  logic map_window;
  logic map_range;
  logic map_locked;
  logic map_range_err;
  logic map_tap_err;
  logic map_error;
  logic window_read;

  assign map_read_only = paddr == 16'h0000 || paddr == 16'h0008 ||
      (paddr >= 16'h0180 && paddr <= 16'h01A8);
  assign map_frame_locked = (paddr >= 16'h0100 && paddr <= 16'h0118) ||
      (paddr >= 16'h0120 && paddr <= 16'h0134) || (paddr >= 16'h0140 && paddr <= 16'h0150) ||
      (paddr >= 16'h0200 && paddr <= 16'h022C);
  assign map_writable = paddr == 16'h0004 || paddr == 16'h000C || paddr == 16'h0010 ||
      paddr == 16'h0014 || paddr == 16'h0154 || paddr == 16'h0158;
  assign map_window = (paddr >= 16'h8000 && paddr <= 16'h9FFF) ||
      (paddr >= 16'hA000 && paddr <= 16'hA7FF);
  assign map_range = paddr >= 16'h0300 && paddr <= 16'h06FF;
  assign window_read = access && map_window && !pwrite && paddr[1:0] == 2'b00;

  // The lock of the setup cycle
  logic setup_frame_active;

  always_ff @(posedge clk) begin
    if (setup) begin
      setup_frame_active <= frame_active;
      map_locked <= frame_active || sts_busy || relay_busy || round_active;
    end
  end

  // The error of a unit range is the one of its answer cycle.
  logic unit_err;

  always_comb begin
    unit_err = fifo_err;
    if (paddr <= 16'h033F) unit_err = loop_err;
    else if (paddr <= 16'h037F) unit_err = sts_range_err;
    else if (paddr <= 16'h03FF) unit_err = relay_err;
    else if (paddr <= 16'h04FF) unit_err = round_err;
    else if (paddr <= 16'h05FF) unit_err = key_err;
  end

  always_ff @(posedge clk) begin
    if (range_answer) map_range_err <= unit_err;
  end

  // The answer of the tap unit decides the error of a window read.
  logic tap_answer;
  logic sts_answer;

  assign tap_answer = tap_req && (tap_ack || tap_err);
  assign sts_answer = sts_req && (sts_ack || sts_err);

  always_ff @(posedge clk) begin
    if (tap_answer) map_tap_err <= tap_err;
    if (sts_answer) map_tap_err <= sts_err;
  end

  assign map_error = paddr[1:0] != 2'b00 || (map_range ? map_range_err :
      !(map_read_only || map_frame_locked || map_writable || map_window) ||
      (pwrite && (map_read_only || map_window)) || (pwrite && map_frame_locked && map_locked) ||
      (window_read && map_tap_err));

  a_error_exact :
  assert property (access && pready |-> pslverr == map_error);

  // Window reads complete in the cycle after the tap unit answers.
  a_window_request :
  assert property (window_read && age == first_age |=> tap_req || sts_req);
  a_window_ready :
  assert property (window_read && (tap_answer || sts_answer) |=> access && pready);

  // An errored write changes no register and gives no command. Its first
  // access cycle is the one before the completing cycle.
  a_error_write_no_effect :
  assert property (disable iff (!rst_n || was_reset) access && pready && pslverr && pwrite |-> $stable(
      cfg
  ) && $stable(
      irq_enable
  ) && $stable(
      {timer_lo, timer_hi}
  ) && ($past(
      irq_status
  ) & ~irq_status) == '0 && ($past(
      sticky
  ) & ~sticky) == '0);
  a_error_write_no_command :
  assert property (disable iff (!rst_n || was_reset) access && pready && pslverr && pwrite |-> rx_start == $past(
      round_rx_start
  ) && tx_start == $past(
      round_tx_start
  ) && abort == $past(
      round_abort
  ) && !zeroize && !timer_load);

  // A dropped record sets STICKY.FIFO_OVF, which only a W1C write clears
  a_fifo_ovf_sticky :
  assert property (round_fifo_ovf |=> sticky[STICKY_FIFO_OVF]);
  a_sticky_held :
  assert property (sticky[STICKY_FIFO_OVF] && !(first_access && pwrite && paddr == REG_STICKY &&
      pstrb[0] && pwdata[STICKY_FIFO_OVF]) |=> sticky[STICKY_FIFO_OVF]);

  // The key range never returns data
  a_key_reads_zero :
  assert property (access && !pwrite && paddr >= 16'h0500 && paddr <= 16'h05FF |-> prdata == '0);
  a_zeroize_command :
  assert property (access && pready && !pslverr && pwrite && paddr == REG_CTRL && pstrb[0] &&
      pwdata[CTRL_ZEROIZE] |-> zeroize && abort);

  // TAP READ HANDSHAKE
  a_tap_req_held :
  assert property (tap_req && !(tap_ack || tap_err) |=> tap_req && $stable(tap_addr));
  a_tap_answer_needs_req :
  assert property (tap_ack || tap_err |-> tap_req);
  a_tap_req_drops :
  assert property (tap_req && (tap_ack || tap_err) |=> !tap_req);
  a_tap_req_only_for_tap_read :
  assert property (disable iff (!rst_n || was_reset) $rose(tap_req) |-> $past(access && tap_read));

  // LOCK
  a_locked_write_error :
  assert property (access && pready && pwrite && setup_frame_active && frame_cfg_addr |-> pslverr);
  a_locked_write_no_effect :
  assert property (disable iff (!rst_n || was_reset) access && pready && pwrite && setup_frame_active && frame_cfg_addr |-> $stable(
      cfg
  ));
  a_config_only_by_write :
  assert property (!(access && pwrite) |=> $stable(cfg));

  // COMMANDS
  a_rx_start_pulse :
  assert property (rx_start |=> !rx_start);
  a_tx_start_pulse :
  assert property (tx_start |=> !tx_start);
  a_abort_pulse :
  assert property (abort |=> !abort);
  a_zeroize_pulse :
  assert property (zeroize |=> !zeroize);
  a_timer_load_pulse :
  assert property (timer_load |=> !timer_load);
  a_rx_start_legal :
  assert property (rx_start |-> pair_legal(
      code_len, delta_log2
  ) && 32'(sym_samples) == 32'(expected_samples) && !abort);
  // A command pulses two cycles after the setup cycle whose busy state it
  // was checked against.
  a_rx_start_idle :
  assert property (disable iff (!rst_n || recent_reset) rx_start && !$past(
      round_rx_start
  ) |-> $past(
      !frame_active, 2
  ));
  a_round_rx_start_idle :
  assert property (disable iff (!rst_n || was_reset) rx_start && $past(
      round_rx_start
  ) |-> $past(
      !frame_active
  ));
  a_tx_start_legal :
  assert property (tx_start |-> pair_legal(
      code_len, delta_log2
  ) && 32'(sym_samples) == 32'(expected_samples) && !abort);
  a_tx_start_free :
  assert property (disable iff (!rst_n || recent_reset) tx_start && !$past(
      round_tx_start
  ) |-> $past(
      !tx_busy, 2
  ));
  a_round_tx_start_free :
  assert property (disable iff (!rst_n || was_reset) tx_start && $past(
      round_tx_start
  ) |-> $past(
      !tx_busy
  ));
  a_timer_load_idle :
  assert property (disable iff (!rst_n || recent_reset) timer_load |-> $past(
      !frame_active, 2
  ) && timer_value_low == '0);
  a_zeroize_aborts :
  assert property (zeroize |-> abort);

  // INTERRUPTS
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable));
  a_event_set_wins :
  assert property (irq_set != '0 |=> (irq_status & $past(irq_set)) == $past(irq_set));
  a_clear_only_by_w1c :
  assert property (1'b1 |=> ($past(irq_status) & ~irq_status & ~$past(irq_clear)) == '0);

  // COVERAGE
  c_tap_read_waits :
  cover property (access && tap_read && !pready ##1 access && !pready ##1 pready);
  c_locked_write :
  cover property (access && pwrite && frame_active && frame_cfg_addr);
  c_set_meets_clear :
  cover property ((irq_set & irq_clear) != '0);

  // COVER POINTS
  logic      sfd_missed;  // SFD timeout in the RX window still open
  rx_state_e rx_state_q;

  // A window opens on the step from idle to search, which also covers the RX
  // windows of a round, since those do not pass through RX_START.
  always_ff @(posedge clk) begin
    rx_state_q <= rx_state;
    if (!rst_n || (rx_state == RX_SEARCH && rx_state_q == RX_IDLE) || irq_set[IRQ_RX_DONE]) begin
      sfd_missed <= 1'b0;
    end else if (irq_set[IRQ_SFD_TIMEOUT]) begin
      sfd_missed <= 1'b1;
    end
  end

  c_rx_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_RX_DONE]);
  c_rx_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_RX_TIMEOUT]);
  c_sfd_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_SFD_TIMEOUT]);
  c_sfd_timeout_then_frame :
  cover property (@(posedge clk) disable iff (!rst_n) sfd_missed && irq_set[IRQ_RX_DONE]);
  c_sample_gap :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_SAMPLE_GAP]);
  c_pll_loss_tx :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_PLL_LOSS] && irq_set[IRQ_TX_DONE]);
  c_pll_loss_rx :
  cover property (@(posedge clk) disable iff (!rst_n || was_reset) irq_set[IRQ_PLL_LOSS] && $past(
      rx_state != RX_IDLE
  ));
  c_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_SATURATION]);
  c_arm_error :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_ARM_ERROR]);
  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

endmodule

bind eu_regs eu_regs_checker #(
    .CFG_WORDS(CFG_WORDS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .rx_start       (csr.rx_start),
    .tx_start       (csr.tx_start),
    .abort          (csr.abort),
    .zeroize        (csr.zeroize),
    .timer_load     (csr.timer_load),
    .timer_value_low(csr.timer_value[CYCLE_LSB-1:0]),
    .rx_state       (csr.rx_state),
    .tx_busy        (csr.tx_busy),
    .cir_busy       (csr.cir_busy),
    .code_len       (csr.frame_cfg.code_len),
    .delta_log2     (csr.frame_cfg.delta_log2),
    .sym_samples    (csr.frame_cfg.sym_samples),
    .tap_req        (tap_rd.req),
    .tap_addr       (tap_rd.addr),
    .tap_ack        (tap_rd.ack),
    .tap_err        (tap_rd.err),
    .sts_req        (sts_rd.req),
    .sts_ack        (sts_rd.ack),
    .sts_err        (sts_rd.err),
    .sts_busy       (csr.sts_busy),
    .relay_busy     (csr.relay_busy),
    .loop_err       (loop_bus.err),
    .sts_range_err  (sts_bus.err),
    .relay_err      (relay_bus.err),
    .key_err        (key_bus.err),
    .round_err      (round_bus.err),
    .fifo_err       (fifo_bus.err),
    .range_answer   (|range_ready),
    .round_active   (round.active),
    .round_rx_start (round.rx_start),
    .round_tx_start (round.tx_start),
    .round_abort    (round.frame_abort),
    .round_fifo_ovf (round.fifo_ovf),
    .cfg            (u_cfg.cfg),
    .irq_status     (u_status.irq_status),
    .irq_enable     (u_status.irq_enable),
    .irq_set        (u_status.irq_set),
    .irq_clear      (u_status.irq_clear),
    .sticky         (u_status.sticky),
    .timer_lo       (u_ctrl.timer_lo),
    .timer_hi       (u_ctrl.timer_hi)
);

// Formal harness of the APB target of eu_regs against the register map.
module eu_regs_formal
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [2:0] pprot,
    input rx_state_e rx_state,
    input logic tx_busy,
    input logic cir_busy,
    input logic sts_busy,
    input logic relay_busy,
    input logic round_active,
    input logic round_rx_start,
    input logic round_tx_start,
    input logic round_frame_abort,
    input logic round_fifo_ovf,
    input logic [5:0] range_err,  // loop, STS, relay, key, round and FIFO ranges
    input logic tap_ack,
    input logic tap_err,
    input logic sts_ack,
    input logic sts_err
);

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  // Events, results and read data not driven here are free in every cycle.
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

  assign csr.rx_state      = rx_state;
  assign csr.tx_busy       = tx_busy;
  assign csr.cir_busy      = cir_busy;
  assign csr.sts_busy      = sts_busy;
  assign csr.relay_busy    = relay_busy;
  assign round.active      = round_active;
  assign round.rx_start    = round_rx_start;
  assign round.tx_start    = round_tx_start;
  assign round.frame_abort = round_frame_abort;
  assign round.fifo_ovf    = round_fifo_ovf;

  assign loop_bus.err      = range_err[0];
  assign sts_bus.err       = range_err[1];
  assign relay_bus.err     = range_err[2];
  assign key_bus.err       = range_err[3];
  assign round_bus.err     = range_err[4];
  assign fifo_bus.err      = range_err[5];
  assign tap_rd.ack        = tap_ack;
  assign tap_rd.err        = tap_err;
  assign sts_rd.ack        = sts_ack;
  assign sts_rd.err        = sts_err;

  // Every unit range answers in the access cycle.
  assign loop_bus.ready    = 1'b1;
  assign sts_bus.ready     = 1'b1;
  assign relay_bus.ready   = 1'b1;
  assign key_bus.ready     = 1'b1;
  assign round_bus.ready   = 1'b1;
  assign fifo_bus.ready    = 1'b1;

  eu_regs u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .csr      (csr),
      .tap_rd   (tap_rd),
      .sts_rd   (sts_rd),
      .loop_bus (loop_bus),
      .sts_bus  (sts_bus),
      .relay_bus(relay_bus),
      .key_bus  (key_bus),
      .round_bus(round_bus),
      .fifo_bus (fifo_bus),
      .round    (round)
  );

  // RESET FIRST
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // APB MASTER
  // An access phase follows a setup phase, except right after reset, where
  // the setup phase may have fallen in the last reset cycle.
  logic access;
  logic was_reset;
  logic held_psel;
  logic held_penable;
  logic held_pwrite;
  logic held_ready;
  logic [APB_ADDR_W-1:0] held_paddr;
  logic [APB_DATA_W-1:0] held_pwdata;
  logic [APB_STRB_W-1:0] held_pstrb;
  logic [2:0] held_pprot;
  logic held_fields;

  assign access = psel && penable;
  assign held_fields = pwrite == held_pwrite && paddr == held_paddr && pwdata == held_pwdata &&
      pstrb == held_pstrb && pprot == held_pprot;

  always_ff @(posedge clk) begin
    was_reset    <= !rst_n;
    held_psel    <= psel && rst_n;
    held_penable <= penable;
    held_pwrite  <= pwrite;
    held_paddr   <= paddr;
    held_pwdata  <= pwdata;
    held_pstrb   <= pstrb;
    held_pprot   <= pprot;
    held_ready   <= pready;
  end

  always_comb begin
    if (penable) assume (psel);
    if (initialized && !held_psel && !was_reset) assume (!penable);
    if (initialized && held_psel && !held_penable) assume (psel && penable && held_fields);
    if (initialized && held_psel && held_penable && !held_ready) begin
      assume (psel && penable && held_fields);
    end
    if (initialized && held_psel && held_penable && held_ready) assume (!penable);
  end

  // TRANSFER PHASES
  // The block takes the first access cycle as its setup cycle when the setup
  // phase fell in reset, and the transfer is one cycle later then.
  logic [2:0] age;
  logic late_q;
  logic late;
  logic [2:0] first_age;
  logic first_access;
  logic setup;

  always_ff @(posedge clk) begin
    if (!rst_n || !access || pready) age <= '0;
    else age <= age + 1'b1;
    if (access && age == '0) late_q <= was_reset;
  end

  assign late = age == '0 ? was_reset : late_q;
  assign first_age = late ? 3'd1 : 3'd0;
  assign first_access = access && age == first_age;
  assign setup = rst_n && ((psel && !penable) || (access && age == '0 && was_reset));

  // TAP UNITS
  // A tap unit answers once, one or two cycles after it first sees the request.
  logic [1:0] tap_age;
  logic [1:0] sts_age;

  always_ff @(posedge clk) begin
    tap_age <= (rst_n && tap_rd.req && !(tap_ack || tap_err)) ? tap_age + 1'b1 : '0;
    sts_age <= (rst_n && sts_rd.req && !(sts_ack || sts_err)) ? sts_age + 1'b1 : '0;
  end

  always_comb begin
    assume (!(tap_ack && tap_err));
    assume (!(sts_ack && sts_err));
    if (tap_ack || tap_err) assume (tap_rd.req && tap_age != '0);
    if (sts_ack || sts_err) assume (sts_rd.req && sts_age != '0);
    if (tap_rd.req && tap_age == 2'd2) assume (tap_ack || tap_err);
    if (sts_rd.req && sts_age == 2'd2) assume (sts_ack || sts_err);
  end

  // REGISTER MAP
  logic aligned;
  logic read_only;  // ID, STATUS and the results
  logic frame_locked;  // FRAME_CFG to TX_LEAD, the code table and the SFD pattern
  logic writable;  // CTRL, IRQ_STATUS, IRQ_ENABLE, STICKY and the timer staging
  logic window;
  logic unit_range;
  logic locked;
  logic expect_error;
  logic unit_error;
  logic tap_error;

  assign aligned = paddr[1:0] == 2'b00;
  assign read_only = paddr == 16'h0000 || paddr == 16'h0008 ||
      (paddr >= 16'h0180 && paddr <= 16'h01A8);
  assign frame_locked = (paddr >= 16'h0100 && paddr <= 16'h0118) ||
      (paddr >= 16'h0120 && paddr <= 16'h0134) || (paddr >= 16'h0140 && paddr <= 16'h0150) ||
      (paddr >= 16'h0200 && paddr <= 16'h022C);
  assign writable = paddr == 16'h0004 || paddr == 16'h000C || paddr == 16'h0010 ||
      paddr == 16'h0014 || paddr == 16'h0154 || paddr == 16'h0158;
  assign window = (paddr >= 16'h8000 && paddr <= 16'h9FFF) ||
      (paddr >= 16'hA000 && paddr <= 16'hA7FF);
  assign unit_range = paddr >= 16'h0300 && paddr <= 16'h06FF;
  // The lock and busy state of the setup cycle
  logic setup_frame_active;
  logic setup_round_active;

  always_ff @(posedge clk) begin
    if (setup) begin
      setup_frame_active <= rx_state != RX_IDLE || tx_busy || cir_busy || sts_busy || relay_busy;
      setup_round_active <= round_active;
    end
  end

  assign locked = setup_frame_active || setup_round_active;

  // The error of a unit range is the one of the cycle in which it is selected.
  logic unit_error_now;
  logic unit_selected;

  always_comb begin
    unit_error_now = 1'b0;
    if (paddr >= 16'h0300 && paddr <= 16'h033F) unit_error_now = range_err[0];
    else if (paddr >= 16'h0340 && paddr <= 16'h037F) unit_error_now = range_err[1];
    else if (paddr >= 16'h0380 && paddr <= 16'h03FF) unit_error_now = range_err[2];
    else if (paddr >= 16'h0400 && paddr <= 16'h04FF) unit_error_now = range_err[4];
    else if (paddr >= 16'h0500 && paddr <= 16'h05FF) unit_error_now = range_err[3];
    else if (paddr >= 16'h0600 && paddr <= 16'h06FF) unit_error_now = range_err[5];
  end

  assign unit_selected = loop_bus.sel || sts_bus.sel || relay_bus.sel || key_bus.sel ||
      round_bus.sel || fifo_bus.sel;

  always_ff @(posedge clk) begin
    if (unit_selected) unit_error <= unit_error_now;
  end

  // The tap answer is the one registered for this transfer.
  logic tap_answer_error;

  always_ff @(posedge clk) begin
    if (tap_ack || tap_err) tap_answer_error <= tap_err;
    if (sts_ack || sts_err) tap_answer_error <= sts_err;
  end

  assign tap_error = window && !pwrite && tap_answer_error;

  assign expect_error = !aligned || (unit_range ? unit_error :
      !(read_only || frame_locked || writable || window) ||
      (pwrite && (read_only || window)) || (pwrite && frame_locked && locked) || tap_error);

  // STATE BEFORE AN ERRORED WRITE
  // Eighteen configuration words, eight code words and four pattern words
  localparam int unsigned CFG_WORDS = 30;

  logic                                  errored_write;
  logic [  IRQ_BITS-1:0]                 past_irq_status;
  logic [           4:0]                 past_sticky;
  logic                                  past_round_rx_start;
  logic                                  past_round_tx_start;
  logic                                  past_round_frame_abort;
  logic                                  past_fifo_ovf;
  logic                                  past_sticky_clear;
  logic [APB_DATA_W-1:0]                 past_timer_lo;
  logic [           7:0]                 past_timer_hi;
  logic [  IRQ_BITS-1:0]                 past_irq_enable;
  logic [ CFG_WORDS-1:0][APB_DATA_W-1:0] past_cfg;

  assign errored_write = access && pready && pslverr && pwrite;

  always_ff @(posedge clk) begin
    past_irq_status <= u_regs.u_status.irq_status;
    past_sticky <= u_regs.u_status.sticky;
    past_irq_enable <= u_regs.u_status.irq_enable;
    past_timer_lo <= u_regs.u_ctrl.timer_lo;
    past_timer_hi <= u_regs.u_ctrl.timer_hi;
    past_cfg <= u_regs.u_cfg.cfg;
    past_round_rx_start <= round_rx_start;
    past_round_tx_start <= round_tx_start;
    past_round_frame_abort <= round_frame_abort;
    past_fifo_ovf <= rst_n && round_fifo_ovf;
    past_sticky_clear <= !rst_n || first_access && pwrite && paddr == 16'h0014 && pstrb[0] &&
        pwdata[3];
  end

  // INDUCTION LEMMAS
  // The tap sequence and the transfer state of the block are tied to the
  // transfer they serve so that k-induction closes.
  logic window_read;
  logic held_transfer;  // the block holds a taken transfer

  assign window_read   = access && window && !pwrite && aligned;
  assign held_transfer = u_regs.pending || u_regs.done;

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (tap_age <= 2'd2 && sts_age <= 2'd2);
      assert (!(tap_rd.req && sts_rd.req));
      if (u_regs.u_tap.tap_state == 1'b0)
        assert (!tap_rd.req && !sts_rd.req && (!window_read || age <= first_age || pready));
      if (u_regs.u_tap.tap_state == 1'b1) begin
        assert ((tap_rd.req || sts_rd.req) && sts_rd.req == u_regs.u_tap.tap_sts && window_read);
        assert (age == (sts_rd.req ? 3'(sts_age) : 3'(tap_age)) + first_age + 3'd1);
        assert (u_regs.pending && !pready);
      end
      assert (u_regs.pending == (access && !pready && age >= first_age));
      if (held_transfer) begin
        assert (u_regs.addr == paddr && u_regs.write == pwrite && u_regs.sel == u_regs.setup_sel);
        assert (u_regs.wdata == pwdata && u_regs.strb == pstrb && u_regs.secure == !pprot[1]);
        assert (u_regs.frame_active_setup == setup_frame_active);
        assert (u_regs.round_active_setup == setup_round_active);
        assert (u_regs.u_cfg.cfg_hit == u_regs.u_cfg.setup_hit);
      end
      assert (unit_selected == (u_regs.pending && u_regs.range_sel));
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      // Completion
      if (access && !window_read) assert (pready == (age == first_age + 3'd1));
      if (access) assert (age <= 3'd5);
      if (pready) assert (access && age > first_age);

      // Error cases
      if (access && pready) assert (pslverr == expect_error);
      if (pslverr) assert (access && pready && prdata == '0);

      // A dropped record sets STICKY.FIFO_OVF, which only a W1C write clears
      if (past_fifo_ovf) assert (u_regs.u_status.sticky[3]);
      if (past_sticky[3] && !past_sticky_clear) assert (u_regs.u_status.sticky[3]);

      // An errored write changes nothing
      if (errored_write) begin
        assert (u_regs.u_cfg.cfg == past_cfg);
        assert (u_regs.u_status.irq_enable == past_irq_enable);
        assert (u_regs.u_ctrl.timer_lo == past_timer_lo && u_regs.u_ctrl.timer_hi == past_timer_hi);
        assert ((past_irq_status & ~u_regs.u_status.irq_status) == '0);
        assert ((past_sticky & ~u_regs.u_status.sticky) == '0);
        assert (csr.rx_start == past_round_rx_start && csr.tx_start == past_round_tx_start);
        assert (csr.abort == past_round_frame_abort && !csr.zeroize && !csr.timer_load);
      end
    end
  end

endmodule

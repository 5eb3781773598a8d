// Top level of the Eucryptite-UWB ranging baseband.
module eu_top
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC
    input logic                   adc_valid,
    input logic [LANES*ADC_W-1:0] adc_i,
    input logic [LANES*ADC_W-1:0] adc_q,

    // FRONT END
    output logic [AGC_W-1:0] agc_code,
    output logic             rx_en,
    input  logic             pll_lock,

    // TRANSMIT
    output logic                    tx_en,
    output logic [CHIP_LANES*2-1:0] tx_chip,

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

    output logic irq
);

  // INTERFACES
  eu_csr_if csr ();
  eu_tap_rd_if tap_rd ();
  eu_stream_if stream ();
  eu_front_ctrl_if front_ctrl ();
  eu_frame_if frame ();
  eu_acq_if acq ();
  eu_acq_corr_if acq_corr ();
  eu_cir_if pre_cir ();
  eu_cir_if sts_cir ();
  eu_fp_res_if fp_res ();
  eu_fp_scan_if fp_scan ();
  eu_rx_time_if rx_time ();
  eu_tx_if tx ();
  eu_sts_rd_if sts_rd ();
  eu_reg_bus_if loop_bus ();
  eu_reg_bus_if sts_bus ();
  eu_reg_bus_if relay_bus ();
  eu_reg_bus_if key_bus ();
  eu_sts_if sts_tx ();
  eu_sts_if sts_rx ();
  eu_relay_if relay_facts ();
  eu_sts_rd_if relay_rd ();
  eu_sts_ref_if sts_ref ();
  eu_sts_time_if sts_time ();
  eu_sts_ring_if sts_ring ();
  eu_reg_bus_if round_bus ();
  eu_reg_bus_if fifo_bus ();
  eu_round_if round ();
  eu_range_if range ();
  eu_fifo_if fifo ();

  // CLOCKING
  logic pll_locked;

  eu_sync #(
      .RESET_VALUE(1'b0)
  ) u_pll_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(pll_lock),
      .sync_out(pll_locked)
  );

  assign csr.pll_locked = pll_locked;

  // REGISTERS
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

  // RECEIVE FRONT
  eu_rx_front u_rx_front (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .stream   (stream.src),
      .ctrl     (front_ctrl.front),
      .csr      (csr.front)
  );

  assign agc_code = csr.agc_code;

  // ACQUISITION
  eu_acq u_acq (
      .clk       (clk),
      .rst_n     (rst_n),
      .frame     (frame.snk),
      .acq       (acq.acq),
      .front_ctrl(front_ctrl.acq),
      .csr       (csr.acq),
      .corr      (acq_corr.acq)
  );

  // ACQUISITION CORRELATOR
  eu_acq_corr u_acq_corr (
      .clk   (clk),
      .stream(stream.snk),
      .corr  (acq_corr.corr)
  );

  // SFD DETECTOR AND FRAME TIMER
  eu_sfd u_sfd (
      .clk       (clk),
      .rst_n     (rst_n),
      .stream    (stream.snk),
      .acq       (acq.timer),
      .frame     (frame.timer),
      .rx_time   (rx_time.timer),
      .front_ctrl(front_ctrl.timer),
      .csr       (csr.timer),
      .sts_time  (sts_time.timer),
      .relay     (relay_facts.timer),
      .rx_en     (rx_en)
  );

  // CARRIER AND TIMING LOOP
  eu_loop u_loop (
      .clk       (clk),
      .rst_n     (rst_n),
      .acq       (acq.snk),
      .frame     (frame.snk),
      .sts_ref   (sts_ref.loop),
      .front_ctrl(front_ctrl.loop),
      .bus       (loop_bus.unit),
      .csr       (csr.loop)
  );

  // PREAMBLE CIR
  eu_pcir u_pcir (
      .clk   (clk),
      .rst_n (rst_n),
      .frame (frame.snk),
      .csr   (csr.pcir),
      .cir   (pre_cir.src),
      .tap_rd(tap_rd.pcir),
      .relay (relay_facts.pcir)
  );

  // FIRST-PATH ENGINE
  eu_fp u_fp (
      .clk  (clk),
      .rst_n(rst_n),
      .pre  (pre_cir.fp),
      .sts  (sts_cir.fp),
      .res  (fp_res.fp),
      .csr  (csr.fp),
      .scan (fp_scan.fp)
  );

  eu_fp_stream u_fp_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .scan (fp_scan.scan)
  );

  // STS CORRELATOR
  eu_sts_corr u_sts_corr (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (frame.snk),
      .sts_time(sts_time.corr),
      .sts     (sts_rx.user),
      .cir     (sts_cir.src),
      .apb_rd  (sts_rd.corr),
      .relay_rd(relay_rd.corr),
      .sts_ref (sts_ref.corr),
      .relay   (relay_facts.corr),
      .csr     (csr.sts_corr),
      .ring    (sts_ring.corr)
  );

  // STS TAP RINGS
  eu_sts_corr_acc u_sts_corr_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .ring (sts_ring.ring)
  );

  // TIMESTAMPS
  eu_tsr u_tsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (csr.tsr),
      .tx     (tx.tsr),
      .rx_time(rx_time.tsr),
      .fp     (fp_res.snk)
  );

  // RELAY CHECKER
  eu_relay u_relay (
      .clk    (clk),
      .rst_n  (rst_n),
      .fp     (fp_res.snk),
      .rx_time(rx_time.snk),
      .facts  (relay_facts.relay),
      .rd     (relay_rd.user),
      .bus    (relay_bus.unit),
      .csr    (csr.relay)
  );

  // TRANSMIT SEQUENCER
  eu_tx_seq u_tx_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .tx     (tx.seq),
      .csr    (csr.seq),
      .sts    (sts_tx.user),
      .tx_en  (tx_en),
      .tx_chip(tx_chip)
  );

  // STS GENERATOR AND REGISTERS
  eu_sts_gen u_sts_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (csr.gen),
      .key_bus(key_bus.unit),
      .tx     (sts_tx.gen),
      .rx     (sts_rx.gen)
  );

  eu_sts_regs u_sts_regs (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (sts_bus.unit),
      .round(round.sts),
      .csr  (csr.sts_regs)
  );

  // ROUND CONTROLLER
  eu_round u_round (
      .clk     (clk),
      .rst_n   (rst_n),
      .bus     (round_bus.unit),
      .fifo_bus(fifo_bus.unit),
      .round   (round.round),
      .csr     (csr.round),
      .fp      (fp_res.snk),
      .rng     (range.user),
      .fifo    (fifo.user)
  );

  // RANGING
  eu_tsr_range u_tsr_range (
      .clk  (clk),
      .rst_n(rst_n),
      .rng  (range.range)
  );

  // RESULT FIFO
  eu_result_fifo #(
      .RECORDS(FIFO_RECORDS)
  ) u_result_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (fifo.push),
      .record  (fifo.record),
      .pop     (fifo.pop),
      .pop_data(fifo.pop_data),
      .empty   (fifo.empty),
      .level   (fifo.level),
      .overflow(fifo.overflow)
  );

  // UNUSED
  // The STS range ignores pprot, and the job source is implied by the interface.
  logic unused_signals;

  assign unused_signals = ^{frame.sym_start, pre_cir.job.src, sts_bus.secure};

endmodule

// STS correlator with its first-path job and tap reads.
module eu_sts_corr
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    eu_frame_if.snk     frame,
    eu_sts_time_if.corr sts_time,
    eu_sts_if.user      sts,
    eu_cir_if.src       cir,
    eu_sts_rd_if.corr   apb_rd,
    eu_sts_rd_if.corr   relay_rd,
    eu_sts_ref_if.corr  sts_ref,
    eu_relay_if.corr    relay,
    eu_csr_if.sts_corr  csr,
    eu_sts_ring_if.corr ring
);

  typedef enum logic [2:0] {
    CORR_IDLE,
    CORR_RUN,
    CORR_JOB,
    CORR_STREAM,
    CORR_WAIT
  } corr_state_e;

  // CONTROL
  corr_state_e state_q;
  logic        start;
  logic        abort;
  logic        acc_done;
  logic        seq_idle;
  logic        fifo_empty;
  logic        flushed;
  logic        sat_seen_q;
  logic        quad_valid;
  logic        clear;
  logic        spacing8_q;  // layout of the taps held

  assign start = sts_time.start;
  assign clear = state_q == CORR_IDLE && start;
  assign abort = state_q == CORR_RUN && (sts_time.stop || csr.abort);
  assign acc_done = state_q == CORR_RUN && !abort && flushed && !quad_valid && fifo_empty &&
      seq_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CORR_IDLE;
    end else begin
      case (state_q)
        CORR_IDLE: begin
          if (start) begin
            state_q <= CORR_RUN;
          end
        end
        CORR_RUN: begin
          if (abort) begin
            state_q <= CORR_IDLE;
          end else if (acc_done) begin
            state_q <= CORR_JOB;
          end
        end
        CORR_JOB: begin
          if (cir.job_ready) begin
            state_q <= CORR_STREAM;
          end
        end
        CORR_STREAM: begin
          if (cir.tap_valid && cir.tap_ready && cir.tap_last) begin
            state_q <= CORR_WAIT;
          end
        end
        CORR_WAIT: begin
          if (cir.job_done) begin
            state_q <= CORR_IDLE;
          end
        end
        default: state_q <= CORR_IDLE;
      endcase
    end
  end

  // The timer may take a new layout at the next arm, while the taps of this
  // STS are still read with the old one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing8_q <= 1'b0;
    end else if (clear) begin
      spacing8_q <= sts_time.cfg.spacing8;
    end
  end

  // TAP CLEAR
  // The rings write zero for one full turn after the start, well before the
  // first window position arrives.
  localparam int unsigned CLEAR_CYCLES = 4;

  logic [$clog2(CLEAR_CYCLES+1)-1:0] clear_left_q;
  logic                              clearing;

  assign clearing = clear_left_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_left_q <= '0;
    end else if (clear) begin
      clear_left_q <= ($clog2(CLEAR_CYCLES + 1))'(CLEAR_CYCLES);
    end else if (clearing) begin
      clear_left_q <= clear_left_q - 1'b1;
    end
  end

  // GENERATOR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sts.start <= 1'b0;
      sts.stop  <= 1'b0;
    end else begin
      sts.start <= state_q == CORR_IDLE && start;
      sts.stop  <= abort || acc_done;
    end
  end

  // SAMPLES, aligned with the window positions
  csample_t [LANES-1:0] sample_q;

  always_ff @(posedge clk) begin
    sample_q <= frame.sample;
  end

  // REALIGNER AND FIFO
  csample_t [LANES-1:0] quad;
  logic                 pair_valid;
  csample_t [LANES-1:0] pair;
  logic                 pop;
  csample_t [LANES-1:0] pop_quad;

  eu_sts_corr_align u_align (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .lane_valid(state_q == CORR_RUN ? sts_time.lane_valid : '0),
      .skip      (state_q == CORR_RUN ? sts_time.skip : '0),
      .sample    (sample_q),
      .last      (state_q == CORR_RUN && sts_time.last),
      .quad_valid(quad_valid),
      .quad      (quad),
      .pair_valid(pair_valid),
      .pair      (pair),
      .flushed   (flushed)
  );

  eu_sts_corr_fifo u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .quad_valid(quad_valid),
      .quad      (quad),
      .pair_valid(pair_valid),
      .pair      (pair),
      .pop       (pop),
      .pop_quad  (pop_quad),
      .empty     (fifo_empty)
  );

  // SEQUENCER
  logic                        acc_valid;
  logic     [             1:0] acc_phase;
  csample_t [       LANES-1:0] acc_sample;
  logic     [    STS_ROWS-1:0] row_valid;
  logic     [    STS_ROWS-1:0] row_pol;
  logic     [STS_PULSES_W-1:0] pulses;

  eu_sts_corr_seq u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .spacing8  (sts_time.cfg.spacing8),
      .segs      (sts_time.cfg.segs),
      .seg_kchips(sts_time.cfg.seg_kchips),
      .gap_blocks(sts_time.cfg.gap[STS_GAP_W-1:STS_GAP_ALIGN]),
      .fifo_empty(fifo_empty || state_q != CORR_RUN || clearing),
      .fifo_quad (pop_quad),
      .pop       (pop),
      .ring_phase(ring.ring_phase),
      .run       (state_q == CORR_RUN),
      .pol_valid (sts.valid),
      .pol       (sts.pol),
      .pol_ready (sts.ready),
      .acc_valid (acc_valid),
      .acc_phase (acc_phase),
      .acc_sample(acc_sample),
      .row_valid (row_valid),
      .row_pol   (row_pol),
      .idle      (seq_idle),
      .pulses    (pulses)
  );

  // TAP RINGS
  assign ring.spacing8   = spacing8_q;
  assign ring.clearing   = clearing;
  assign ring.acc_valid  = acc_valid;
  assign ring.acc_sample = acc_sample;
  assign ring.row_valid  = row_valid;
  assign ring.row_pol    = row_pol;

  // REFERENCE-TAP SUMS
  eu_sts_corr_ref u_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear || abort || acc_done),
      .spacing8  (spacing8_q),
      .lead      (sts_time.lead),
      .acc_valid (acc_valid),
      .acc_phase (acc_phase),
      .acc_sample(acc_sample),
      .row_valid (row_valid),
      .row_pol   (row_pol),
      .sts_ref   (sts_ref)
  );

  // READS AND TAP STREAM
  eu_sts_corr_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .owned         (state_q == CORR_RUN),
      .spacing8      (spacing8_q),
      .ring_phase    (ring.ring_phase),
      .stream_start  (state_q == CORR_JOB && cir.job_ready),
      .tail_start    (csr.fp_sts_cfg.tail_start),
      .tail_log2     (csr.fp_sts_cfg.tail_log2),
      .tap_ready     (cir.tap_ready),
      .tap_valid     (cir.tap_valid),
      .tap_idx       (cir.tap_idx),
      .tap           (cir.tap),
      .tap_last      (cir.tap_last),
      .nbr_valid     (cir.rd_valid),
      .nbr_ready     (cir.rd_ready),
      .nbr_addr      (cir.rd_addr[STS_TAP_IDX_W-1:0]),
      .nbr_data_valid(cir.rd_data_valid),
      .nbr_data      (cir.rd_data),
      .apb_rd        (apb_rd),
      .relay_rd      (relay_rd),
      .head_row      (ring.head_row),
      .head_taps     (ring.head_taps)
  );

  // JOB
  assign cir.job_valid = state_q == CORR_JOB;
  assign cir.job.src   = CIR_STS;
  assign cir.job.size  = spacing8_q ? cir_len_t'(STS_TAPS_MAX) : cir_len_t'(STS_TAPS_MAX / 2);
  assign cir.job.cfg   = csr.fp_sts_cfg;

  // STATUS AND RELAY FACTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sat_seen_q     <= 1'b0;
      csr.sts_sat    <= 1'b0;
      csr.sts_busy   <= 1'b0;
      relay.sts_done <= 1'b0;
    end else begin
      csr.sts_sat    <= ring.sat && !sat_seen_q && state_q == CORR_RUN;
      relay.sts_done <= acc_done;
      if (clear) begin
        sat_seen_q <= 1'b0;
      end else if (ring.sat && state_q == CORR_RUN) begin
        sat_seen_q <= 1'b1;
      end
      if (clear) begin
        csr.sts_busy <= 1'b1;
      end else if (abort || (state_q == CORR_WAIT && cir.job_done)) begin
        csr.sts_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_done) begin
      relay.lead    <= STS_POS_W'(sts_time.lead);
      relay.pulses  <= pulses;
      relay.sts_sat <= sat_seen_q || ring.sat;
    end
  end

  // UNUSED
  logic unused_inputs;

  assign unused_inputs = ^{frame.valid, frame.lane_valid, frame.addr, frame.sym_start,
      frame.sym_count, frame.detect, frame.state, frame.dec_valid, frame.dec_sym, frame.dec,
      frame.dec_last, cir.rd_addr[CIR_IDX_W-1:STS_TAP_IDX_W], sts_time.cfg.gap0,
      sts_time.cfg.margin, sts_time.cfg.gap[STS_GAP_ALIGN-1:0], csr.frame_cfg, csr.sts_cfg};

endmodule

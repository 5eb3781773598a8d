// Preamble CIR: coherent accumulation, cyclic correlation and the tap stream to the first-path engine.
module eu_pcir
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    eu_frame_if.snk   frame,
    eu_csr_if.pcir    csr,
    eu_cir_if.src     cir,
    eu_tap_rd_if.pcir tap_rd,
    eu_relay_if.pcir  relay
);

  localparam int unsigned ROW_W = $clog2(PCIR_BANK_DEPTH);
  localparam int unsigned WORD_W = 64;
  localparam int unsigned TAP_BANKS = 4;
  localparam int unsigned TAP_DEPTH = CIR_TAPS_MAX / TAP_BANKS;
  localparam int unsigned TAP_ROW_W = $clog2(TAP_DEPTH);
  localparam int unsigned TAP_WORD_W = 64;
  localparam int unsigned COUNT_W = $clog2(PCIR_LANES) + 1;
  localparam int unsigned PART_W = TAP_W + TAP_W / 4 - 1;  // tap sum and group carries

  typedef enum logic [1:0] {
    UNIT_IDLE,
    UNIT_ACCUM,
    UNIT_CORR,
    UNIT_HOLD
  } unit_state_e;

  unit_state_e       state_q;

  // FRAME CONFIGURATION
  sym_len_t          sym_samples_q;
  code_len_t         code_len_q;
  delta_log2_t       delta_log2_q;
  logic        [7:0] settle_syms_q;
  code_table_t       code_q;
  fp_cfg_t           fp_cfg_q;

  logic              last_seen;
  logic              detect_take;
  logic              drop;
  logic              acc_done;
  logic              stream_done;
  logic              job_valid_q;
  logic              job_taken_q;
  logic              done_early_q;

  assign detect_take = frame.detect && (state_q == UNIT_IDLE || state_q == UNIT_ACCUM && !last_seen);
  assign drop = state_q == UNIT_ACCUM && !last_seen && !frame.detect &&
      (frame.state == RX_IDLE || frame.state == RX_SEARCH);

  always_ff @(posedge clk) begin
    if (detect_take) begin
      sym_samples_q <= csr.frame_cfg.sym_samples;
      code_len_q    <= csr.frame_cfg.code_len;
      delta_log2_q  <= csr.frame_cfg.delta_log2;
      settle_syms_q <= csr.pcir_cfg.settle_syms;
      code_q        <= csr.code;
    end
    if (state_q == UNIT_ACCUM && frame.dec_valid && frame.dec_last && !last_seen) begin
      fp_cfg_q <= csr.fp_pre_cfg;
    end
  end

  // UNIT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= UNIT_IDLE;
      job_valid_q  <= 1'b0;
      job_taken_q  <= 1'b0;
      done_early_q <= 1'b0;
      csr.cir_done <= 1'b0;
    end else begin
      csr.cir_done <= 1'b0;
      case (state_q)
        UNIT_IDLE: begin
          if (detect_take) begin
            state_q <= UNIT_ACCUM;
          end
        end
        UNIT_ACCUM: begin
          if (drop) begin
            state_q <= UNIT_IDLE;
          end else if (acc_done && !detect_take) begin
            state_q      <= UNIT_CORR;
            job_valid_q  <= 1'b1;
            job_taken_q  <= 1'b0;
            done_early_q <= 1'b0;
          end
        end
        UNIT_CORR: begin
          if (job_valid_q && cir.job_ready) begin
            job_valid_q <= 1'b0;
            job_taken_q <= 1'b1;
          end
          if (job_taken_q && cir.job_done) begin
            done_early_q <= 1'b1;
          end
          if (stream_done) begin
            if (done_early_q || cir.job_done) begin
              state_q      <= UNIT_IDLE;
              csr.cir_done <= 1'b1;
            end else begin
              state_q <= UNIT_HOLD;
            end
          end
        end
        UNIT_HOLD: begin
          if (cir.job_done) begin
            state_q      <= UNIT_IDLE;
            csr.cir_done <= 1'b1;
          end
        end
        default: state_q <= UNIT_IDLE;
      endcase
    end
  end

  assign csr.cir_busy = state_q != UNIT_IDLE;

  // JOB
  assign cir.job_valid = job_valid_q;
  assign cir.job = '{src: CIR_PRE, size: CIR_LEN_W'(sym_samples_q), cfg: fp_cfg_q};

  // ACCUMULATION
  logic     [PCIR_BANKS-1:0]              bank_write_enable;
  logic     [PCIR_BANKS-1:0][  ROW_W-1:0] bank_write_row;
  logic     [PCIR_BANKS-1:0][ WORD_W-1:0] bank_write_data;
  logic     [PCIR_BANKS-1:0]              bank_read_enable;
  logic     [PCIR_BANKS-1:0][  ROW_W-1:0] bank_read_row;
  logic     [PCIR_BANKS-1:0][ WORD_W-1:0] bank_read_data;
  logic     [PCIR_BANKS-1:0]              corr_read_enable;
  logic     [PCIR_BANKS-1:0][  ROW_W-1:0] corr_read_row;
  logic     [PCIR_BANKS-1:0][2*ACC_W-1:0] corr_word;
  sym_len_t                               acc_sym_samples;
  logic     [           7:0]              acc_settle_syms;

  // The detection cycle already carries lanes of frame 0, so it uses the live configuration.
  assign acc_sym_samples = detect_take ? csr.frame_cfg.sym_samples : sym_samples_q;
  assign acc_settle_syms = detect_take ? csr.pcir_cfg.settle_syms : settle_syms_q;

  eu_pcir_acc u_acc (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame            (frame),
      .clear            (detect_take),
      .enable           (state_q == UNIT_ACCUM && !drop),
      .sym_samples      (acc_sym_samples),
      .settle_syms      (acc_settle_syms),
      .last_seen        (last_seen),
      .done             (acc_done),
      .acc_sat          (csr.acc_sat),
      .nonzero_syms     (relay.acc_syms),
      .corr_read_enable (corr_read_enable),
      .corr_read_row    (corr_read_row),
      .corr_word        (corr_word),
      .bank_write_enable(bank_write_enable),
      .bank_write_row   (bank_write_row),
      .bank_write_data  (bank_write_data),
      .bank_read_enable (bank_read_enable),
      .bank_read_row    (bank_read_row),
      .bank_read_data   (bank_read_data)
  );

  for (genvar b = 0; b < PCIR_BANKS; b++) begin : g_acc_bank
    eu_ram_1r1w #(
        .DEPTH(PCIR_BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk         (clk),
        .write_enable(bank_write_enable[b]),
        .write_addr  (bank_write_row[b]),
        .write_data  (bank_write_data[b]),
        .write_mask  ({WORD_W{1'b1}}),
        .read_enable (bank_read_enable[b]),
        .read_addr   (bank_read_row[b]),
        .read_data   (bank_read_data[b])
    );
  end

  // CORRELATION
  logic                                    block_valid;
  logic     [PCIR_LANES-1:0][2*PART_W-1:0] block_taps;
  cir_idx_t                                block_start;
  logic     [   COUNT_W-1:0]               block_count;
  logic                                    block_final;
  logic                                    shadow_empty;

  eu_pcir_corr u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (state_q == UNIT_ACCUM && acc_done && !drop && !detect_take),
      .sym_samples (sym_samples_q),
      .code_len    (code_len_q),
      .delta_log2  (delta_log2_q),
      .code        (code_q),
      .tail_start  (fp_cfg_q.tail_start),
      .tail_log2   (fp_cfg_q.tail_log2),
      .bound       (fp_cfg_q.bound),
      .shadow_empty(shadow_empty),
      .read_enable (corr_read_enable),
      .read_row    (corr_read_row),
      .read_word   (corr_word),
      .block_valid (block_valid),
      .block_taps  (block_taps),
      .block_start (block_start),
      .block_count (block_count),
      .block_final (block_final)
  );

  // A tap can't reach the clamp, so no lane saturates.
  assign csr.tap_sat = 1'b0;

  // TAPS
  logic [TAP_BANKS-1:0]                 tap_ram_enable;
  logic [TAP_BANKS-1:0]                 tap_ram_write_enable;
  logic [TAP_BANKS-1:0][ TAP_ROW_W-1:0] tap_ram_addr;
  logic [TAP_BANKS-1:0][TAP_WORD_W-1:0] tap_ram_write_data;
  logic [TAP_BANKS-1:0][TAP_WORD_W-1:0] tap_ram_read_data;

  eu_pcir_taps u_taps (
      .clk             (clk),
      .rst_n           (rst_n),
      .sym_samples     (sym_samples_q),
      .busy            (state_q != UNIT_IDLE),
      .job_taken       (job_taken_q),
      .hold            (state_q == UNIT_HOLD),
      .block_valid     (block_valid),
      .block_taps      (block_taps),
      .block_start     (block_start),
      .block_count     (block_count),
      .block_final     (block_final),
      .shadow_empty    (shadow_empty),
      .tap_valid       (cir.tap_valid),
      .tap_ready       (cir.tap_ready),
      .tap_idx         (cir.tap_idx),
      .tap             (cir.tap),
      .tap_last        (cir.tap_last),
      .stream_done     (stream_done),
      .rd_valid        (cir.rd_valid),
      .rd_ready        (cir.rd_ready),
      .rd_addr         (cir.rd_addr),
      .rd_data_valid   (cir.rd_data_valid),
      .rd_data         (cir.rd_data),
      .apb_req         (tap_rd.req),
      .apb_addr        (tap_rd.addr),
      .apb_ack         (tap_rd.ack),
      .apb_err         (tap_rd.err),
      .apb_data        (tap_rd.data),
      .ram_enable      (tap_ram_enable),
      .ram_write_enable(tap_ram_write_enable),
      .ram_addr        (tap_ram_addr),
      .ram_write_data  (tap_ram_write_data),
      .ram_read_data   (tap_ram_read_data)
  );

  for (genvar b = 0; b < TAP_BANKS; b++) begin : g_tap_bank
    eu_ram_sp #(
        .DEPTH(TAP_DEPTH),
        .WIDTH(TAP_WORD_W)
    ) u_ram (
        .clk         (clk),
        .enable      (tap_ram_enable[b]),
        .write_enable(tap_ram_write_enable[b]),
        .addr        (tap_ram_addr[b]),
        .write_data  (tap_ram_write_data[b]),
        .read_data   (tap_ram_read_data[b])
    );
  end

endmodule

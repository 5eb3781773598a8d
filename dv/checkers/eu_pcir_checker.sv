// Port, handshake and ownership rules of the preamble CIR.
module eu_pcir_checker
  import eu_pkg::*;
#(
    localparam int unsigned ROW_W = $clog2(PCIR_BANK_DEPTH),
    localparam int unsigned BANK_W = $clog2(PCIR_BANKS),
    localparam int unsigned TAP_BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    // UNIT STATE
    input logic     accumulating,
    input logic     holding,
    input logic     detect_take,
    input sym_len_t sym_samples,

    // ACCUMULATOR BANKS
    input logic      [PCIR_BANKS-1:0]            bank_write_enable,
    input logic      [PCIR_BANKS-1:0][ROW_W-1:0] bank_write_row,
    input logic      [PCIR_BANKS-1:0]            bank_read_enable,
    input logic      [PCIR_BANKS-1:0][ROW_W-1:0] bank_read_row,
    input logic      [PCIR_BANKS-1:0]            pending_valid,
    input logic      [     LANES-1:0]            lane_valid,
    input sym_addr_t [     LANES-1:0]            lane_addr,
    input logic      [PCIR_BANKS-1:0]            flag_set,
    input logic                                  flags_clear,

    // COMMIT STAGE
    input logic     [PCIR_BANKS-1:0]             stage_valid,
    input logic     [PCIR_BANKS-1:0]             stage_sweep,
    input logic     [PCIR_BANKS-1:0][ ROW_W-1:0] stage_row,
    input sym_cnt_t [PCIR_BANKS-1:0]             stage_sym,
    input logic     [PCIR_BANKS-1:0]             stage_written,
    input logic     [PCIR_BANKS-1:0]             stage_eligible,
    input logic     [     LANES-1:0]             mark_valid,
    input logic     [     LANES-1:0][BANK_W-1:0] mark_bank,
    input logic     [PCIR_BANKS-1:0]             mark_pending,
    input logic     [PCIR_BANKS-1:0]             bank_mark,
    input logic     [PCIR_BANKS-1:0][ ROW_W-1:0] bank_mark_row,

    // TAP RAM
    input logic [TAP_BANKS-1:0] tap_ram_enable,
    input logic [TAP_BANKS-1:0] tap_ram_write_enable,
    input logic                 stream_write,
    input logic                 neighbour_read,
    input logic                 apb_read,

    // FIRST-PATH SIDE
    input logic     job_valid,
    input logic     job_ready,
    input fp_job_t  job,
    input logic     job_done,
    input logic     tap_valid,
    input logic     tap_ready,
    input cir_idx_t tap_idx,
    input tap_t     tap,
    input logic     tap_last,
    input logic     rd_valid,
    input logic     rd_ready,
    input logic     rd_data_valid,
    input logic     cir_busy,
    input logic     cir_done,

    // APB READS
    input logic tap_req,
    input logic tap_ack,
    input logic tap_err
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // BANK PORTS
  for (genvar b = 0; b < PCIR_BANKS; b++) begin : g_bank
    logic [2:0] occupants;

    always_comb begin
      occupants = {2'b0, pending_valid[b]};
      for (int l = 0; l < LANES; l++) begin
        if (lane_valid[l] && lane_addr[l][BANK_W-1:0] == BANK_W'(b)) begin
          occupants = occupants + 1'b1;
        end
      end
    end

    a_no_word_clash :
    assert property (!(bank_write_enable[b] && bank_read_enable[b] &&
                       bank_write_row[b] == bank_read_row[b]));
    a_no_lost_request :
    assert property (accumulating |-> occupants <= 3'd2);
    a_flag_only_accumulating :
    assert property (flag_set[b] |-> accumulating);
  end

  logic [PCIR_BANKS-1:0] bank_collided;

  for (genvar b = 0; b < PCIR_BANKS; b++) begin : g_collided
    assign bank_collided[b] = g_bank[b].occupants == 3'd2;
  end

  a_one_collision :
  assert property (accumulating |-> $countones(bank_collided) <= 1);

  a_flags_clear_after_detect :
  assert property (detect_take |=> flags_clear);

  // STORED SAMPLE SYMBOLS
  // Full symbol numbers kept beside the banks. A stored sample may be committed exactly when it
  // belongs to the symbol before the one now at the word, however many skips passed over it.
  sym_cnt_t stored_sym[PCIR_BANKS][PCIR_BANK_DEPTH];

  always_ff @(posedge clk) begin
    for (int b = 0; b < PCIR_BANKS; b++) begin
      if (stage_valid[b] && !stage_sweep[b]) begin
        stored_sym[b][stage_row[b]] <= stage_sym[b];
      end
    end
  end

  for (genvar b = 0; b < PCIR_BANKS; b++) begin : g_commit
    a_eligible_is_previous_symbol :
    assert property (stage_valid[b] && stage_written[b] |->
                     stage_eligible[b] == (stored_sym[b][stage_row[b]] == stage_sym[b] - 1'b1));
  end

  for (genvar b = 0; b < PCIR_BANKS; b++) begin : g_mark
    logic [2:0] marks;

    always_comb begin
      marks = {2'b0, mark_pending[b]};
      for (int l = 0; l < LANES; l++) begin
        if (mark_valid[l] && mark_bank[l] == BANK_W'(b)) begin
          marks = marks + 1'b1;
        end
      end
    end

    a_mark_apart_from_write :
    assert property (bank_mark[b] |-> !(flag_set[b] && bank_write_row[b] == bank_mark_row[b]));
    a_no_lost_mark :
    assert property (marks <= 3'd2);
  end

  // TAP RAM
  a_one_tap_ram_user :
  assert property ($onehot0({stream_write, neighbour_read, apb_read}));
  a_one_tap_ram_access :
  assert property ($onehot0(tap_ram_enable));
  a_tap_write_enabled :
  assert property ((tap_ram_write_enable & ~tap_ram_enable) == '0);
  a_apb_read_idle :
  assert property (apb_read |-> !cir_busy);

  // JOB HANDSHAKE
  logic job_taken;
  logic stream_complete;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_taken       <= 1'b0;
      stream_complete <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        job_taken       <= 1'b1;
        stream_complete <= 1'b0;
      end
      if (tap_valid && tap_ready && tap_last) begin
        stream_complete <= 1'b1;
      end
      if (job_done && stream_complete) begin
        job_taken       <= 1'b0;
        stream_complete <= 1'b0;
      end
    end
  end

  a_job_held :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job));
  a_job_source :
  assert property (job_valid |-> job.src == CIR_PRE && job.size == CIR_LEN_W'(sym_samples));
  a_tap_after_job :
  assert property (tap_valid |-> job_taken);
  a_tap_held :
  assert property (tap_valid && !tap_ready |=> tap_valid && $stable(
      tap_idx
  ) && $stable(
      tap
  ) && $stable(
      tap_last
  ));
  a_done_after_stream :
  assert property (job_done |-> stream_complete || (tap_valid && tap_ready && tap_last));
  a_cir_done_follows :
  assert property (job_done && stream_complete |=> cir_done);
  a_cir_done_pulse :
  assert property (cir_done |=> !cir_done);

  // EVERY TAP ONCE
  logic [CIR_TAPS_MAX-1:0] seen;
  logic [CIR_LEN_W-1:0] seen_count;

  always_ff @(posedge clk) begin
    if (!rst_n || (job_valid && job_ready)) begin
      seen       <= '0;
      seen_count <= '0;
    end else if (tap_valid && tap_ready) begin
      seen[tap_idx] <= 1'b1;
      seen_count    <= seen_count + 1'b1;
    end
  end

  a_tap_in_range :
  assert property (tap_valid |-> CIR_LEN_W'(tap_idx) < CIR_LEN_W'(sym_samples));
  a_tap_once :
  assert property (tap_valid && tap_ready |-> !seen[tap_idx]);
  a_last_is_nth :
  assert property (tap_valid && tap_ready |->
                   tap_last == (seen_count + 1'b1 == CIR_LEN_W'(sym_samples)));

  // NEIGHBOURHOOD READS
  a_read_answered :
  assert property (rd_valid && rd_ready |=> rd_data_valid);
  a_read_asked :
  assert property (rd_data_valid |-> $past(rd_valid && rd_ready));
  a_read_only_held :
  assert property (rd_ready |-> holding);

  // APB READS
  a_ack_asked :
  assert property (tap_ack |-> $past(tap_req));
  a_ack_pulse :
  assert property (tap_ack |=> !tap_ack);
  a_busy_refused :
  assert property (tap_ack |-> tap_err == $past(cir_busy));

endmodule

bind eu_pcir eu_pcir_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .accumulating(state_q == UNIT_ACCUM),
    .holding(state_q == UNIT_HOLD),
    .detect_take(detect_take),
    .sym_samples(sym_samples_q),
    .bank_write_enable(bank_write_enable),
    .bank_write_row(bank_write_row),
    .bank_read_enable(bank_read_enable),
    .bank_read_row(bank_read_row),
    .pending_valid(u_acc.pending_q.valid ? PCIR_BANKS'(1) << u_acc.pending_bank_q : '0),
    .lane_valid({
      u_acc.delay_q[11][3].valid,
      u_acc.delay_q[11][2].valid,
      u_acc.delay_q[11][1].valid,
      u_acc.delay_q[11][0].valid
    }),
    .lane_addr({
      u_acc.delay_q[11][3].addr,
      u_acc.delay_q[11][2].addr,
      u_acc.delay_q[11][1].addr,
      u_acc.delay_q[11][0].addr
    }),
    .flag_set(u_acc.set_flag4_q),
    .flags_clear(u_acc.written_q == '0 && u_acc.stale_q == '0),
    .stage_valid({
      u_acc.stage3_q[7].valid,
      u_acc.stage3_q[6].valid,
      u_acc.stage3_q[5].valid,
      u_acc.stage3_q[4].valid,
      u_acc.stage3_q[3].valid,
      u_acc.stage3_q[2].valid,
      u_acc.stage3_q[1].valid,
      u_acc.stage3_q[0].valid
    }),
    .stage_sweep({
      u_acc.stage3_q[7].sweep,
      u_acc.stage3_q[6].sweep,
      u_acc.stage3_q[5].sweep,
      u_acc.stage3_q[4].sweep,
      u_acc.stage3_q[3].sweep,
      u_acc.stage3_q[2].sweep,
      u_acc.stage3_q[1].sweep,
      u_acc.stage3_q[0].sweep
    }),
    .stage_row({
      u_acc.stage3_q[7].row,
      u_acc.stage3_q[6].row,
      u_acc.stage3_q[5].row,
      u_acc.stage3_q[4].row,
      u_acc.stage3_q[3].row,
      u_acc.stage3_q[2].row,
      u_acc.stage3_q[1].row,
      u_acc.stage3_q[0].row
    }),
    .stage_sym({
      u_acc.stage3_q[7].sym,
      u_acc.stage3_q[6].sym,
      u_acc.stage3_q[5].sym,
      u_acc.stage3_q[4].sym,
      u_acc.stage3_q[3].sym,
      u_acc.stage3_q[2].sym,
      u_acc.stage3_q[1].sym,
      u_acc.stage3_q[0].sym
    }),
    .stage_written(u_acc.written3_q),
    .stage_eligible(u_acc.eligible),
    .mark_valid(u_acc.mark_valid),
    .mark_bank(u_acc.mark_bank),
    .mark_pending(u_acc.mark_pending_q),
    .bank_mark(u_acc.bank_mark),
    .bank_mark_row(u_acc.bank_mark_row),
    .tap_ram_enable(tap_ram_enable),
    .tap_ram_write_enable(tap_ram_write_enable),
    .stream_write(u_taps.take),
    .neighbour_read(u_taps.rd_take),
    .apb_read(u_taps.apb_take && !u_taps.busy),
    .job_valid(cir.job_valid),
    .job_ready(cir.job_ready),
    .job(cir.job),
    .job_done(cir.job_done),
    .tap_valid(cir.tap_valid),
    .tap_ready(cir.tap_ready),
    .tap_idx(cir.tap_idx),
    .tap(cir.tap),
    .tap_last(cir.tap_last),
    .rd_valid(cir.rd_valid),
    .rd_ready(cir.rd_ready),
    .rd_data_valid(cir.rd_data_valid),
    .cir_busy(csr.cir_busy),
    .cir_done(csr.cir_done),
    .tap_req(tap_rd.req),
    .tap_ack(tap_rd.ack),
    .tap_err(tap_rd.err)
);

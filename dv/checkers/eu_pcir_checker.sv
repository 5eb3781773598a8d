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
    input logic      [     LANES-1:0]            lane_mark,
    input sym_addr_t [     LANES-1:0]            lane_addr,

    // COMMIT STAGE
    input logic                                 last_seen,
    input sym_cnt_t                             last_sym,
    input logic     [PCIR_BANKS-1:0]            stage_valid,
    input logic     [PCIR_BANKS-1:0]            stage_sweep,
    input logic     [PCIR_BANKS-1:0]            stage_mark,
    input logic     [PCIR_BANKS-1:0]            stage_fresh,
    input logic     [PCIR_BANKS-1:0][ROW_W-1:0] stage_row,
    input sym_cnt_t [PCIR_BANKS-1:0]            stage_sym,
    input logic     [PCIR_BANKS-1:0]            stage_eligible,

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

  // RESET EDGE
  logic was_reset;  // the last edge was in reset, so a past value is the state before it

  always_ff @(posedge clk) was_reset <= !rst_n;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // BANK PORTS
  // A lane takes the bank of its address and a mark the bank of the address before it.
  for (genvar b = 0; b < PCIR_BANKS; b++) begin : g_bank
    logic [2:0] occupants;

    always_comb begin
      occupants = {2'b0, pending_valid[b]};
      for (int l = 0; l < LANES; l++) begin
        sym_addr_t passed;
        passed = (lane_addr[l] == '0) ? SYM_ADDR_W'(sym_samples - 1'b1) : lane_addr[l] - 1'b1;
        if (lane_valid[l] && lane_addr[l][BANK_W-1:0] == BANK_W'(b)) begin
          occupants = occupants + 1'b1;
        end
        if (lane_mark[l] && passed[BANK_W-1:0] == BANK_W'(b)) begin
          occupants = occupants + 1'b1;
        end
      end
    end

    a_no_word_clash :
    assert property (!(bank_write_enable[b] && bank_read_enable[b] &&
                       bank_write_row[b] == bank_read_row[b]));
    a_no_lost_request :
    assert property (accumulating |-> occupants <= 3'd2);
    a_write_only_accumulating :
    assert property (bank_write_enable[b] |-> accumulating);
  end

  logic [PCIR_BANKS-1:0] bank_collided;

  for (genvar b = 0; b < PCIR_BANKS; b++) begin : g_collided
    assign bank_collided[b] = g_bank[b].occupants == 3'd2;
  end

  a_two_collisions :
  assert property (accumulating |-> $countones(bank_collided) <= 2);

  // STORED SAMPLES
  // Every word reached since the detection, and the full symbol number of its stored sample
  // while no applied mark has passed over it. A mark of a symbol above the last is dropped.
  logic     touched     [PCIR_BANKS][PCIR_BANK_DEPTH];
  logic     stored_valid[PCIR_BANKS][PCIR_BANK_DEPTH];
  sym_cnt_t stored_sym  [PCIR_BANKS][PCIR_BANK_DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n || detect_take) begin
      for (int b = 0; b < PCIR_BANKS; b++) begin
        for (int r = 0; r < PCIR_BANK_DEPTH; r++) begin
          touched[b][r]      <= 1'b0;
          stored_valid[b][r] <= 1'b0;
        end
      end
    end else begin
      for (int b = 0; b < PCIR_BANKS; b++) begin
        if (stage_valid[b] && !stage_sweep[b]) begin
          touched[b][stage_row[b]] <= 1'b1;
          if (!stage_mark[b]) begin
            stored_valid[b][stage_row[b]] <= 1'b1;
            stored_sym[b][stage_row[b]]   <= stage_sym[b];
          end else if (!(last_seen && stage_sym[b] > last_sym)) begin
            stored_valid[b][stage_row[b]] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar b = 0; b < PCIR_BANKS; b++) begin : g_commit
    a_fresh_is_unreached :
    assert property (stage_valid[b] |-> stage_fresh[b] == !touched[b][stage_row[b]]);
    a_eligible_is_previous_symbol :
    assert property (stage_valid[b] && !stage_mark[b] |->
                     stage_eligible[b] == (stored_valid[b][stage_row[b]] &&
                                           stored_sym[b][stage_row[b]] == stage_sym[b] - 1'b1));
    a_mark_never_commits :
    assert property (stage_valid[b] && stage_mark[b] |-> !stage_eligible[b]);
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
  assert property (disable iff (!rst_n || was_reset) rd_data_valid |-> $past(rd_valid && rd_ready));
  a_read_only_held :
  assert property (rd_ready |-> holding);

  // APB READS
  a_ack_asked :
  assert property (disable iff (!rst_n || was_reset) tap_ack |-> $past(tap_req));
  a_ack_pulse :
  assert property (tap_ack |=> !tap_ack);
  a_busy_refused :
  assert property (disable iff (!rst_n || was_reset) tap_ack |-> tap_err == $past(cir_busy));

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
    .pending_valid((u_acc.pending_q[0].valid ? PCIR_BANKS'(1) << u_acc.pending_bank_q[0] : '0) |
                   (u_acc.pending_q[1].valid ? PCIR_BANKS'(1) << u_acc.pending_bank_q[1] : '0)),
    .lane_valid({
      u_acc.delayed[3].valid, u_acc.delayed[2].valid, u_acc.delayed[1].valid, u_acc.delayed[0].valid
    }),
    .lane_mark({
      u_acc.delayed[3].mark, u_acc.delayed[2].mark, u_acc.delayed[1].mark, u_acc.delayed[0].mark
    }),
    .lane_addr({
      u_acc.delayed[3].addr, u_acc.delayed[2].addr, u_acc.delayed[1].addr, u_acc.delayed[0].addr
    }),
    .last_seen(u_acc.last_seen),
    .last_sym(u_acc.last_sym_q),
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
    .stage_mark({
      u_acc.stage3_q[7].mark,
      u_acc.stage3_q[6].mark,
      u_acc.stage3_q[5].mark,
      u_acc.stage3_q[4].mark,
      u_acc.stage3_q[3].mark,
      u_acc.stage3_q[2].mark,
      u_acc.stage3_q[1].mark,
      u_acc.stage3_q[0].mark
    }),
    .stage_fresh({
      u_acc.stage3_q[7].fresh,
      u_acc.stage3_q[6].fresh,
      u_acc.stage3_q[5].fresh,
      u_acc.stage3_q[4].fresh,
      u_acc.stage3_q[3].fresh,
      u_acc.stage3_q[2].fresh,
      u_acc.stage3_q[1].fresh,
      u_acc.stage3_q[0].fresh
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
    .stage_eligible(u_acc.eligible),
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

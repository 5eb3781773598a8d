// Record path of the round controller.
module eu_round_record
  import eu_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          eu_csr_if.round  csr,
          eu_fp_res_if.snk fp,
          eu_range_if.user rng,

    // RESULT FIFO
    output logic    fifo_push,
    output record_t fifo_record,
    input  logic    fifo_overflow,

    // ROUND
    input  round_cfg_t                       cfg,
    input  round_num_t                       round_id,
    input  logic       [ROUND_SLOTS_MAX-1:0] missed,
    input  ts_t                              poll_time,
    input  ts_t                              send_time,
    input  logic                             send_ok,
    input  logic                             table_clear,
    input  logic                             collect_start,
    input  slot_t                            collect_slot,
    input  logic                             collect_stop,
    input  logic                             records_go,
    input  logic                             records_abort,
    output logic                             busy,

    // REMOTE VALUES
    input  logic                             commit,
    input  slot_t                            commit_slot,
    input  round_num_t                       commit_round,
    input  logic                             commit_r_valid,
    input  logic                             commit_d_valid,
    input  ts_t                              staged_r,
    input  ts_t                              staged_d,
    output logic       [ROUND_SLOTS_MAX-1:0] remote_valid,

    // EVENTS
    output logic record_pushed,
    output logic record_dropped
);

  localparam int unsigned POWER_SHIFT = POWER_W - APB_DATA_W;  // top 32 bits of a power

  typedef struct packed {
    logic           rx_ok;
    ts_t            rx_time;
    logic           offset_ok;
    clock_offset_t  offset;
    logic           pre_seen;    // the preamble result arrived
    logic           pre_ok;      // and found a first path
    fp_idx_t        pre_idx;
    apb_data_t      pre_power;
    apb_data_t      pre_noise;
    logic           sts_ok;
    fp_idx_t        sts_idx;
    logic           verdict_ok;
    relay_verdict_t verdict;
  } figures_t;

  typedef struct packed {
    logic       r_ok;
    logic       d_ok;
    round_num_t round;
    ts_t        r;
    ts_t        d;
  } remote_t;

  // SLOT FIGURES
  figures_t [ROUND_SLOTS_MAX-1:0] slot_figures;
  logic                           collecting;
  slot_t                          target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collecting <= 1'b0;
      target     <= '0;
    end else if (collect_start) begin
      collecting <= 1'b1;
      target     <= collect_slot;
    end else if (collect_stop || table_clear) begin
      collecting <= 1'b0;
    end
  end

  // Valid flags are reset and cleared at START, data words only ever leave
  // masked by their flag.
  always_ff @(posedge clk) begin
    if (!rst_n || table_clear) begin
      for (int unsigned s = 0; s < ROUND_SLOTS_MAX; s++) begin
        slot_figures[s].rx_ok      <= 1'b0;
        slot_figures[s].offset_ok  <= 1'b0;
        slot_figures[s].pre_seen   <= 1'b0;
        slot_figures[s].pre_ok     <= 1'b0;
        slot_figures[s].sts_ok     <= 1'b0;
        slot_figures[s].verdict_ok <= 1'b0;
      end
    end else if (collecting) begin
      if (csr.rx_ts_valid) begin
        slot_figures[target].rx_ok   <= 1'b1;
        slot_figures[target].rx_time <= csr.rx_ts;
      end
      if (csr.clock_offset_valid) begin
        slot_figures[target].offset_ok <= 1'b1;
        slot_figures[target].offset    <= clock_offset_t'(csr.clock_offset);
      end
      if (fp.valid && fp.result.src == CIR_PRE) begin
        slot_figures[target].pre_seen  <= 1'b1;
        slot_figures[target].pre_ok    <= fp.result.found;
        slot_figures[target].pre_idx   <= fp.result.first_path;
        slot_figures[target].pre_power <= fp.result.fp_power[POWER_W-1:POWER_SHIFT];
        slot_figures[target].pre_noise <= fp.result.noise[POWER_W-1:POWER_SHIFT];
      end
      if (fp.valid && fp.result.src == CIR_STS) begin
        slot_figures[target].sts_ok  <= fp.result.found;
        slot_figures[target].sts_idx <= fp.result.first_path;
      end
      if (csr.relay_done) begin
        slot_figures[target].verdict_ok <= 1'b1;
        slot_figures[target].verdict    <= relay_verdict_t'(csr.relay_verdict);
      end
    end
  end

  // RECORD SEQUENCE
  typedef enum logic [2:0] {
    R_IDLE,
    R_PREP,
    R_REQUEST,
    R_RESPONSE,
    R_PUSH
  } record_state_e;

  record_state_e                       record_state;
  logic          [ROUND_SLOTS_MAX-1:0] todo;  // round records still to push
  logic          [ROUND_SLOTS_MAX-1:0] pending;  // ranging records asked for by a late commit
  logic          [ROUND_SLOTS_MAX-1:0] pushed;  // round records pushed since START
  logic          [ROUND_SLOTS_MAX-1:0] has_local;
  logic          [ROUND_SLOTS_MAX-1:0] pick_from;
  slot_t                               pick;
  slot_t                               current;
  logic                                ranging;  // the current record is a ranging record
  logic                                dropping;  // abort seen, the record in hand is not pushed

  remote_t       [ROUND_SLOTS_MAX-1:0] remote;
  figures_t                            figures;
  remote_t                             rem;

  assign figures = slot_figures[current];
  assign rem = remote[current];

  always_comb begin
    for (int unsigned s = 0; s < ROUND_SLOTS_MAX; s++) begin
      has_local[s] = cfg.responder ? send_ok : slot_figures[s].rx_ok;
    end
  end

  // Round records first, in slot order
  assign pick_from = (todo != '0) ? todo : pending;

  always_comb begin
    pick = '0;
    for (int s = ROUND_SLOTS_MAX - 1; s >= 0; s--) begin
      if (pick_from[s]) pick = slot_t'(s);
    end
  end

  // INTERVALS
  // Initiator: Ra = RX(Response) - TX(Poll), Da = TX(Final) - RX(Response).
  // Responder: Rb = RX(Final) - TX(Response), Db = TX(Response) - RX(Poll).
  ts_t  local_r;
  ts_t  local_d;
  logic remote_match;
  logic local_r_ok;
  logic local_d_ok;
  logic want_ds;
  logic want_ss;

  assign remote_match = (rem.r_ok || rem.d_ok) && rem.round == round_id;
  assign local_r_ok = cfg.responder ? send_ok && figures.rx_ok : figures.rx_ok;
  assign local_d_ok = cfg.responder ? send_ok : send_ok && figures.rx_ok;
  assign want_ds = local_r_ok && local_d_ok && remote_match && rem.r_ok && rem.d_ok;
  assign want_ss = local_r_ok && remote_match && rem.d_ok;

  // The remote values are copied as well, so a commit during the request
  // cannot change what the engine is given.
  ts_t           remote_r;
  ts_t           remote_d;
  clock_offset_t offset;

  always_ff @(posedge clk) begin
    if (record_state == R_PREP) begin
      local_r  <= figures.rx_time - (cfg.responder ? send_time : poll_time);
      local_d  <= send_time - (cfg.responder ? poll_time : figures.rx_time);
      remote_r <= rem.r;
      remote_d <= rem.d;
      offset   <= figures.offset_ok ? figures.offset : clock_offset_t'(0);
    end
  end

  // LATE COMMITS
  // A commit for the slot in hand from R_PREP on comes after the copy, so its
  // set must outlive the push and, once the round record is formed, ask for a
  // ranging record of its own.
  logic renew;
  logic renewed;  // the set in hand was replaced after the copy
  logic rearmed;  // and that commit asks for a ranging record
  logic commit_ranging;

  assign renew = commit && record_state != R_IDLE && commit_slot == current;
  assign commit_ranging = commit && has_local[commit_slot] && commit_round == round_id &&
      (commit_r_valid || commit_d_valid) &&
      (pushed[commit_slot] || (renew && !ranging && !dropping));

  always_ff @(posedge clk) begin
    if (!rst_n || record_state == R_IDLE) begin
      renewed <= 1'b0;
      rearmed <= 1'b0;
    end else if (renew) begin
      renewed <= 1'b1;
      rearmed <= rearmed || commit_ranging;
    end
  end

  // SEQUENCE
  logic ask_ds;
  logic ask_ss;
  logic used_remote;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_state <= R_IDLE;
      todo         <= '0;
      pending      <= '0;
      pushed       <= '0;
      current      <= '0;
      ranging      <= 1'b0;
      dropping     <= 1'b0;
      ask_ds       <= 1'b0;
      ask_ss       <= 1'b0;
      used_remote  <= 1'b0;
    end else begin
      case (record_state)
        R_IDLE: begin
          if (pick_from != '0 && !records_abort) begin
            current <= pick;
            ranging <= todo == '0;
            dropping <= 1'b0;
            record_state <= R_PREP;
          end
        end
        R_PREP: begin
          ask_ds       <= want_ds;
          ask_ss       <= want_ss;
          used_remote  <= remote_match;
          record_state <= (want_ds || want_ss) ? R_REQUEST : R_PUSH;
        end
        R_REQUEST: if (rng.req_ready) record_state <= R_RESPONSE;
        R_RESPONSE: if (rng.resp_valid) record_state <= R_PUSH;
        R_PUSH: begin
          record_state <= R_IDLE;
          if (ranging) begin
            if (!rearmed) pending[current] <= 1'b0;
          end else begin
            todo[current]   <= 1'b0;
            pushed[current] <= !dropping;
          end
        end
        default: record_state <= R_IDLE;
      endcase

      if (records_go) begin
        todo <= cfg.responder ? ROUND_SLOTS_MAX'(1) << cfg.own_slot :
            ROUND_SLOTS_MAX'((9'd1 << (cfg.slots + 4'd1)) - 9'd1);
      end

      // A late commit for a slot of the finished round asks for a ranging
      // record.
      if (commit_ranging) pending[commit_slot] <= 1'b1;

      if (records_abort) begin
        todo     <= '0;
        pending  <= '0;
        pushed   <= '0;
        dropping <= record_state != R_IDLE;
      end

      if (table_clear) begin
        pushed  <= '0;
        pending <= '0;
      end
    end
  end

  assign busy             = record_state != R_IDLE || todo != '0 || pending != '0;

  // RANGING REQUEST
  // Both DS-TWR and single-sided use the local round and reply in ra and da;
  // the formula is symmetric in the two ends.
  assign rng.req_valid    = record_state == R_REQUEST;
  assign rng.req_ds       = ask_ds;
  assign rng.req_ss       = ask_ss;
  assign rng.ra           = local_r;
  assign rng.da           = local_d;
  assign rng.rb           = remote_r;
  assign rng.db           = remote_d;
  assign rng.r            = local_r;
  assign rng.d            = remote_d;
  assign rng.clock_offset = offset;
  assign rng.resp_ready   = record_state == R_RESPONSE;

  logic ds_valid;
  logic ds_zero;
  logic ds_overflow;
  tof_t ds_tof;
  logic ss_valid;
  logic ss_overflow;
  tof_t ss_tof;

  always_ff @(posedge clk) begin
    if (record_state == R_PREP) begin
      ds_valid    <= 1'b0;
      ds_zero     <= 1'b0;
      ds_overflow <= 1'b0;
      ds_tof      <= '0;
      ss_valid    <= 1'b0;
      ss_overflow <= 1'b0;
      ss_tof      <= '0;
    end else if (record_state == R_RESPONSE && rng.resp_valid) begin
      ds_valid    <= ask_ds && rng.ds_valid;
      ds_zero     <= ask_ds && rng.ds_zero;
      ds_overflow <= ask_ds && rng.ds_overflow;
      ds_tof      <= (ask_ds && rng.ds_valid) ? rng.ds_tof : '0;
      ss_valid    <= ask_ss && rng.ss_valid;
      ss_overflow <= ask_ss && rng.ss_overflow;
      ss_tof      <= (ask_ss && rng.ss_valid) ? rng.ss_tof : '0;
    end
  end

  // RECORD
  apb_data_t header;

  always_comb begin
    header = '0;
    header[HDR_SLOT_LSB+:ROUND_SLOT_W] = current;
    header[HDR_RESPONDER] = cfg.responder;
    header[HDR_RANGING] = ranging;
    header[HDR_MISSED] = missed[current];
    header[HDR_ROUND_LSB+:ROUND_NUM_W] = round_id;
    header[HDR_DS_VALID] = ds_valid;
    header[HDR_SS_VALID] = ss_valid;
    header[HDR_OFFSET_VALID] = figures.offset_ok;
    header[HDR_PRE_FP_VALID] = figures.pre_ok;
    header[HDR_STS_FP_VALID] = figures.sts_ok;
    header[HDR_VERDICT_VALID] = figures.verdict_ok;
    header[HDR_TS_UNRELIABLE] = figures.verdict_ok && figures.verdict.aliased;
    header[HDR_TOF_OVERFLOW] = ds_overflow || ss_overflow;
    header[HDR_DS_ZERO] = ds_zero;
    header[HDR_LENGTH_LSB+:4] = 4'(RECORD_LENGTH);
  end

  always_comb begin
    fifo_record = '0;
    fifo_record[0] = header;
    fifo_record[1] = apb_data_t'(ds_tof);
    fifo_record[2] = apb_data_t'(ss_tof);
    fifo_record[3] = figures.offset_ok ? apb_data_t'(figures.offset) : '0;
    fifo_record[4] = {
      figures.sts_ok ? figures.sts_idx : fp_idx_t'(0),
      figures.pre_ok ? figures.pre_idx : fp_idx_t'(0)
    };
    fifo_record[5] = figures.pre_seen ? figures.pre_power : '0;
    fifo_record[6] = figures.pre_seen ? figures.pre_noise : '0;
    fifo_record[7] = figures.verdict_ok ? APB_DATA_W'(figures.verdict) : '0;
  end

  assign fifo_push = record_state == R_PUSH && !dropping;

  // The FIFO reports a dropped record in the cycle after the push.
  logic push_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= fifo_push;
    end
  end

  assign record_pushed  = push_q && !fifo_overflow;
  assign record_dropped = push_q && fifo_overflow;

  // REMOTE SETS
  // A push invalidates the set it matched unless a commit replaced it after
  // the copy, and a commit in the push cycle writes its new set after that.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < ROUND_SLOTS_MAX; s++) begin
        remote[s].r_ok  <= 1'b0;
        remote[s].d_ok  <= 1'b0;
        remote[s].round <= '0;
      end
    end else begin
      if (fifo_push && used_remote && !renewed) begin
        remote[current].r_ok <= 1'b0;
        remote[current].d_ok <= 1'b0;
      end
      if (commit) begin
        remote[commit_slot].r_ok  <= commit_r_valid;
        remote[commit_slot].d_ok  <= commit_d_valid;
        remote[commit_slot].round <= commit_round;
        remote[commit_slot].r     <= staged_r;
        remote[commit_slot].d     <= staged_d;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < ROUND_SLOTS_MAX; s++) begin
      remote_valid[s] = remote[s].r_ok || remote[s].d_ok;
    end
  end

  // UNUSED
  logic unused_figures;

  assign unused_figures = ^{fp.result.peak_idx, fp.result.peak_power,
      fp.result.fp_power[POWER_SHIFT-1:0], fp.result.noise[POWER_SHIFT-1:0], csr.sts_cfg,
      csr.abort, csr.rx_state, csr.rx_evt, csr.cir_busy, csr.sts_busy, csr.relay_busy,
      csr.counter, csr.tx_ts_valid, csr.tx_ts, csr.tx_evt, csr.tx_busy, csr.pll_locked};

endmodule

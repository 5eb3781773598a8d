// Round controller and its two register ranges.
module eu_round
  import eu_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eu_reg_bus_if.unit bus,
          eu_reg_bus_if.unit fifo_bus,
          eu_round_if.round  round,
          eu_csr_if.round    csr,
          eu_fp_res_if.snk   fp,
          eu_range_if.user   rng,
          eu_fifo_if.user    fifo
);

  typedef logic [REG_RANGE_W-1:0] offset_t;

  localparam offset_t OFS_CFG = REG_ROUND_CFG[REG_RANGE_W-1:0];
  localparam offset_t OFS_CMD = REG_ROUND_CMD[REG_RANGE_W-1:0];
  localparam offset_t OFS_STATUS = REG_ROUND_STATUS[REG_RANGE_W-1:0];
  localparam offset_t OFS_NUM = REG_ROUND_NUM[REG_RANGE_W-1:0];
  localparam offset_t OFS_TIME_LO = REG_ROUND_TIME_LO[REG_RANGE_W-1:0];
  localparam offset_t OFS_TIME_HI = REG_ROUND_TIME_HI[REG_RANGE_W-1:0];
  localparam offset_t OFS_RESP_OFFSET = REG_RESP_OFFSET[REG_RANGE_W-1:0];
  localparam offset_t OFS_SLOT_SPACING = REG_SLOT_SPACING[REG_RANGE_W-1:0];
  localparam offset_t OFS_FINAL_OFFSET = REG_FINAL_OFFSET[REG_RANGE_W-1:0];
  localparam offset_t OFS_RX_LEAD = REG_RX_LEAD[REG_RANGE_W-1:0];
  localparam offset_t OFS_R_LO = REG_REMOTE_R_LO[REG_RANGE_W-1:0];
  localparam offset_t OFS_R_HI = REG_REMOTE_R_HI[REG_RANGE_W-1:0];
  localparam offset_t OFS_D_LO = REG_REMOTE_D_LO[REG_RANGE_W-1:0];
  localparam offset_t OFS_D_HI = REG_REMOTE_D_HI[REG_RANGE_W-1:0];
  localparam offset_t OFS_COMMIT = REG_REMOTE_COMMIT[REG_RANGE_W-1:0];
  localparam offset_t OFS_REMOTE_STATUS = REG_REMOTE_STATUS[REG_RANGE_W-1:0];
  localparam offset_t OFS_FIFO_DATA = REG_FIFO_DATA[REG_RANGE_W-1:0];
  localparam offset_t OFS_FIFO_LEVEL = REG_FIFO_LEVEL[REG_RANGE_W-1:0];

  localparam int unsigned TS_HI_W = TS_W - APB_DATA_W;

  typedef enum logic [2:0] {
    ACC_NONE,
    ACC_RW,  // read and write, locked in a round
    ACC_RW_OPEN,  // read and write, never locked
    ACC_RO,
    ACC_WO
  } access_e;

  // DECODE
  access_e   access;
  apb_data_t byte_mask;
  apb_data_t write_bits;
  logic      locked;
  logic      write;
  logic      active;

  always_comb begin
    case (bus.offset)
      OFS_CFG, OFS_NUM, OFS_TIME_LO, OFS_TIME_HI, OFS_RESP_OFFSET, OFS_SLOT_SPACING,
          OFS_FINAL_OFFSET, OFS_RX_LEAD:
      access = ACC_RW;
      OFS_R_LO, OFS_R_HI, OFS_D_LO, OFS_D_HI: access = ACC_RW_OPEN;
      OFS_STATUS, OFS_REMOTE_STATUS: access = ACC_RO;
      OFS_CMD, OFS_COMMIT: access = ACC_WO;
      default: access = ACC_NONE;
    endcase
  end

  always_comb begin
    for (int unsigned b = 0; b < APB_STRB_W; b++) byte_mask[8*b+:8] = {8{bus.strb[b]}};
  end

  assign write_bits = bus.wdata & byte_mask;
  assign locked = active || (bus.offset == OFS_CFG && bus.locked);
  assign bus.ready = bus.sel;
  assign bus.err = bus.sel && (access == ACC_NONE || (bus.write && access == ACC_RO) ||
      (bus.write && access == ACC_RW && locked));
  assign write = bus.sel && bus.write && !bus.err;

  // REGISTERS
  round_cfg_t        cfg;
  round_num_t        round_num;
  ts_t               round_time;
  logic       [31:0] resp_offset;
  logic       [31:0] slot_spacing;
  logic       [31:0] final_offset;
  logic       [31:0] rx_lead;
  ts_t               staged_r;
  ts_t               staged_d;
  apb_data_t         cfg_word;
  logic              round_done;

  function automatic ts_t merge_lo(ts_t value, apb_data_t bits, apb_data_t mask);
    return {value[TS_W-1:APB_DATA_W], (value[APB_DATA_W-1:0] & ~mask) | bits};
  endfunction

  function automatic ts_t merge_hi(ts_t value, logic [TS_HI_W-1:0] bits, logic [TS_HI_W-1:0] mask);
    return {(value[TS_W-1:APB_DATA_W] & ~mask) | bits, value[APB_DATA_W-1:0]};
  endfunction

  always_comb begin
    cfg_word = '0;
    cfg_word[ROUND_CFG_SLOTS_LSB+:ROUND_SLOT_W] = cfg.slots;
    cfg_word[ROUND_CFG_RESPONDER_LSB] = cfg.responder;
    cfg_word[ROUND_CFG_OWN_SLOT_LSB+:ROUND_SLOT_W] = cfg.own_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg          <= '0;
      round_num    <= '0;
      round_time   <= '0;
      resp_offset  <= '0;
      slot_spacing <= '0;
      final_offset <= '0;
      rx_lead      <= '0;
      staged_r     <= '0;
      staged_d     <= '0;
    end else begin
      if (write) begin
        case (bus.offset)
          OFS_CFG: begin
            if (bus.strb[0]) begin
              cfg.slots     <= write_bits[ROUND_CFG_SLOTS_LSB+:ROUND_SLOT_W];
              cfg.responder <= write_bits[ROUND_CFG_RESPONDER_LSB];
            end
            if (bus.strb[1]) cfg.own_slot <= write_bits[ROUND_CFG_OWN_SLOT_LSB+:ROUND_SLOT_W];
          end
          OFS_NUM: if (bus.strb[0]) round_num <= write_bits[ROUND_NUM_W-1:0];
          OFS_TIME_LO: round_time <= merge_lo(round_time, write_bits, byte_mask);
          OFS_TIME_HI:
          round_time <= merge_hi(round_time, write_bits[TS_HI_W-1:0], byte_mask[TS_HI_W-1:0]);
          OFS_RESP_OFFSET: resp_offset <= (resp_offset & ~byte_mask) | write_bits;
          OFS_SLOT_SPACING: slot_spacing <= (slot_spacing & ~byte_mask) | write_bits;
          OFS_FINAL_OFFSET: final_offset <= (final_offset & ~byte_mask) | write_bits;
          OFS_RX_LEAD: rx_lead <= (rx_lead & ~byte_mask) | write_bits;
          OFS_R_LO: staged_r <= merge_lo(staged_r, write_bits, byte_mask);
          OFS_R_HI: staged_r <= merge_hi(staged_r, write_bits[TS_HI_W-1:0], byte_mask[TS_HI_W-1:0]);
          OFS_D_LO: staged_d <= merge_lo(staged_d, write_bits, byte_mask);
          OFS_D_HI: staged_d <= merge_hi(staged_d, write_bits[TS_HI_W-1:0], byte_mask[TS_HI_W-1:0]);
          default: ;
        endcase
      end

      // ROUND_NUM is locked while the round runs, so the step never meets a write.
      if (round_done) round_num <= round_num + ROUND_NUM_W'(1);
    end
  end

  // COMMANDS
  logic start;
  logic abort;
  logic commit;

  assign start  = write && bus.offset == OFS_CMD && write_bits[ROUND_CMD_START];
  assign abort  = write && bus.offset == OFS_CMD && write_bits[ROUND_CMD_ABORT];
  assign commit = write && bus.offset == OFS_COMMIT;

  // SCHEDULE
  round_index_t                       index;
  round_num_t                         round_id;
  round_end_e                         end_code;
  logic         [ROUND_SLOTS_MAX-1:0] missed;
  logic                               table_clear;
  logic                               collect_start;
  slot_t                              collect_slot;
  logic                               collect_stop;
  ts_t                                poll_time;
  ts_t                                send_time;
  logic                               send_ok;
  logic                               records_go;
  logic                               records_abort;
  logic                               records_busy;

  eu_round_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr),
      .cfg          (cfg),
      .round_time   (round_time),
      .resp_offset  (resp_offset),
      .slot_spacing (slot_spacing),
      .final_offset (final_offset),
      .rx_lead      (rx_lead),
      .round_num    (round_num),
      .start        (start),
      .abort        (abort),
      .start_ok     (round.start_ok),
      .arm_error    (round.arm_error),
      .rx_start     (round.rx_start),
      .tx_start     (round.tx_start),
      .tx_time      (round.tx_time),
      .frame_abort  (round.frame_abort),
      .block_offset (round.block_offset),
      .advance      (round.advance),
      .active       (active),
      .index        (index),
      .round_id     (round_id),
      .end_code     (end_code),
      .missed       (missed),
      .round_done   (round_done),
      .table_clear  (table_clear),
      .collect_start(collect_start),
      .collect_slot (collect_slot),
      .collect_stop (collect_stop),
      .poll_time    (poll_time),
      .send_time    (send_time),
      .send_ok      (send_ok),
      .records_go   (records_go),
      .records_abort(records_abort),
      .records_busy (records_busy)
  );

  assign round.active     = active;
  assign round.round_done = round_done;

  // RECORDS
  // Held intervals outlive the round, so the record path keeps the
  // configuration the round ran with.
  logic       [ROUND_SLOTS_MAX-1:0] remote_valid;
  round_cfg_t                       run_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_cfg <= '0;
    end else if (table_clear) begin
      run_cfg <= cfg;
    end
  end

  eu_round_record u_record (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .fp            (fp),
      .rng           (rng),
      .fifo_push     (fifo.push),
      .fifo_record   (fifo.record),
      .fifo_overflow (fifo.overflow),
      .cfg           (run_cfg),
      .round_id      (round_id),
      .missed        (missed),
      .poll_time     (poll_time),
      .send_time     (send_time),
      .send_ok       (send_ok),
      .table_clear   (table_clear),
      .collect_start (collect_start),
      .collect_slot  (collect_slot),
      .collect_stop  (collect_stop),
      .records_go    (records_go),
      .records_abort (records_abort),
      .busy          (records_busy),
      .commit        (commit),
      .commit_slot   (write_bits[COMMIT_SLOT_LSB+:ROUND_SLOT_W]),
      .commit_round  (write_bits[COMMIT_ROUND_LSB+:ROUND_NUM_W]),
      .commit_r_valid(write_bits[COMMIT_R_VALID]),
      .commit_d_valid(write_bits[COMMIT_D_VALID]),
      .staged_r      (staged_r),
      .staged_d      (staged_d),
      .remote_valid  (remote_valid),
      .record_pushed (round.record),
      .record_dropped(round.fifo_ovf)
  );

  // READ DATA
  apb_data_t status_word;
  apb_data_t read_word;

  always_comb begin
    status_word = '0;
    status_word[ROUND_STATUS_ACTIVE] = active;
    status_word[ROUND_STATUS_INDEX_LSB+:ROUND_INDEX_W] = index;
    status_word[ROUND_STATUS_ROUND_LSB+:ROUND_NUM_W] = round_id;
    status_word[ROUND_STATUS_END_LSB+:3] = end_code;
    status_word[ROUND_STATUS_MISSED_LSB+:ROUND_SLOTS_MAX] = missed;
  end

  always_comb begin
    case (bus.offset)
      OFS_CFG: read_word = cfg_word;
      OFS_STATUS: read_word = status_word;
      OFS_NUM: read_word = APB_DATA_W'(round_num);
      OFS_TIME_LO: read_word = round_time[APB_DATA_W-1:0];
      OFS_TIME_HI: read_word = APB_DATA_W'(round_time[TS_W-1:APB_DATA_W]);
      OFS_RESP_OFFSET: read_word = resp_offset;
      OFS_SLOT_SPACING: read_word = slot_spacing;
      OFS_FINAL_OFFSET: read_word = final_offset;
      OFS_RX_LEAD: read_word = rx_lead;
      OFS_R_LO: read_word = staged_r[APB_DATA_W-1:0];
      OFS_R_HI: read_word = APB_DATA_W'(staged_r[TS_W-1:APB_DATA_W]);
      OFS_D_LO: read_word = staged_d[APB_DATA_W-1:0];
      OFS_D_HI: read_word = APB_DATA_W'(staged_d[TS_W-1:APB_DATA_W]);
      OFS_REMOTE_STATUS: read_word = APB_DATA_W'(remote_valid);
      default: read_word = '0;
    endcase
  end

  assign bus.rdata = (bus.sel && !bus.write && !bus.err) ? read_word : '0;

  // RESULT FIFO RANGE
  logic fifo_data_hit;
  logic fifo_level_hit;

  assign fifo_data_hit = fifo_bus.offset == OFS_FIFO_DATA;
  assign fifo_level_hit = fifo_bus.offset == OFS_FIFO_LEVEL;

  assign fifo_bus.ready = fifo_bus.sel;
  assign fifo_bus.err = fifo_bus.sel && (fifo_bus.write || !(fifo_data_hit || fifo_level_hit) ||
      (fifo_data_hit && fifo.empty));
  assign fifo.pop = fifo_bus.sel && !fifo_bus.err && fifo_data_hit;

  always_comb begin
    fifo_bus.rdata = '0;
    if (fifo_bus.sel && !fifo_bus.err) begin
      fifo_bus.rdata = fifo_data_hit ? fifo.pop_data : APB_DATA_W'(fifo.level);
    end
  end

  // UNUSED
  logic unused_bus;

  assign unused_bus = ^{bus.secure, fifo_bus.secure, fifo_bus.locked, fifo_bus.wdata,
      fifo_bus.strb};

endmodule

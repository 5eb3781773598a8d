// Relay and integrity checker on the preamble and STS first paths.
module eu_relay
  import eu_pkg::*;
  import eu_relay_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eu_fp_res_if.snk   fp,
          eu_rx_time_if.snk  rx_time,
          eu_relay_if.relay  facts,
          eu_sts_rd_if.user  rd,
          eu_reg_bus_if.unit bus,
          eu_csr_if.relay    csr
);

  localparam int unsigned REL_W = 32;  // signed time units from the reference RMARKER
  localparam int unsigned ACC_SYMS_W = $clog2(ACC_SYMS_MAX + 1);
  localparam int unsigned WEIGHT_W = CODE_IDX_W + 1;
  localparam int unsigned CODE_STEP = 4;  // code elements counted per cycle
  localparam int unsigned CODE_CHUNKS = CODE_LEN_MAX / CODE_STEP;
  localparam int unsigned IDX_W = STS_TAP_IDX_W + 1;
  localparam int unsigned LIMIT_W = SYM_LEN_W + 2;
  localparam logic signed [REL_W-1:0] REF_OFFSET = UNITS_PER_SAMPLE * D0_SAMPLES;
  localparam int unsigned CHIP_SHIFT = $clog2(UNITS_PER_CHIP);

  localparam int unsigned POS_W = REL_W - FRAC_W + 2;  // signed STS tap positions

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT,    // for the STS result
    ST_PREP,
    ST_CALC,
    ST_SCAN,
    ST_FINISH,
    ST_VERDICT
  } state_e;

  state_e                               state;
  logic                                 end_pending;  // a frame end waits for the running job
  logic                                 end_sfd;
  logic                                 end_verdict;  // the verdict comes from a frame end
  logic                                 end_now;

  // THRESHOLD REGISTERS
  relay_cfg_t                           cfg;
  apb_data_t                            byte_mask;
  logic                                 cfg_hit;
  logic                                 result_hit;
  logic       [$clog2(RELAY_WORDS)-1:0] word;
  apb_data_t                            cfg_word;
  apb_data_t                            merged;
  apb_data_t                            result_word;
  logic                                 cfg_write;

  assign word = bus.offset[2+:$clog2(RELAY_WORDS)];
  assign cfg_hit = bus.offset[1:0] == 2'b00 && bus.offset <= REG_RANGE_W'(OFS_CFG_LAST);
  assign result_hit = bus.offset[1:0] == 2'b00 && bus.offset >= REG_RANGE_W'(OFS_RESULTS)
      && bus.offset < REG_RANGE_W'(OFS_RESULTS + 4 * RESULT_WORDS);

  always_comb begin
    for (int unsigned b = 0; b < APB_STRB_W; b++) begin
      byte_mask[8*b+:8] = {8{bus.strb[b]}};
    end
  end

  always_comb begin
    case (word)
      5'(OFS_FP_DIFF / 4): cfg_word = {16'd0, cfg.fp_diff};
      5'(OFS_PEAK / 4):    cfg_word = {24'd0, cfg.peak_frac};
      5'(OFS_EARLY / 4):   cfg_word = {cfg.early_mult, cfg.early_guard, cfg.early_len};
      5'(OFS_POWER / 4):   cfg_word = {16'd0, cfg.power_hi, cfg.power_lo};
      5'(OFS_GAIN / 4):    cfg_word = {16'd0, cfg.min_pnr};
      5'(OFS_ALIAS / 4):   cfg_word = {16'd0, cfg.alias_guard, cfg.alias_mult};
      5'(OFS_SPACE / 4): begin
        cfg_word = {
          8'd0,
          cfg.space_mult,
          6'd0,
          cfg.space_late,
          cfg.space_early,
          cfg.space_count,
          cfg.space_margin
        };
      end
      5'(OFS_FLOOR / 4):   cfg_word = {cfg.floor_side, cfg.floor_noise};
      5'(OFS_DEPTH / 4):   cfg_word = {16'd0, cfg.depth};
      default:             cfg_word = '0;
    endcase
  end

  assign merged    = (cfg_word & ~byte_mask) | (bus.wdata & byte_mask);
  assign cfg_write = bus.sel && bus.write && cfg_hit && !bus.locked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= RELAY_CFG_RESET;
    end else if (cfg_write) begin
      case (word)
        5'(OFS_FP_DIFF / 4): cfg.fp_diff <= merged[15:0];
        5'(OFS_PEAK / 4):    cfg.peak_frac <= merged[7:0];
        5'(OFS_EARLY / 4): begin
          cfg.early_len   <= merged[7:0];
          cfg.early_guard <= merged[15:8];
          cfg.early_mult  <= merged[31:16];
        end
        5'(OFS_POWER / 4): begin
          cfg.power_lo <= merged[7:0];
          cfg.power_hi <= merged[15:8];
        end
        5'(OFS_GAIN / 4):    cfg.min_pnr <= merged[15:0];
        5'(OFS_ALIAS / 4): begin
          cfg.alias_mult  <= merged[7:0];
          cfg.alias_guard <= merged[15:8];
        end
        5'(OFS_SPACE / 4): begin
          cfg.space_margin <= merged[3:0];
          cfg.space_count  <= merged[7:4];
          cfg.space_early  <= merged[8];
          cfg.space_late   <= merged[9];
          cfg.space_mult   <= merged[23:16];
        end
        5'(OFS_FLOOR / 4): begin
          cfg.floor_noise <= merged[15:0];
          cfg.floor_side  <= merged[31:16];
        end
        5'(OFS_DEPTH / 4):   cfg.depth <= merged[15:0];
        default: ;
      endcase
    end
  end

  // Every access completes at once. Results are read only, and thresholds
  // are refused while the lock is on.
  assign bus.ready = 1'b1;
  assign bus.err   = bus.sel && !((cfg_hit && !(bus.write && bus.locked))
      || (result_hit && !bus.write));
  assign bus.rdata = !bus.sel ? '0 : cfg_hit ? cfg_word : result_hit ? result_word : '0;

  // FRAME FACTS
  logic                          pre_valid;
  fp_result_t                    pre;
  fp_result_t                    sts;
  ts_t                           boundary_time;
  logic       [   STS_POS_W-1:0] lead;
  logic       [STS_PULSES_W-1:0] pulses;
  logic       [  ACC_SYMS_W-1:0] acc_syms;
  sym_len_t                      sym_samples;
  logic                          wide_window;
  logic                          sfd_hit;
  logic       [SFD_OFFSET_W-1:0] sfd_chips;
  logic                          done_now;
  logic                          job_start;

  assign job_start = state == ST_IDLE && facts.sts_done && !end_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
    end else if (fp.valid && fp.result.src == CIR_PRE) begin
      pre_valid <= 1'b1;
    end else if (done_now || facts.detect) begin
      pre_valid <= 1'b0;
    end
  end

  // FRAME ENDS WITHOUT AN STS JOB
  assign end_now = state == ST_IDLE && (facts.frame_end || end_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending <= 1'b0;
      end_sfd     <= 1'b0;
      end_verdict <= 1'b0;
    end else begin
      if (facts.frame_end) begin
        end_sfd <= facts.frame_sfd;
      end
      if (facts.frame_end && state != ST_IDLE) begin
        end_pending <= 1'b1;
      end else if (end_now) begin
        end_pending <= 1'b0;
      end
      if (end_now) begin
        end_verdict <= 1'b1;
      end else if (state == ST_IDLE) begin
        end_verdict <= 1'b0;
      end
    end
  end

  // The SFD offset holds until the next detection, so it is still the one of
  // this frame at sts_done.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sfd_hit <= 1'b0;
    end else if (job_start) begin
      sfd_hit <= facts.sfd_offset_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (fp.valid && fp.result.src == CIR_PRE) begin
      pre <= fp.result;
    end
    if (state == ST_WAIT && fp.valid && fp.result.src == CIR_STS) begin
      sts <= fp.result;
    end
    if (rx_time.boundary) begin
      boundary_time <= rx_time.boundary_time;
    end
    if (job_start) begin
      lead        <= facts.lead;
      pulses      <= facts.pulses;
      acc_syms    <= facts.acc_syms;
      sym_samples <= csr.frame_cfg.sym_samples;
      wide_window <= csr.sts_cfg.spacing8;
      sfd_chips   <= facts.sfd_offset;
    end
  end

  // CODE WEIGHT
  logic [$clog2(CODE_CHUNKS)-1:0] chunk;
  logic                           counting;
  logic [           WEIGHT_W-1:0] weight;
  logic [                    2:0] chunk_count;

  always_comb begin
    trit_t element;
    chunk_count = '0;
    for (int unsigned k = 0; k < CODE_STEP; k++) begin
      element = csr.code[chunk*CODE_STEP+k];
      if ((CODE_LEN_W'(chunk) * CODE_LEN_W'(CODE_STEP) + CODE_LEN_W'(k)) < csr.frame_cfg.code_len
          && (element == TRIT_POS || element == TRIT_NEG)) begin
        chunk_count = chunk_count + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting <= 1'b0;
      chunk    <= '0;
      weight   <= '0;
    end else if (job_start) begin
      counting <= 1'b1;
      chunk    <= '0;
      weight   <= '0;
    end else if (counting) begin
      weight <= weight + WEIGHT_W'(chunk_count);
      chunk  <= chunk + 1'b1;
      if (chunk == '1) begin
        counting <= 1'b0;
      end
    end
  end

  logic pre_found;

  assign pre_found = pre_valid && pre.found;

  // TIMES ON THE REFERENCE SCALE
  // One add per stage. The values of ST_CALC settle in its second cycle, and
  // the state lasts for the whole product sequence.
  logic signed [REL_W-1:0] pre_base;
  logic signed [REL_W-1:0] pre_rel;
  logic signed [REL_W-1:0] sts_rel;
  logic signed [  REL_W:0] fp_gap;
  logic signed [REL_W-1:0] sfd_rel;
  logic signed [  REL_W:0] sfd_gap;
  ts_t                     delay_offset;
  ts_t                     ts_base;
  ts_t                     sts_ts;
  logic signed [REL_W-1:0] lead_offset;
  logic signed [POS_W-1:0] at_tap;

  logic                    pre_wrapped;

  assign pre_wrapped = first_path_wrapped(pre.first_path, pre.peak_idx);

  always_ff @(posedge clk) begin
    if (state == ST_PREP) begin
      pre_base     <= REF_OFFSET - (REL_W'({sym_samples, FRAC_W'(0)}) << pre_wrapped);
      sts_rel      <= REL_W'(sts.first_path) - REL_W'({lead, FRAC_W'(0)});
      delay_offset <= ts_t'(REF_OFFSET) + ts_t'(csr.ts_cfg.rx_ant_dly);
      sfd_rel      <= REL_W'(sfd_chips) <<< CHIP_SHIFT;
      lead_offset  <= REL_W'({lead, FRAC_W'(0)}) + (UNITS_PER_SAMPLE / 2);
    end
    if (state == ST_CALC) begin
      pre_rel <= pre_valid ? REL_W'(pre.first_path) + pre_base : '0;
      ts_base <= boundary_time - delay_offset;
      fp_gap  <= (REL_W + 1)'(sts_rel) - (REL_W + 1)'(pre_rel);
      sfd_gap <= (REL_W + 1)'(sfd_rel) - (pre_found ? (REL_W + 1)'(pre_rel) : '0);
      sts_ts  <= ts_base + ts_t'(sts_rel);
      at_tap  <= POS_W'(((REL_W + 1)'(pre_rel) + (REL_W + 1)'(lead_offset)) >>> FRAC_W);
    end
  end

  // PASS LIMITS
  // Early region [region_lo, region_hi) ends a guard ahead of the STS first
  // path tap, and aliasing crossings count past alias_limit.
  logic        [  IDX_W-1:0] first_tap;
  logic signed [    IDX_W:0] region_end;
  logic signed [    IDX_W:0] region_start;
  logic        [  IDX_W-1:0] region_hi;
  logic        [  IDX_W-1:0] region_lo;
  logic        [  IDX_W-1:0] region_taps;
  logic        [LIMIT_W-1:0] alias_limit;
  logic        [  IDX_W-1:0] window_last;
  logic                      alias_on;

  assign first_tap   = IDX_W'(sts.first_path[FP_IDX_W-1:FRAC_W]);
  assign window_last = wide_window ? IDX_W'(STS_TAPS_MAX - 1) : IDX_W'(STS_TAPS_MAX / 2 - 1);

  always_ff @(posedge clk) begin
    if (state == ST_PREP) begin
      region_end <= (IDX_W + 1)'(first_tap) - (IDX_W + 1)'(cfg.early_guard);
      alias_limit <= LIMIT_W'(first_tap) + ((sym_samples > SYM_LEN_W'(cfg.alias_guard))
          ? LIMIT_W'(sym_samples - SYM_LEN_W'(cfg.alias_guard)) : '0);
    end
  end

  assign region_hi    = region_end[IDX_W] ? '0 : IDX_W'(region_end);
  assign region_start = (IDX_W + 1)'(region_hi) - (IDX_W + 1)'(cfg.early_len);
  assign region_lo    = region_start[IDX_W] ? '0 : IDX_W'(region_start);
  assign region_taps  = region_hi - region_lo;
  assign alias_on     = alias_limit < LIMIT_W'(window_last);

  // CALCULATIONS AND READS
  scaled_t [STEPS-1:0] slot;
  logic                calc_busy;
  logic                scan_busy;
  logic    [RAW_W-1:0] energy;
  logic    [RAW_W-1:0] at_power;
  scaled_t             at_scaled;
  logic    [RAW_W-1:0] nb_power;
  logic                alias_seen;
  scaled_t             alias_max;
  logic                alias_hit;
  logic    [      1:0] calc_age;  // cycles in ST_CALC, held at 3
  logic                read_err;
  logic                scan_start;
  logic    [IDX_W-1:0] spacing;

  // The reads start once the instant is placed, two cycles into ST_CALC,
  // and run beside the first group of products.
  assign scan_start = state == ST_CALC && calc_age == 2'd2 && sts.found;

  always_ff @(posedge clk) begin
    if (!rst_n || state != ST_CALC) begin
      calc_age <= '0;
    end else if (calc_age != '1) begin
      calc_age <= calc_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alias_hit <= 1'b0;
    end else if (state == ST_FINISH) begin
      alias_hit <= alias_seen && !scaled_less(alias_max, slot[SLOT_T_ALIAS]);
    end
  end

  assign spacing = wide_window ? IDX_W'(STS_TAPS_MAX / 16) : IDX_W'(STS_TAPS_MAX / 32);

  eu_relay_calc u_calc (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (state == ST_PREP && !counting),
      .finish     (state == ST_SCAN && !scan_busy && !calc_busy),
      .acc_syms   (acc_syms),
      .weight     (weight),
      .pulses     (pulses),
      .pre_peak   (pre_valid ? pre.peak_power : '0),
      .pre_fp     (pre_valid ? pre.fp_power : '0),
      .sts_peak   (sts.peak_power),
      .sts_fp     (sts.fp_power),
      .noise      (sts.noise),
      .pre_noise  (pre_valid ? pre.noise : '0),
      .at_power   (at_power),
      .nb_power   (nb_power),
      .cfg        (cfg),
      .region_taps(region_taps),
      .energy     (energy),
      .slot       (slot),
      .busy       (calc_busy)
  );

  eu_relay_scan #(
      .POS_W(POS_W)
  ) u_scan (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (scan_start),
      .at_on      (pre_found),
      .at_tap     (at_tap),
      .spacing    (spacing),
      .space_count(cfg.space_count),
      .space_early(cfg.space_early),
      .space_late (cfg.space_late),
      .region_lo  (region_lo),
      .region_hi  (region_hi),
      .alias_lo   (IDX_W'(alias_limit) + 1'b1),
      .alias_on   (alias_on),
      .window_last(window_last),
      .rd         (rd),
      .at_power   (at_power),
      .at_scaled  (at_scaled),
      .nb_power   (nb_power),
      .energy     (energy),
      .alias_seen (alias_seen),
      .alias_max  (alias_max),
      .read_err   (read_err),
      .busy       (scan_busy)
  );

  // SEQUENCE
  // Without an STS path the reads are skipped, the scan stays idle and the
  // second group of products runs on zero powers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (end_now) state <= ST_VERDICT;
          else if (facts.sts_done) state <= ST_WAIT;
        end
        ST_WAIT:    if (fp.valid && fp.result.src == CIR_STS) state <= ST_PREP;
        ST_PREP:    if (!counting) state <= ST_CALC;
        ST_CALC:    if (!calc_busy) state <= ST_SCAN;
        ST_SCAN:    if (!scan_busy && !calc_busy) state <= ST_FINISH;
        ST_FINISH:  if (!calc_busy) state <= ST_VERDICT;
        ST_VERDICT: state <= ST_IDLE;
        default:    state <= ST_IDLE;
      endcase
    end
  end

  // LAYOUT GAIN
  // The STS noise holds at least the peak over 2^(lev(pulses) - 1), so the
  // peak never stands MIN_PNR over it when 2^lev(pulses) is under twice
  // MIN_PNR. Such a layout can't be judged and ends with STS_SHORT.
  logic [STS_PULSES_W-1:0] pulse_gain;  // 2^lev(pulses)
  logic                    gain_short;

  always_comb begin
    pulse_gain = '0;
    for (int unsigned b = 0; b < STS_PULSES_W; b++) begin
      if (pulses[b]) pulse_gain = STS_PULSES_W'(1) << b;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_short <= 1'b0;
    end else if (state == ST_PREP) begin
      gain_short <= sts.found && pulses != '0
          && (STS_PULSES_W + 1)'(pulse_gain) < (STS_PULSES_W + 1)'({cfg.min_pnr, 1'b0});
    end
  end

  // VERDICT
  relay_verdict_t verdict;
  relay_verdict_t job_verdict;
  logic           sts_ok;
  logic           scale_ok;
  logic           low_gain;
  logic           sts_short;
  logic           gap_over;
  logic           vouched;  // the STS shows the preamble first path at its instant
  logic           pre_ahead;
  logic           below_floor;  // preamble first path deeper than the STS floor allows
  logic           below_sidelobes;
  logic           floor_high;
  logic           band_out;
  logic           spacing_low;
  scaled_t        a_fp_16;

  assign low_gain = sts.found && !gain_short && scaled_less(slot[SLOT_PEAK], slot[SLOT_T_GAIN]);
  assign sts_ok = sts.found && !low_gain && !gain_short;
  assign scale_ok = acc_syms != '0 && weight != '0 && pulses != '0;
  assign a_fp_16 = scale_shift(slot[SLOT_A_FP], EXP_W'(4));

  assign gap_over = fp_gap > $signed((REL_W + 1)'(cfg.fp_diff));
  assign vouched = !read_err && at_power != '0 && !scaled_less(
      scale_shift(at_scaled, EXP_W'(VOUCH_OCTAVES)), slot[SLOT_V_FP]
  ) && !scaled_less(
      scale_shift(at_scaled, EXP_W'(6)), slot[SLOT_V_NOISE]
  );
  assign pre_ahead = gap_over && !vouched;
  assign below_floor = scaled_less(scale_shift(slot[SLOT_D_LEVEL], EXP_W'(4)), slot[SLOT_D_LIMIT]);
  assign below_sidelobes = scaled_less(
      scale_shift(slot[SLOT_D_PULSES], EXP_W'(4)), slot[SLOT_D_PEAK]
  );
  assign sts_short = gain_short || (sts_ok && pre_found && pre_ahead && (below_floor || below_sidelobes));
  assign floor_high = scaled_less(
      slot[SLOT_R_FLOOR_NOISE], scale_shift(slot[SLOT_F_NOISE], EXP_W'(4))
  ) && scaled_less(
      slot[SLOT_R_FLOOR_SIDE], scale_shift(slot[SLOT_F_SIDE], EXP_W'(4))
  );
  assign band_out = scaled_less(a_fp_16, slot[SLOT_R_LO]) || scaled_less(slot[SLOT_R_HI], a_fp_16);
  assign spacing_low = scaled_less(slot[SLOT_NB_BAR], slot[SLOT_NB_MQ]);

  always_comb begin
    job_verdict = '0;
    job_verdict.no_sts_fp = !sts.found;
    job_verdict.low_gain = low_gain;
    job_verdict.sts_short = sts_short;
    job_verdict.aliased = sts.found && !read_err && alias_hit;
    job_verdict.sfd_late = sfd_hit && sfd_gap > $signed((REL_W + 1)'(cfg.fp_diff));

    job_verdict.evaluated[CHECK_FP_DIFF] = sts_ok && pre_found && !sts_short;
    job_verdict.evaluated[CHECK_GAIN] = sts_ok && pre_found && scale_ok;
    job_verdict.evaluated[CHECK_EARLY] = sts_ok && region_taps != '0 && !read_err;
    job_verdict.evaluated[CHECK_POWER] = sts_ok && pre_found && scale_ok && !sts_short && !read_err;

    job_verdict.failed[CHECK_FP_DIFF] = pre_ahead;
    job_verdict.failed[CHECK_GAIN] =
        scaled_less(scale_shift(slot[SLOT_B_PEAK], EXP_W'(8)), slot[SLOT_R_PEAK]) || floor_high;
    job_verdict.failed[CHECK_EARLY] =
        scaled_less(slot[SLOT_E_LIMIT], scale_shift(slot[SLOT_ENERGY], EXP_W'(4)));
    job_verdict.failed[CHECK_POWER] = band_out || spacing_low;
    job_verdict.failed = job_verdict.failed & job_verdict.evaluated;

    job_verdict.pre_late = job_verdict.evaluated[CHECK_FP_DIFF] &&
        fp_gap < -$signed((REL_W + 1)'(cfg.fp_diff));
    job_verdict.pass = (&job_verdict.evaluated) && !(|job_verdict.failed) &&
        !job_verdict.aliased && !job_verdict.sfd_late;
  end

  always_comb begin
    verdict = job_verdict;
    if (end_verdict) begin
      verdict = '0;
      verdict.sfd_missing = !end_sfd;
      verdict.no_sts_fp = end_sfd;
    end
  end

  // RESULTS
  apb_data_t [RESULT_WORDS-1:0] results;

  assign done_now = state == ST_VERDICT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      results        <= '0;
      csr.relay_done <= 1'b0;
    end else begin
      csr.relay_done <= done_now;
      if (done_now && end_verdict) begin
        results    <= '0;
        results[0] <= APB_DATA_W'(verdict);
      end else if (done_now) begin
        results[0] <= APB_DATA_W'(verdict);
        results[1] <= pre_rel;
        results[2] <= sts_rel;
        results[3] <= {sts.found, 5'd0, sts.peak_idx, sts.first_path};
        results[4] <= sts.fp_power[POWER_W-1-:APB_DATA_W];
        results[5] <= sts.peak_power[POWER_W-1-:APB_DATA_W];
        results[6] <= sts.noise[POWER_W-1-:APB_DATA_W];
        results[7] <= sts_ts[APB_DATA_W-1:0];
        results[8] <= APB_DATA_W'(sts_ts[TS_W-1:APB_DATA_W]);
      end
    end
  end

  assign csr.relay_verdict = results[0][VERDICT_W-1:0];

  logic [3:0] result_idx;

  assign result_idx     = 4'(word - 5'(OFS_RESULTS / 4));
  assign result_word    = (result_idx < 4'(RESULT_WORDS)) ? results[result_idx] : '0;
  // A frame end counts as busy in its own cycle, so the round controller
  // keeps collecting until its verdict is written.
  assign csr.relay_busy = state != ST_IDLE || facts.frame_end;

  // Only the spacing bit of the STS layout sets the window
  logic unused_cfg;

  assign unused_cfg = ^{csr.sts_cfg, facts.sts_sat, rx_time.counter, rx_time.rx_frame,
      rx_time.rx_abort,
      csr.ts_cfg.tx_time, csr.ts_cfg.tx_ant_dly, csr.ts_cfg.tx_lead, bus.secure,
      csr.frame_cfg.delta_log2, csr.frame_cfg.sfd_len, csr.frame_cfg.pre_syms, pre.noise,
      pre.src, sts.src};

endmodule

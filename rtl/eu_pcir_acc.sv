// Decision-directed accumulation of the delayed preamble into the eight accumulator banks.
module eu_pcir_acc
  import eu_pkg::*;
#(
    localparam int unsigned ROW_W  = $clog2(PCIR_BANK_DEPTH),
    localparam int unsigned BANK_W = $clog2(PCIR_BANKS),
    localparam int unsigned WORD_W = 64
) (
    input logic clk,
    input logic rst_n,

    eu_frame_if.snk frame,

    input logic           clear,        // accepted detection, start from empty
    input logic           enable,       // unit is accumulating
    input sym_len_t       sym_samples,
    input logic     [7:0] settle_syms,

    output logic last_seen,
    output logic done,
    output logic acc_sat,
    output logic [$clog2(ACC_SYMS_MAX+1)-1:0] nonzero_syms,  // held after dec_last until clear

    // CORRELATOR READS
    input  logic [PCIR_BANKS-1:0]              corr_read_enable,
    input  logic [PCIR_BANKS-1:0][  ROW_W-1:0] corr_read_row,
    output logic [PCIR_BANKS-1:0][2*ACC_W-1:0] corr_word,         // cycle after the read

    // BANK PORTS
    output logic [PCIR_BANKS-1:0]             bank_write_enable,
    output logic [PCIR_BANKS-1:0][ ROW_W-1:0] bank_write_row,
    output logic [PCIR_BANKS-1:0][WORD_W-1:0] bank_write_data,
    output logic [PCIR_BANKS-1:0]             bank_read_enable,
    output logic [PCIR_BANKS-1:0][ ROW_W-1:0] bank_read_row,
    input  logic [PCIR_BANKS-1:0][WORD_W-1:0] bank_read_data
);

  localparam int unsigned DELAY_CYCLES = D0_SAMPLES / LANES;
  localparam int unsigned DRAIN_CYCLES = 20;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned DEC_ENTRIES = 4;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned COUNT_W = $clog2(ACC_SYMS_MAX + 1);
  localparam int unsigned SUM_W = ACC_W + 1;
  localparam int unsigned PENDING_SLOTS = 2;
  localparam int unsigned DELAY_DEPTH = 32;  // smallest register file macro
  localparam int unsigned DELAY_PTR_W = $clog2(DELAY_DEPTH);
  localparam logic signed [ACC_W-1:0] ACC_LIMIT = ACC_W'((1 << (ACC_W - 1)) - 1);

  typedef struct packed {
    logic [WORD_W-2*ACC_W-2*SAMPLE_W-TAG_W-2:0] spare;
    logic stale;  // a skip passed over the word since the sample was stored
    logic [TAG_W-1:0] tag;
    csample_t sample;
    logic signed [ACC_W-1:0] q;
    logic signed [ACC_W-1:0] i;
  } word_t;

  typedef struct packed {
    logic             valid;
    logic             mark;   // the address before this one was passed over
    sym_addr_t        addr;
    csample_t sample;
    sym_cnt_t         sym;
  } lane_t;

  typedef struct packed {
    sym_addr_t addr;
    csample_t sample;
    sym_cnt_t sym;
  } lane_data_t;

  typedef struct packed {
    logic             valid;
    logic             sweep;  // final pass, commit only
    logic             mark;   // address passed over by a skip
    logic             fresh;  // no request has reached the word since the detection
    logic [ROW_W-1:0] row;
    csample_t sample;
    sym_cnt_t         sym;
  } request_t;

  typedef struct packed {
    logic     valid;
    sym_cnt_t user;    // symbol whose lanes commit this weight
    trit_t    weight;
  } decision_t;

  typedef enum logic [2:0] {
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_SWEEP,
    PHASE_FINISH,
    PHASE_DONE
  } phase_e;

  phase_e                                    phase_q;
  logic      [ DELAY_CYCLES-1:0][ LANES-1:0] delay_valid_q;
  logic      [ DELAY_CYCLES-1:0][ LANES-1:0] delay_mark_q;
  logic      [  DELAY_PTR_W-1:0]             delay_ptr_q;
  lane_t     [        LANES-1:0]             delayed;  // lanes leaving the delay line
  sym_addr_t                                 last_addr_q;
  logic                                      last_known_q;
  decision_t [  DEC_ENTRIES-1:0]             decision_q;
  logic      [      COUNT_W-1:0]             nonzero_count_q;
  sym_cnt_t                                  last_sym_q;
  logic      [      DRAIN_W-1:0]             drain_q;
  logic      [          ROW_W:0]             sweep_row_q;
  logic                                      started_q;
  logic                                      lapped_q;
  sym_addr_t                                 origin_q;
  sym_addr_t                                 reached_q;

  request_t  [PENDING_SLOTS-1:0]             pending_q;
  logic      [PENDING_SLOTS-1:0][BANK_W-1:0] pending_bank_q;
  request_t  [   PCIR_BANKS-1:0]             stage1_q;
  request_t  [   PCIR_BANKS-1:0]             stage2_q;
  request_t  [   PCIR_BANKS-1:0]             stage3_q;
  word_t     [   PCIR_BANKS-1:0]             word3_q;
  logic      [   PCIR_BANKS-1:0]             write_next;
  logic      [   PCIR_BANKS-1:0]             write4_q;
  logic      [   PCIR_BANKS-1:0][ ROW_W-1:0] row4_q;
  word_t     [   PCIR_BANKS-1:0]             word4_q;

  logic                                      accepting;
  assign accepting = clear || (enable && (phase_q == PHASE_RUN || phase_q == PHASE_DRAIN));

  // LANE SYMBOLS
  sym_len_t lane_boundary;
  lane_t [LANES-1:0] lane_in;
  logic lane_in_early;  // a lane or mark of the last symbol or earlier enters the delay line
  sym_addr_t last_addr_next;
  logic last_known_next;

  assign lane_boundary = sym_samples - SYM_LEN_W'(D0_SAMPLES);

  function automatic sym_addr_t following(sym_addr_t addr, sym_len_t modulus);
    return (SYM_LEN_W'(addr) + 1'b1 == modulus) ? '0 : addr + 1'b1;
  endfunction

  // A skip shows as an address gap. The lane carries a mark for the address it passed over, so
  // that address's stored sample is made stale and never committed.
  always_comb begin
    sym_addr_t previous;
    logic      known;
    logic      wrapped;
    logic      after_last;
    previous      = clear ? '0 : last_addr_q;
    known         = !clear && last_known_q;
    wrapped       = 1'b0;
    after_last    = last_seen && !clear;
    lane_in_early = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      logic     lane_ok;
      logic     skip;
      sym_cnt_t passed_sym;
      lane_ok = frame.valid && frame.lane_valid[l];
      skip    = lane_ok && known && frame.addr[l] != following(previous, sym_samples);
      if (lane_ok && l > 0 && frame.addr[l] < previous) begin
        wrapped = 1'b1;
      end
      if (lane_ok) begin
        previous = frame.addr[l];
        known    = 1'b1;
      end

      lane_in[l].addr = frame.addr[l];
      lane_in[l].sample = frame.sample[l];
      lane_in[l].sym = frame.sym_count + SYM_CNT_W'(wrapped) +
          SYM_CNT_W'({1'b0, frame.addr[l]} >= lane_boundary);
      passed_sym = lane_in[l].sym - SYM_CNT_W'({1'b0, frame.addr[l]} == lane_boundary);
      lane_in[l].valid = lane_ok && accepting && !(after_last && lane_in[l].sym > last_sym_q);
      lane_in[l].mark = skip && accepting && !(after_last && passed_sym > last_sym_q);
      if (after_last && (lane_in[l].valid || lane_in[l].mark)) begin
        lane_in_early = 1'b1;
      end
    end
    last_addr_next  = previous;
    last_known_next = known;
  end

  // DELAY LINE
  // The lane data sit in one register file per lane, written and read in every cycle, and only
  // the valid and mark flags are kept in flops so that a detection can clear them.
  lane_data_t [LANES-1:0] delay_write;
  lane_data_t [LANES-1:0] delay_data;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      delay_write[l] = '{addr: lane_in[l].addr, sample : lane_in[l].sample, sym: lane_in[l].sym};
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_delay
    eu_ram_1r1w #(
        .DEPTH(DELAY_DEPTH),
        .WIDTH($bits(lane_data_t))
    ) u_ram (
        .clk         (clk),
        .write_enable(accepting),
        .write_addr  (delay_ptr_q),
        .write_data  (delay_write[l]),
        .write_mask  ({$bits(lane_data_t) {1'b1}}),
        .read_enable (enable),
        .read_addr   (delay_ptr_q - DELAY_PTR_W'(DELAY_CYCLES - 1)),
        .read_data   (delay_data[l])
    );
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      delayed[l] = '{
          valid: delay_valid_q[DELAY_CYCLES-1][l],
          mark: delay_mark_q[DELAY_CYCLES-1][l],
          addr: delay_data[l].addr,
          sample : delay_data[l].sample,
          sym: delay_data[l].sym
      };
    end
  end

  always_ff @(posedge clk) begin
    last_addr_q  <= last_addr_next;
    last_known_q <= last_known_next;
    delay_ptr_q  <= delay_ptr_q + 1'b1;
    for (int l = 0; l < LANES; l++) begin
      delay_valid_q[0][l] <= lane_in[l].valid;
      delay_mark_q[0][l]  <= lane_in[l].mark;
    end
    for (int s = 1; s < DELAY_CYCLES; s++) begin
      delay_valid_q[s] <= delay_valid_q[s-1];
      delay_mark_q[s]  <= delay_mark_q[s-1];
      if (clear || !enable) begin
        delay_valid_q[s] <= '0;
        delay_mark_q[s]  <= '0;
      end
    end

    if (!rst_n) begin
      last_addr_q   <= '0;
      last_known_q  <= 1'b0;
      delay_ptr_q   <= '0;
      delay_valid_q <= '0;
      delay_mark_q  <= '0;
    end
  end

  // DECISIONS
  logic  decision_take;
  trit_t decision_weight;

  assign decision_take = frame.dec_valid && enable && !clear && !last_seen;

  always_comb begin
    decision_weight = frame.dec;
    if (frame.dec == 2'b10) begin
      decision_weight = TRIT_ZERO;
    end
    if (frame.dec_sym <= SYM_CNT_W'(settle_syms) || nonzero_count_q >= COUNT_W'(ACC_SYMS_MAX)) begin
      decision_weight = TRIT_ZERO;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      decision_q      <= '0;
      nonzero_count_q <= '0;
      last_seen       <= 1'b0;
      last_sym_q      <= '0;
    end else if (decision_take) begin
      decision_q[frame.dec_sym[1:0]] <= '{
          valid: 1'b1,
          user: frame.dec_sym + 1'b1,
          weight: decision_weight
      };
      if (decision_weight != TRIT_ZERO) begin
        nonzero_count_q <= nonzero_count_q + 1'b1;
      end
      if (frame.dec_last) begin
        last_seen  <= 1'b1;
        last_sym_q <= frame.dec_sym;
      end
    end
  end

  // PHASES
  logic [ROW_W:0] sweep_rows;
  logic pipeline_busy;

  assign sweep_rows = (ROW_W + 1)'((sym_samples + SYM_LEN_W'(7)) >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || !enable) begin
      phase_q     <= PHASE_RUN;
      drain_q     <= '0;
      sweep_row_q <= '0;
    end else begin
      case (phase_q)
        PHASE_RUN: begin
          if (last_seen) begin
            phase_q <= PHASE_DRAIN;
            drain_q <= DRAIN_W'(DRAIN_CYCLES);
          end
        end
        PHASE_DRAIN: begin
          if (lane_in_early) begin
            drain_q <= DRAIN_W'(DRAIN_CYCLES);
          end else if (drain_q != '0) begin
            drain_q <= drain_q - 1'b1;
          end else begin
            phase_q <= PHASE_SWEEP;
          end
        end
        PHASE_SWEEP: begin
          sweep_row_q <= sweep_row_q + 1'b1;
          if (sweep_row_q + 1'b1 == sweep_rows) begin
            phase_q <= PHASE_FINISH;
          end
        end
        PHASE_FINISH: begin
          if (!pipeline_busy) begin
            phase_q <= PHASE_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= enable && !clear && phase_q == PHASE_FINISH && !pipeline_busy;
    end
  end

  // BANK STEERING
  // A mark is a request of its own that rewrites the passed word with the stale bit set. The
  // requests of a cycle hold up to six consecutive addresses, which meet in a bank only across the
  // wrap at N mod 8 = 4, at most twice. The later request of a pair waits a cycle in a pending
  // slot, and the next cycle's run never reaches its bank.
  sym_addr_t [LANES-1:0] mark_addr;
  sym_cnt_t  [LANES-1:0] mark_sym;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sym_addr_t addr;
      addr = delayed[l].addr;
      mark_addr[l] = (addr == '0) ? SYM_ADDR_W'(sym_samples - 1'b1) : addr - 1'b1;
      mark_sym[l] = delayed[l].sym - SYM_CNT_W'({1'b0, addr} == lane_boundary);
    end
  end

  // Reached words of the final pass
  logic [PCIR_BANKS-1:0] sweep_reached;

  always_comb begin
    logic [ROW_W-1:0] row;
    logic             after_origin_row;
    logic             at_origin_row;
    logic             before_reached_row;
    logic             at_reached_row;
    row                = sweep_row_q[ROW_W-1:0];
    after_origin_row   = row > origin_q[SYM_ADDR_W-1:BANK_W];
    at_origin_row      = row == origin_q[SYM_ADDR_W-1:BANK_W];
    before_reached_row = row < reached_q[SYM_ADDR_W-1:BANK_W];
    at_reached_row     = row == reached_q[SYM_ADDR_W-1:BANK_W];
    for (int b = 0; b < PCIR_BANKS; b++) begin
      logic from_origin;
      logic to_reached;
      from_origin = after_origin_row || (at_origin_row && BANK_W'(b) >= origin_q[BANK_W-1:0]);
      to_reached = before_reached_row || (at_reached_row && BANK_W'(b) <= reached_q[BANK_W-1:0]);
      sweep_reached[b] = started_q && (lapped_q ||
          ((origin_q <= reached_q) ? from_origin && to_reached : from_origin || to_reached));
    end
  end

  // Requests run through the addresses in order from the first one after the detection, so a
  // word has been reached before once the run has come back to that first address.
  request_t  [   PCIR_BANKS-1:0]             steer_request;
  request_t  [PENDING_SLOTS-1:0]             steer_pending;
  logic      [PENDING_SLOTS-1:0][BANK_W-1:0] steer_pending_bank;
  logic                                      started_next;
  logic                                      lapped_next;
  sym_addr_t                                 origin_next;
  sym_addr_t                                 reached_next;

  always_comb begin
    logic slot;
    steer_request      = '0;
    steer_pending      = '0;
    steer_pending_bank = '0;
    slot               = 1'b0;
    started_next       = started_q;
    lapped_next        = lapped_q;
    origin_next        = origin_q;
    reached_next       = reached_q;
    for (int p = 0; p < PENDING_SLOTS; p++) begin
      if (pending_q[p].valid) begin
        steer_request[pending_bank_q[p]] = pending_q[p];
      end
    end

    for (int c = 0; c < 2 * LANES; c++) begin
      lane_t                  lane;
      logic                   mark;
      logic                   present;
      sym_addr_t              addr;
      logic      [BANK_W-1:0] bank;
      request_t               request;
      lane    = delayed[c/2];
      mark    = c % 2 == 0;
      present = mark ? lane.mark : lane.valid;
      addr    = mark ? mark_addr[c/2] : lane.addr;
      bank    = addr[BANK_W-1:0];
      if (present) begin
        if (started_next && addr == origin_next) begin
          lapped_next = 1'b1;
        end
        if (!started_next) begin
          started_next = 1'b1;
          origin_next  = addr;
        end
        reached_next = addr;
      end
      request = '{
          valid: 1'b1,
          sweep: 1'b0,
          mark: mark,
          fresh: !lapped_next,
          row: addr[SYM_ADDR_W-1:BANK_W],
          sample : lane.sample,
          sym: mark ? mark_sym[c/2] : lane.sym
      };
      if (present) begin
        if (!steer_request[bank].valid) begin
          steer_request[bank] = request;
        end else begin
          steer_pending[slot]      = request;
          steer_pending_bank[slot] = bank;
          slot                     = 1'b1;
        end
      end
    end

    if (phase_q == PHASE_SWEEP) begin
      for (int b = 0; b < PCIR_BANKS; b++) begin
        steer_request[b] = '{
            valid: ({sweep_row_q, BANK_W'(b)} < (ROW_W + BANK_W + 1)'(sym_samples)),
            sweep: 1'b1,
            mark: 1'b0,
            fresh: !sweep_reached[b],
            row: sweep_row_q[ROW_W-1:0],
            sample : '0,
            sym: last_sym_q + 1'b1
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      started_q <= 1'b0;
      lapped_q  <= 1'b0;
      origin_q  <= '0;
      reached_q <= '0;
    end else begin
      started_q <= started_next;
      lapped_q  <= lapped_next;
      origin_q  <= origin_next;
      reached_q <= reached_next;
    end
  end

  // BANK PIPELINE
  always_ff @(posedge clk) begin
    pending_q      <= steer_pending;
    pending_bank_q <= steer_pending_bank;
    write4_q       <= write_next;
    stage1_q       <= steer_request;
    stage2_q       <= stage1_q;
    stage3_q       <= stage2_q;

    if (!rst_n || clear || !enable) begin
      for (int b = 0; b < PCIR_BANKS; b++) begin
        stage1_q[b].valid <= 1'b0;
        stage2_q[b].valid <= 1'b0;
        stage3_q[b].valid <= 1'b0;
      end
      for (int p = 0; p < PENDING_SLOTS; p++) begin
        pending_q[p].valid <= 1'b0;
      end
      write4_q <= '0;
    end
  end

  always_comb begin
    pipeline_busy = 1'b0;
    for (int b = 0; b < PCIR_BANKS; b++) begin
      if (stage1_q[b].valid || stage2_q[b].valid || stage3_q[b].valid || write4_q[b]) begin
        pipeline_busy = 1'b1;
      end
    end
  end

  // RAM READS
  always_comb begin
    for (int b = 0; b < PCIR_BANKS; b++) begin
      bank_read_enable[b] = enable ? stage1_q[b].valid : corr_read_enable[b];
      bank_read_row[b]    = enable ? stage1_q[b].row : corr_read_row[b];
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < PCIR_BANKS; b++) begin
      word3_q[b] <= word_t'(bank_read_data[b]);
    end
  end

  // The final pass writes a zero accumulator to every word never reached, so the correlator
  // reads the banks as they are.
  always_comb begin
    for (int b = 0; b < PCIR_BANKS; b++) begin
      corr_word[b] = bank_read_data[b][2*ACC_W-1:0];
    end
  end

  // COMMIT
  // Ripple chain, because the flow maps an add operator to a larger lookahead adder
  function automatic logic signed [SUM_W-1:0] commit_sum(logic signed [ACC_W-1:0] acc,
                                                         sample_t sample, logic negate);
    logic [SUM_W-1:0] augend;
    logic [SUM_W-1:0] addend;
    logic [SUM_W-1:0] sum;
    logic             carry;
    augend = SUM_W'(acc);
    addend = SUM_W'(sample) ^ {SUM_W{negate}};
    carry  = negate;
    for (int n = 0; n < SUM_W; n++) begin
      sum[n] = augend[n] ^ addend[n] ^ carry;
      carry  = (augend[n] & addend[n]) | (carry & (augend[n] ^ addend[n]));
    end
    return sum;
  endfunction

  function automatic logic above_limit(logic signed [SUM_W-1:0] sum);
    return !sum[SUM_W-1] && sum[ACC_W-1];
  endfunction

  function automatic logic below_limit(logic signed [SUM_W-1:0] sum);
    return sum[SUM_W-1] && (!sum[ACC_W-1] || sum[ACC_W-2:0] == '0);
  endfunction

  function automatic logic signed [ACC_W-1:0] clamp_acc(logic signed [SUM_W-1:0] sum);
    if (above_limit(sum)) begin
      return ACC_LIMIT;
    end
    if (below_limit(sum)) begin
      return -ACC_LIMIT;
    end
    return sum[ACC_W-1:0];
  endfunction

  function automatic logic out_of_range(logic signed [SUM_W-1:0] sum);
    return above_limit(sum) || below_limit(sum);
  endfunction

  word_t [PCIR_BANKS-1:0] word_next;
  logic  [PCIR_BANKS-1:0] clamp_next;
  logic  [PCIR_BANKS-1:0] eligible;  // stored sample belongs to the symbol before the request

  always_comb begin
    for (int b = 0; b < PCIR_BANKS; b++) begin
      word_t                   word;
      logic                    reached;
      logic        [TAG_W-1:0] previous_tag;
      decision_t               entry;
      trit_t                   weight;
      logic                    commit;
      logic                    dropped;
      logic signed [SUM_W-1:0] sum_i;
      logic signed [SUM_W-1:0] sum_q;
      word = word3_q[b];
      reached = !stage3_q[b].fresh;
      previous_tag = stage3_q[b].sym[TAG_W-1:0] - 1'b1;
      entry = decision_q[previous_tag];
      weight = (entry.valid && entry.user == stage3_q[b].sym) ? entry.weight : TRIT_ZERO;
      // The stale bit catches addresses passed over by a skip. The tag still matters in the final
      // pass, where lanes of symbol K + 1 written before dec_last hold the word.
      eligible[b] = reached && !stage3_q[b].mark && !word.stale && word.tag == previous_tag;
      commit = eligible[b] && weight != TRIT_ZERO;
      sum_i = commit_sum(word.i, word.sample.i, weight == TRIT_NEG);
      sum_q = commit_sum(word.q, word.sample.q, weight == TRIT_NEG);

      word_next[b] = word;
      word_next[b].spare = '0;
      if (!reached) begin
        word_next[b].i = '0;
        word_next[b].q = '0;
      end else if (commit) begin
        word_next[b].i = clamp_acc(sum_i);
        word_next[b].q = clamp_acc(sum_q);
      end
      if (stage3_q[b].mark) begin
        word_next[b].stale = 1'b1;
      end else if (!stage3_q[b].sweep) begin
        word_next[b].sample = stage3_q[b].sample;
        word_next[b].tag    = stage3_q[b].sym[TAG_W-1:0];
        word_next[b].stale  = 1'b0;
      end

      // Marks still in flight when dec_last is taken belong to symbols K - 1 to K + 1, so two tag
      // bits tell K + 1 apart. A dropped mark still writes a word never reached, to give it a zero
      // accumulator and a stale bit.
      dropped = stage3_q[b].mark && reached && last_seen &&
          stage3_q[b].sym[TAG_W-1:0] == last_sym_q[TAG_W-1:0] + 1'b1;
      write_next[b] = stage3_q[b].valid && !dropped;
      clamp_next[b] = stage3_q[b].valid && commit && (out_of_range(sum_i) || out_of_range(sum_q));
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < PCIR_BANKS; b++) begin
      row4_q[b]  <= stage3_q[b].row;
      word4_q[b] <= word_next[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_sat <= 1'b0;
    end else begin
      acc_sat <= enable && |clamp_next;
    end
  end

  // RAM WRITES
  always_comb begin
    for (int b = 0; b < PCIR_BANKS; b++) begin
      bank_write_enable[b] = write4_q[b];
      bank_write_row[b]    = row4_q[b];
      bank_write_data[b]   = word4_q[b];
    end
  end

  assign nonzero_syms = nonzero_count_q;

endmodule

// First-path engine shared by the preamble and STS CIRs.
module eu_fp
  import eu_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          eu_cir_if.fp     pre,
          eu_cir_if.fp     sts,
          eu_fp_res_if.fp  res,
          eu_csr_if.fp     csr,
          eu_fp_scan_if.fp scan    // stream scan, a unit of its own
);

  typedef enum logic [2:0] {
    FP_IDLE,
    FP_SETUP,
    FP_STREAM,
    FP_SEARCH,
    FP_RESULT
  } fp_state_e;

  fp_state_e state;
  logic      code_busy;  // a preamble job waits while the code sidelobe is formed

  // ARBITRATION
  logic      pre_grant;
  logic      sts_grant;
  logic      job_accept;

  eu_fp_arb u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .idle     (rst_n && state == FP_IDLE),
      .pre_valid(pre.job_valid && !code_busy),
      .sts_valid(sts.job_valid),
      .pre_grant(pre_grant),
      .sts_grant(sts_grant)
  );

  assign pre.job_ready = pre_grant;
  assign sts.job_ready = sts_grant;
  assign job_accept = (pre.job_valid && pre_grant) || (sts.job_valid && sts_grant);

  // JOB
  // The source is taken from the interface that won, and the job's own src
  // field is left to the checker.
  cir_src_e src;
  cir_len_t size;
  fp_cfg_t  cfg;
  cir_idx_t tail_start;

  always_ff @(posedge clk) begin
    if (job_accept) begin
      src  <= sts_grant ? CIR_STS : CIR_PRE;
      size <= sts_grant ? sts.job.size : pre.job.size;
      cfg  <= sts_grant ? sts.job.cfg : pre.job.cfg;
    end
  end

  // A tail start beyond the CIR is taken as 0, as the correlator orders its
  // blocks the same way.
  always_ff @(posedge clk) begin
    if (state == FP_SETUP) tail_start <= CIR_LEN_W'(cfg.tail_start) >= size ? '0 : cfg.tail_start;
  end

  // JOB VALUES
  localparam int unsigned WINDOW_W = CIR_LEN_W + 1;

  logic        [         3:0] size_log2;
  logic        [         3:0] tail_log2;
  cir_idx_t                   bound;
  cir_idx_t                   window_start;
  logic signed [WINDOW_W-1:0] window_base;
  cir_idx_t                   low_limit;

  always_comb begin
    size_log2 = '0;
    for (int b = 0; b < CIR_LEN_W; b++) if (size[b]) size_log2 = 4'(b);
  end

  assign window_base = WINDOW_W'(size) - WINDOW_W'(D0_SAMPLES) - WINDOW_W'(bound);

  always_ff @(posedge clk) begin
    if (state == FP_SETUP) begin
      tail_log2 <= cfg.tail_log2 > size_log2 ? size_log2 : cfg.tail_log2;
      if (src == CIR_PRE && cfg.bound > CIR_IDX_W'(FP_PRE_BOUND_MAX) &&
          size > CIR_LEN_W'(FP_MAP_TAPS))
        bound <= CIR_IDX_W'(FP_PRE_BOUND_MAX);
      else bound <= CIR_LEN_W'(cfg.bound) >= size ? CIR_IDX_W'(size - 1'b1) : cfg.bound;
    end
  end

  // Bound settles at the end of setup, so the window start follows in the first
  // stream cycle, one cycle ahead of the first tap at the classifier.
  logic search_wrap;  // the preamble window covers the whole CIR

  always_ff @(posedge clk) begin
    if (src == CIR_STS || window_base < 0) window_start <= '0;
    else window_start <= CIR_IDX_W'(window_base);
    search_wrap <= src == CIR_PRE && window_base <= 0;
  end

  // TAIL DIFFERENCE LAG
  // The preamble tail is differenced at 2 delta taps, which must fit eight
  // taps and half the tail.
  localparam int unsigned LAG_LOG2_MAX = 3;

  logic [DELTA_LOG2_W:0] lag_full;
  logic [           1:0] lag_log2;

  assign lag_full = (DELTA_LOG2_W + 1)'(csr.frame_cfg.delta_log2) + 1'b1;


  // FLOOR DISTANCE AND PULSE LEVEL
  // The preamble floor sits margin octaves under the worst code sidelobe. The
  // STS floor sits margin octaves over the noise, which holds the window sum
  // over 2^lev(M) for the polarity sidelobes of M pulses.
  localparam int unsigned SPREAD_W = 5;
  localparam int unsigned BLOCKS_W = STS_SEGS_W + STS_SEG_KCHIPS_W;
  localparam int unsigned DISTANCE_W = FP_LEVEL_W + 1;
  localparam int unsigned BLOCK_PULSES_LOG2 = 8;  // pulses of a 1,024-chip block at spacing 4

  logic                         code_valid;
  logic                         code_ideal;
  logic                         code_equal;
  logic        [  SPREAD_W-1:0] code_spread;
  logic        [  BLOCKS_W-1:0] sts_blocks;
  logic        [FP_LEVEL_W-1:0] pulses_full;
  logic        [FP_LEVEL_W-1:0] pulses_level;
  logic signed [DISTANCE_W-1:0] distance_full;
  logic                         floor_on;
  logic        [FP_LEVEL_W-1:0] floor_distance;

  eu_fp_code_sidelobe #(
      .SPREAD_W(SPREAD_W)
  ) u_code_sidelobe (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (csr.rx_start),
      .code    (csr.code),
      .code_len(csr.frame_cfg.code_len),
      .busy    (code_busy),
      .valid   (code_valid),
      .ideal   (code_ideal),
      .equal   (code_equal),
      .spread  (code_spread)
  );

  // COPY CANCELLATION
  // Only a code with one nonzero sidelobe value at every shift leaves the same
  // copy in every tap of a class. With any other code the tail mean of a class
  // would move each tap by an unrelated copy.
  logic copy_cancel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_log2    <= '0;
      copy_cancel <= 1'b0;
    end else if (src == CIR_PRE && lag_full <= (DELTA_LOG2_W + 1)'(LAG_LOG2_MAX) &&
                 lag_full < tail_log2) begin
      lag_log2    <= 2'(lag_full);
      copy_cancel <= code_valid && code_equal && !code_ideal;
    end else begin
      lag_log2    <= '0;
      copy_cancel <= 1'b0;
    end
  end

  assign sts_blocks = BLOCKS_W'(csr.sts_cfg.segs) * BLOCKS_W'(csr.sts_cfg.seg_kchips);

  always_comb begin
    pulses_full = '0;
    for (int b = 0; b < BLOCKS_W; b++) if (sts_blocks[b]) pulses_full = FP_LEVEL_W'(b);
    pulses_full = pulses_full + (csr.sts_cfg.spacing8 ? FP_LEVEL_W'(BLOCK_PULSES_LOG2 - 1) :
        FP_LEVEL_W'(BLOCK_PULSES_LOG2));
  end

  assign distance_full = DISTANCE_W'(code_spread) - DISTANCE_W'(cfg.floor_margin);

  always_ff @(posedge clk) begin
    if (state == FP_SETUP) begin
      pulses_level <= pulses_full;
      floor_on <= cfg.floor_margin != '0 && (src == CIR_STS || (code_valid && !code_ideal));
      floor_distance <= distance_full < 0 ? '0 : FP_LEVEL_W'(distance_full);
    end
  end

  // TAP STREAM
  logic     tap_valid;
  logic     tap_accept;
  logic     in_valid;
  cir_idx_t in_idx;
  tap_t     in_tap;
  logic     in_last;

  assign pre.tap_ready = state == FP_STREAM && src == CIR_PRE;
  assign sts.tap_ready = state == FP_STREAM && src == CIR_STS;
  assign tap_valid = src == CIR_STS ? sts.tap_valid : pre.tap_valid;
  assign tap_accept = state == FP_STREAM && tap_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= tap_accept;
  end

  always_ff @(posedge clk) begin
    in_idx  <= src == CIR_STS ? sts.tap_idx : pre.tap_idx;
    in_tap  <= src == CIR_STS ? sts.tap : pre.tap;
    in_last <= src == CIR_STS ? sts.tap_last : pre.tap_last;
  end

  // SCAN
  // The scan is cleared in the setup cycle rather than at the accept, so no
  // port of the stream unit follows the job handshake in the same cycle.
  assign scan.clear          = state == FP_SETUP;
  assign scan.size           = size;
  assign scan.cyclic         = src == CIR_PRE;
  assign scan.tail_start     = tail_start;
  assign scan.tail_log2      = tail_log2;
  assign scan.lag_log2       = lag_log2;
  assign scan.copy_cancel    = copy_cancel;
  assign scan.window_start   = window_start;
  assign scan.thresh_mult    = cfg.thresh_mult;
  assign scan.side_on        = src == CIR_STS;
  assign scan.pulses_level   = pulses_level;
  assign scan.sidelobe_shift = cfg.sidelobe_shift;
  assign scan.in_valid       = in_valid;
  assign scan.in_idx         = in_idx;
  assign scan.in_tap         = in_tap;
  assign scan.in_last        = in_last;
  assign scan.read_tap       = src == CIR_STS ? sts.rd_data : pre.rd_data;

  // FLOOR
  logic                   floor_done;
  logic [FP_MAP_TAPS-1:0] floor_pass;

  eu_fp_floor u_floor (
      .clk         (clk),
      .rst_n       (rst_n),
      .floor_on    (floor_on),
      .noise_floor (src == CIR_STS),
      .distance    (floor_distance),
      .margin      (cfg.floor_margin),
      .noise       (scan.noise),
      .write       (scan.level_valid),
      .write_slot  (scan.level_slot),
      .write_level (scan.level),
      .thresh_level(scan.thresh_level),
      .check       (scan.done),
      .peak_power  (scan.peak_valid ? scan.peak_power : '0),
      .done        (floor_done),
      .pass        (floor_pass)
  );

  // PEAK AND SEARCH LIMIT
  logic                       search_start;
  cir_idx_t                   peak;
  logic signed [WINDOW_W-1:0] reach;

  assign reach = WINDOW_W'(peak) - WINDOW_W'(bound);

  // The peak settles a cycle before the encoder starts, so the limit is
  // registered and the wrap adds no stage.
  always_ff @(posedge clk) begin
    if (search_wrap && reach < 0) low_limit <= CIR_IDX_W'(reach + WINDOW_W'(size));
    else if (reach < $signed(WINDOW_W'(window_start))) low_limit <= window_start;
    else low_limit <= CIR_IDX_W'(reach);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) search_start <= 1'b0;
    else search_start <= floor_done;
  end

  always_ff @(posedge clk) begin
    if (scan.done) begin
      peak                  <= scan.peak_valid ? scan.peak_idx : window_start;
      res.result.src        <= src;
      res.result.peak_idx   <= scan.peak_valid ? scan.peak_idx : window_start;
      res.result.peak_power <= scan.peak_valid ? scan.peak_power : '0;
      res.result.noise      <= scan.noise;
    end
  end

  // PRIORITY ENCODER
  logic     first_done;
  logic     found;
  cir_idx_t first;

  eu_fp_prienc u_prienc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (search_start),
      .crossings (scan.crossings),
      .floor_pass(floor_pass),
      .low_limit (low_limit),
      .peak      (peak),
      .size      (size),
      .wrap      (search_wrap),
      .done      (first_done),
      .found     (found),
      .first     (first)
  );

  // NEIGHBOURHOOD
  logic     rd_valid;
  logic     rd_ready;
  cir_idx_t rd_addr;
  logic     rd_data_valid;
  logic     top_done;
  cir_idx_t top;
  power_t   power_before;
  power_t   power_top;
  power_t   power_after;

  assign pre.rd_valid = rd_valid && src == CIR_PRE;
  assign sts.rd_valid = rd_valid && src == CIR_STS;
  assign pre.rd_addr = rd_addr;
  assign sts.rd_addr = rd_addr;
  assign rd_ready = src == CIR_STS ? sts.rd_ready : pre.rd_ready;
  assign rd_data_valid = src == CIR_STS ? sts.rd_data_valid : pre.rd_data_valid;

  eu_fp_nbr u_nbr (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (first_done),
      .first             (first),
      .peak              (peak),
      .size              (size),
      .cyclic            (src == CIR_PRE),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd_addr           (rd_addr),
      .rd_data_valid     (rd_data_valid),
      .power_request     (scan.read_valid),
      .power_request_slot(scan.read_slot),
      .power_request_idx (scan.read_idx),
      .slot_valid        (scan.read_power_valid),
      .slot_power        (scan.read_power),
      .slot              (scan.read_power_slot),
      .done              (top_done),
      .top               (top),
      .power_before      (power_before),
      .power_top         (power_top),
      .power_after       (power_after)
  );

  always_ff @(posedge clk) begin
    if (first_done) res.result.found <= found;
    if (top_done) res.result.fp_power <= power_top;
  end

  // INTERPOLATION
  logic    interp_done;
  fp_idx_t first_path;

  eu_fp_interp u_interp (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (top_done),
      .top         (top),
      .power_before(power_before),
      .power_top   (power_top),
      .power_after (power_after),
      .size        (size),
      .cyclic      (src == CIR_PRE),
      .done        (interp_done),
      .first_path  (first_path)
  );

  assign res.result.first_path = first_path;

  // CONTROL
  logic stream_end;

  assign stream_end = tap_accept && (src == CIR_STS ? sts.tap_last : pre.tap_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FP_IDLE;
    end else begin
      case (state)
        FP_IDLE:   if (job_accept) state <= FP_SETUP;
        FP_SETUP:  state <= FP_STREAM;
        FP_STREAM: if (stream_end) state <= FP_SEARCH;
        FP_SEARCH: if (interp_done) state <= FP_RESULT;
        default:   state <= FP_IDLE;
      endcase
    end
  end

  // RESULT
  assign res.valid = state == FP_RESULT;
  assign pre.job_done = res.valid && src == CIR_PRE;
  assign sts.job_done = res.valid && src == CIR_STS;
  assign csr.pre_fp_valid = pre.job_done;
  assign csr.pre_fp = res.result;

endmodule

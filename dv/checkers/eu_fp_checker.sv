// Handshake, ordering and result-bound properties of the first-path engine.
module eu_fp_checker
  import eu_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic       [          1:0] job_valid,
    input logic       [          1:0] job_ready,
    input fp_job_t    [          1:0] job,
    input logic       [          1:0] job_done,
    input logic       [          1:0] tap_valid,
    input logic       [          1:0] tap_ready,
    input cir_idx_t   [          1:0] tap_idx,
    input tap_t       [          1:0] tap,
    input logic       [          1:0] tap_last,
    input logic       [          1:0] rd_valid,
    input logic       [          1:0] rd_ready,
    input cir_idx_t   [          1:0] rd_addr,
    input logic       [          1:0] rd_data_valid,
    input logic                       res_valid,
    input fp_result_t                 res_result,
    input logic                       pre_fp_valid,
    input fp_result_t                 pre_fp,
    input logic                       code_busy,
    input logic                       code_start,
    input logic                       code_part_valid,
    input logic                       code_corr_valid,
    input logic                       code_sweep_end,
    input logic                       code_square_valid,
    input logic                       code_gap_valid,
    input logic                       code_valid,
    input cir_src_e                   job_src,
    input cir_len_t                   job_size,
    input logic       [          3:0] tail_log2,          // clamped to the CIR size
    input logic       [          1:0] lag_log2,
    input logic                       copy_cancel,
    input logic                       scan_valid,         // tap to the stream unit
    input logic                       read_valid,         // neighbourhood tap to the stream unit
    input logic       [FP_SLOT_W-1:0] read_slot,
    input cir_idx_t                   read_idx,
    input cir_idx_t                   read_first          // f0 of the reads
);

  localparam int unsigned AGE_W = 16;
  localparam int unsigned RUNS_MAX = 3;  // index runs the sidelobe guard can follow
  localparam int unsigned UNITS_W = FP_IDX_W + 2;

  // JOB IN FLIGHT
  logic     [1:0] job_accept;
  logic           in_flight;
  cir_src_e       flight_src;
  cir_len_t       flight_size;
  cir_idx_t       flight_bound;
  cir_idx_t       flight_tail_start;
  logic     [3:0] flight_tail_log2;
  logic     [3:0] flight_shift;

  assign job_accept = job_valid & job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
    end else if (|job_accept) begin
      in_flight <= 1'b1;
      flight_src <= job_accept[1] ? CIR_STS : CIR_PRE;
      flight_size <= job_accept[1] ? job[1].size : job[0].size;
      flight_bound <= job_accept[1] ? job[1].cfg.bound : job[0].cfg.bound;
      flight_tail_start <= job_accept[1] ? job[1].cfg.tail_start : job[0].cfg.tail_start;
      flight_tail_log2 <= job_accept[1] ? job[1].cfg.tail_log2 : job[0].cfg.tail_log2;
      flight_shift <= job_accept[1] ? job[1].cfg.sidelobe_shift : job[0].cfg.sidelobe_shift;
    end else if (res_valid) begin
      in_flight <= 1'b0;
    end
  end

  // ARRIVAL ORDER
  logic [AGE_W-1:0] age[2];

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n || !job_valid[s] || job_accept[s] || (s == 0 && code_busy)) age[s] <= '0;
      else if (age[s] != '1) age[s] <= age[s] + 1'b1;
    end
  end

  // TAIL ORDER
  logic [1:0] beyond_tail;
  logic [1:0] tail_violation;

  function automatic logic in_tail(cir_idx_t tail_start, logic [3:0] tail_log2, cir_len_t size,
                                   cir_idx_t idx);
    int distance;
    int length;
    int size_log2;
    size_log2 = 0;
    while ((2 << size_log2) <= int'(size)) size_log2++;
    length   = 1 << ((int'(tail_log2) < size_log2) ? int'(tail_log2) : size_log2);
    distance = int'(idx) - (int'(tail_start) < int'(size) ? int'(tail_start) : 0);
    if (distance < 0) distance += int'(size);
    return distance >= 0 && distance < length;
  endfunction

  // The tail test runs in the clocked process, and the property checks the
  // registered flag a cycle later.
  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n || job_accept[s]) begin
        beyond_tail[s]    <= 1'b0;
        tail_violation[s] <= 1'b0;
      end else if (tap_valid[s] && tap_ready[s]) begin
        if (in_tail(flight_tail_start, flight_tail_log2, flight_size, tap_idx[s])) begin
          if (beyond_tail[s]) tail_violation[s] <= 1'b1;
        end else begin
          beyond_tail[s] <= 1'b1;
        end
      end
    end
  end

  // INDEX RUNS
  // A run is a sequence of taps whose indices step by one modulo N. With the
  // guard on, a stream may hold at most RUNS_MAX of them.
  logic     [1:0] runs_seen     [2];
  cir_idx_t       run_next      [2];
  logic     [1:0] run_violation;

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n || job_accept[s]) begin
        runs_seen[s]     <= '0;
        run_violation[s] <= 1'b0;
      end else if (tap_valid[s] && tap_ready[s]) begin
        if (runs_seen[s] == '0 || tap_idx[s] != run_next[s]) begin
          if (runs_seen[s] == 2'(RUNS_MAX)) run_violation[s] <= flight_shift != '0;
          else runs_seen[s] <= runs_seen[s] + 1'b1;
        end
        run_next[s] <= CIR_LEN_W'(tap_idx[s]) == flight_size - 1'b1 ? '0 : tap_idx[s] + 1'b1;
      end
    end
  end

  // PREAMBLE TAIL ORDER
  // The tail difference takes the tap a lag back in the stream as the tap a
  // lag back in index, so the preamble tail must come in index order.
  logic tail_step_violation;

  always_ff @(posedge clk) begin
    if (!rst_n || job_accept[0]) tail_step_violation <= 1'b0;
    else if (tap_valid[0] && tap_ready[0] && runs_seen[0] != '0 && tap_idx[0] != run_next[0] &&
             in_tail(
            flight_tail_start, flight_tail_log2, flight_size, tap_idx[0]
        ))
      tail_step_violation <= 1'b1;
  end

  // OUTSTANDING READS
  logic [3:0] outstanding[2];

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n) outstanding[s] <= '0;
      else outstanding[s] <= outstanding[s] + 4'(rd_valid[s] && rd_ready[s]) - 4'(rd_data_valid[s]);
    end
  end

  // READ ADDRESSES
  cir_idx_t read_expected;

  always_comb begin
    int address;
    address = int'(read_first) + int'(read_slot) - 1;
    if (address < 0) address += int'(job_size);
    if (address >= int'(job_size)) address -= int'(job_size);
    read_expected = CIR_IDX_W'(address);
  end

  // FIRST-PATH BOUNDS
  // Distance from half a sample after the peak back to the first path, in
  // units, unwrapped over the cyclic preamble CIR.
  logic signed [UNITS_W-1:0] back_distance;
  logic        [UNITS_W-1:0] back_limit;
  cir_idx_t                  clamped_bound;

  assign clamped_bound = flight_src == CIR_PRE && flight_size > CIR_LEN_W'(FP_MAP_TAPS) &&
      flight_bound > CIR_IDX_W'(FP_PRE_BOUND_MAX) ? CIR_IDX_W'(FP_PRE_BOUND_MAX) :
      CIR_LEN_W'(flight_bound) >= flight_size ? CIR_IDX_W'(flight_size - 1'b1) : flight_bound;

  always_comb begin
    back_distance = $signed(UNITS_W'({res_result.peak_idx, FRAC_W'(0)})) + UNITS_W'(32) -
        $signed(UNITS_W'(res_result.first_path));
    if (back_distance < 0 && flight_src == CIR_PRE)
      back_distance = back_distance + $signed(UNITS_W'({flight_size, FRAC_W'(0)}));
    back_limit = UNITS_W'({clamped_bound, FRAC_W'(0)}) + UNITS_W'(64);
  end

  // PROPERTIES
  for (genvar s = 0; s < 2; s++) begin : g_source
    a_job_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[s] && !job_ready[s] |=> job_valid[s] && $stable(
        job[s]
    ));

    a_job_src :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_accept[s] |-> job[s].src == cir_src_e'(s));

    a_job_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_accept[s] |-> job[s].size != '0 && job[s].size <= CIR_LEN_W'(CIR_TAPS_MAX));

    a_tap_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        tap_valid[s] && !tap_ready[s] |=> tap_valid[s] && $stable(
        tap_idx[s]
    ) && $stable(
        tap[s]
    ) && $stable(
        tap_last[s]
    ));

    a_tap_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        tap_ready[s] |-> in_flight && flight_src == cir_src_e'(s));

    a_tap_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        tap_valid[s] && tap_ready[s] |-> CIR_LEN_W'(tap_idx[s]) < flight_size);

    a_tail_first :
    assert property (@(posedge clk) disable iff (!rst_n) !tail_violation[s]);

    a_index_runs :
    assert property (@(posedge clk) disable iff (!rst_n) !run_violation[s]);

    a_read_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[s] && !rd_ready[s] |=> rd_valid[s] && $stable(
        rd_addr[s]
    ));

    a_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[s] |-> in_flight && flight_src == cir_src_e'(s) &&
        CIR_LEN_W'(rd_addr[s]) < flight_size);

    a_read_answer :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid[s] |-> outstanding[s] != '0 || (rd_valid[s] && rd_ready[s]));

    a_done_with_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_done[s] == (res_valid && res_result.src == cir_src_e'(s)));
  end

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) |job_accept |-> !in_flight);

  // A preamble job waits for the code sidelobe and counts as offered once it is known.
  a_code_wait :
  assert property (@(posedge clk) disable iff (!rst_n) job_accept[0] |-> !code_busy);

  // A start drops every stage an earlier sidelobe sweep left behind the stepping.
  a_code_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_start |=> !(code_part_valid || code_corr_valid || code_sweep_end || code_square_valid ||
      code_gap_valid || code_valid));

  a_single_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(&job_accept));

  a_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_accept[1] |-> !job_valid[0] || age[0] < age[1]);

  a_arrival_order_sts :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_accept[0] |-> !job_valid[1] || age[1] <= age[0]);

  a_pre_tail_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !tail_step_violation);

  // Every class of the copy cancellation holds at least two tail taps.
  a_copy_classes :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_valid && copy_cancel |-> job_src == CIR_PRE && lag_log2 != '0 && 4'(lag_log2) < tail_log2);

  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_idx == read_expected);

  a_result_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> in_flight && res_result.src == flight_src);

  a_result_single :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |=> !res_valid);

  a_result_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> CIR_LEN_W'(res_result.peak_idx) < flight_size &&
      (UNITS_W)'(res_result.first_path) < UNITS_W'({flight_size, FRAC_W'(0)}));

  a_result_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> back_distance >= 0 && $unsigned(
      back_distance
  ) <= back_limit);

  a_register_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_fp_valid == (res_valid && res_result.src == CIR_PRE) &&
      (!pre_fp_valid || pre_fp == res_result));

endmodule

bind eu_fp eu_fp_checker u_eu_fp_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_valid        ({sts.job_valid, pre.job_valid}),
    .job_ready        ({sts.job_ready, pre.job_ready}),
    .job              ({sts.job, pre.job}),
    .job_done         ({sts.job_done, pre.job_done}),
    .tap_valid        ({sts.tap_valid, pre.tap_valid}),
    .tap_ready        ({sts.tap_ready, pre.tap_ready}),
    .tap_idx          ({sts.tap_idx, pre.tap_idx}),
    .tap              ({sts.tap, pre.tap}),
    .tap_last         ({sts.tap_last, pre.tap_last}),
    .rd_valid         ({sts.rd_valid, pre.rd_valid}),
    .rd_ready         ({sts.rd_ready, pre.rd_ready}),
    .rd_addr          ({sts.rd_addr, pre.rd_addr}),
    .rd_data_valid    ({sts.rd_data_valid, pre.rd_data_valid}),
    .res_valid        (res.valid),
    .res_result       (res.result),
    .pre_fp_valid     (csr.pre_fp_valid),
    .pre_fp           (csr.pre_fp),
    .code_busy        (code_busy),
    .code_start       (csr.rx_start),
    .code_part_valid  (u_code_sidelobe.part_valid),
    .code_corr_valid  (u_code_sidelobe.corr_valid),
    .code_sweep_end   (u_code_sidelobe.sweep_end),
    .code_square_valid(u_code_sidelobe.square_valid),
    .code_gap_valid   (u_code_sidelobe.gap_valid),
    .code_valid       (code_valid),
    .job_src          (src),
    .job_size         (size),
    .tail_log2        (scan.tail_log2),
    .lag_log2         (scan.lag_log2),
    .copy_cancel      (scan.copy_cancel),
    .scan_valid       (scan.in_valid),
    .read_valid       (scan.read_valid),
    .read_slot        (scan.read_slot),
    .read_idx         (scan.read_idx),
    .read_first       (u_nbr.first_reg)
);

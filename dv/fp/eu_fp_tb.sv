// Flat-port wrapper of the first-path engine for its unit testbench.
module eu_fp_tb
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PREAMBLE SOURCE
    input  logic                    pre_job_valid,
    output logic                    pre_job_ready,
    input  logic                    pre_job_src,
    input  cir_len_t                pre_job_size,
    input  logic        [      7:0] pre_job_thresh_mult,
    input  logic        [      3:0] pre_job_sidelobe_shift,
    input  logic        [      3:0] pre_job_floor_margin,
    input  cir_idx_t                pre_job_bound,
    input  cir_idx_t                pre_job_tail_start,
    input  logic        [      3:0] pre_job_tail_log2,
    output logic                    pre_job_done,
    input  logic                    pre_tap_valid,
    output logic                    pre_tap_ready,
    input  cir_idx_t                pre_tap_idx,
    input  logic signed [TAP_W-1:0] pre_tap_i,
    input  logic signed [TAP_W-1:0] pre_tap_q,
    input  logic                    pre_tap_last,
    output logic                    pre_rd_valid,
    input  logic                    pre_rd_ready,
    output cir_idx_t                pre_rd_addr,
    input  logic                    pre_rd_data_valid,
    input  logic signed [TAP_W-1:0] pre_rd_data_i,
    input  logic signed [TAP_W-1:0] pre_rd_data_q,

    // STS SOURCE
    input  logic                    sts_job_valid,
    output logic                    sts_job_ready,
    input  logic                    sts_job_src,
    input  cir_len_t                sts_job_size,
    input  logic        [      7:0] sts_job_thresh_mult,
    input  logic        [      3:0] sts_job_sidelobe_shift,
    input  logic        [      3:0] sts_job_floor_margin,
    input  cir_idx_t                sts_job_bound,
    input  cir_idx_t                sts_job_tail_start,
    input  logic        [      3:0] sts_job_tail_log2,
    output logic                    sts_job_done,
    input  logic                    sts_tap_valid,
    output logic                    sts_tap_ready,
    input  cir_idx_t                sts_tap_idx,
    input  logic signed [TAP_W-1:0] sts_tap_i,
    input  logic signed [TAP_W-1:0] sts_tap_q,
    input  logic                    sts_tap_last,
    output logic                    sts_rd_valid,
    input  logic                    sts_rd_ready,
    output cir_idx_t                sts_rd_addr,
    input  logic                    sts_rd_data_valid,
    input  logic signed [TAP_W-1:0] sts_rd_data_i,
    input  logic signed [TAP_W-1:0] sts_rd_data_q,

    // CODE AND STS LAYOUT
    input logic                               arm,
    input logic        [  2*CODE_LEN_MAX-1:0] code,
    input code_len_t                          code_len,
    input delta_log2_t                        delta_log2,
    input logic        [      STS_SEGS_W-1:0] sts_segs,
    input logic                               sts_spacing8,
    input logic        [STS_SEG_KCHIPS_W-1:0] sts_seg_kchips,

    // CODE SIDELOBE ALONE
    input  logic                           sidelobe_start,
    input  logic      [2*CODE_LEN_MAX-1:0] sidelobe_code,
    input  code_len_t                      sidelobe_code_len,
    output logic                           sidelobe_busy,
    output logic                           sidelobe_valid,
    output logic                           sidelobe_ideal,
    output logic      [               4:0] sidelobe_spread,

    // RESULTS
    output logic     res_valid,
    output logic     res_src,
    output logic     res_found,
    output fp_idx_t  res_first_path,
    output cir_idx_t res_peak_idx,
    output power_t   res_peak_power,
    output power_t   res_fp_power,
    output power_t   res_noise,
    output logic     csr_pre_fp_valid,
    output logic     csr_pre_fp_src,
    output logic     csr_pre_fp_found,
    output fp_idx_t  csr_pre_fp_first_path,
    output cir_idx_t csr_pre_fp_peak_idx,
    output power_t   csr_pre_fp_peak_power,
    output power_t   csr_pre_fp_fp_power,
    output power_t   csr_pre_fp_noise
);

  eu_cir_if pre ();
  eu_cir_if sts ();
  eu_fp_res_if res ();
  eu_csr_if csr ();
  eu_fp_scan_if scan ();

  // CODE AND STS LAYOUT
  always_comb begin
    csr.frame_cfg = '0;
    csr.frame_cfg.code_len = code_len;
    csr.frame_cfg.delta_log2 = delta_log2;
    csr.sts_cfg = '0;
    csr.sts_cfg.segs = sts_segs;
    csr.sts_cfg.spacing8 = sts_spacing8;
    csr.sts_cfg.seg_kchips = sts_seg_kchips;
  end

  assign csr.code = code;
  assign csr.rx_start = arm;

  // PREAMBLE SOURCE
  assign pre.job_valid = pre_job_valid;
  assign pre_job_ready = pre.job_ready;
  assign pre.job = '{
          src: cir_src_e'(pre_job_src),
          size: pre_job_size,
          cfg: '{
              thresh_mult: pre_job_thresh_mult,
              sidelobe_shift: pre_job_sidelobe_shift,
              floor_margin: pre_job_floor_margin,
              bound: pre_job_bound,
              tail_start: pre_job_tail_start,
              tail_log2: pre_job_tail_log2
          }
      };
  assign pre_job_done = pre.job_done;
  assign pre.tap_valid = pre_tap_valid;
  assign pre_tap_ready = pre.tap_ready;
  assign pre.tap_idx = pre_tap_idx;
  assign pre.tap = '{i: pre_tap_i, q: pre_tap_q};
  assign pre.tap_last = pre_tap_last;
  assign pre_rd_valid = pre.rd_valid;
  assign pre.rd_ready = pre_rd_ready;
  assign pre_rd_addr = pre.rd_addr;
  assign pre.rd_data_valid = pre_rd_data_valid;
  assign pre.rd_data = '{i: pre_rd_data_i, q: pre_rd_data_q};

  // STS SOURCE
  assign sts.job_valid = sts_job_valid;
  assign sts_job_ready = sts.job_ready;
  assign sts.job = '{
          src: cir_src_e'(sts_job_src),
          size: sts_job_size,
          cfg: '{
              thresh_mult: sts_job_thresh_mult,
              sidelobe_shift: sts_job_sidelobe_shift,
              floor_margin: sts_job_floor_margin,
              bound: sts_job_bound,
              tail_start: sts_job_tail_start,
              tail_log2: sts_job_tail_log2
          }
      };
  assign sts_job_done = sts.job_done;
  assign sts.tap_valid = sts_tap_valid;
  assign sts_tap_ready = sts.tap_ready;
  assign sts.tap_idx = sts_tap_idx;
  assign sts.tap = '{i: sts_tap_i, q: sts_tap_q};
  assign sts.tap_last = sts_tap_last;
  assign sts_rd_valid = sts.rd_valid;
  assign sts.rd_ready = sts_rd_ready;
  assign sts_rd_addr = sts.rd_addr;
  assign sts.rd_data_valid = sts_rd_data_valid;
  assign sts.rd_data = '{i: sts_rd_data_i, q: sts_rd_data_q};

  // RESULTS
  assign res_valid = res.valid;
  assign res_src = res.result.src;
  assign res_found = res.result.found;
  assign res_first_path = res.result.first_path;
  assign res_peak_idx = res.result.peak_idx;
  assign res_peak_power = res.result.peak_power;
  assign res_fp_power = res.result.fp_power;
  assign res_noise = res.result.noise;

  assign csr_pre_fp_valid = csr.pre_fp_valid;
  assign csr_pre_fp_src = csr.pre_fp.src;
  assign csr_pre_fp_found = csr.pre_fp.found;
  assign csr_pre_fp_first_path = csr.pre_fp.first_path;
  assign csr_pre_fp_peak_idx = csr.pre_fp.peak_idx;
  assign csr_pre_fp_peak_power = csr.pre_fp.peak_power;
  assign csr_pre_fp_fp_power = csr.pre_fp.fp_power;
  assign csr_pre_fp_noise = csr.pre_fp.noise;

  eu_fp dut (
      .clk  (clk),
      .rst_n(rst_n),
      .pre  (pre.fp),
      .sts  (sts.fp),
      .res  (res.fp),
      .csr  (csr.fp),
      .scan (scan.fp)
  );

  // A second sidelobe unit on its own ports, so a restart can land at any
  // distance from the end of an earlier sweep.
  eu_fp_code_sidelobe #(
      .SPREAD_W(5)
  ) u_code_sidelobe (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (sidelobe_start),
      .code    (sidelobe_code),
      .code_len(sidelobe_code_len),
      .busy    (sidelobe_busy),
      .valid   (sidelobe_valid),
      .ideal   (sidelobe_ideal),
      .equal   (),
      .spread  (sidelobe_spread)
  );

  eu_fp_stream u_fp_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .scan (scan.scan)
  );

endmodule

// STS timing of the frame timer, the STS correlator and its tap rings with flat ports for the unit testbench.
module eu_sts_corr_tb
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TIMER CONTROL
    input  logic                        arm,
    input  logic [      STS_SEGS_W-1:0] segs,
    input  logic                        spacing8,
    input  logic [STS_SEG_KCHIPS_W-1:0] seg_kchips,
    input  logic [       STS_GAP_W-1:0] gap0,
    input  logic [       STS_GAP_W-1:0] gap,
    input  logic [    STS_MARGIN_W-1:0] margin,
    input  logic                        set,
    input  logic                        begin_sts,
    input  logic                        halt,
    input  logic                        early_valid,
    input  logic [     CHIP_ADDR_W-1:0] early_chips,
    output logic                        sts_enable,
    output logic                        sts_end,

    // STREAM AND TIMEBASE
    input logic                           in_valid,
    input logic      [         LANES-1:0] in_lane_valid,
    input logic      [         LANES-1:0] in_skip,
    input sym_addr_t [         LANES-1:0] out_addr,
    input logic      [LANES*SAMPLE_W-1:0] out_i,
    input logic      [LANES*SAMPLE_W-1:0] out_q,

    // POLARITY SOURCE
    output logic gen_start,
    output logic gen_stop,
    output logic gen_ready,
    input  logic gen_valid,
    input  logic gen_pol,

    // FIRST-PATH ENGINE SIDE
    output logic                    job_valid,
    input  logic                    job_ready,
    output logic                    job_src,
    output cir_len_t                job_size,
    output logic        [      7:0] job_thresh_mult,
    output cir_idx_t                job_tail_start,
    output logic        [      3:0] job_tail_log2,
    input  logic                    job_done,
    output logic                    tap_valid,
    input  logic                    tap_ready,
    output cir_idx_t                tap_idx,
    output logic signed [TAP_W-1:0] tap_i,
    output logic signed [TAP_W-1:0] tap_q,
    output logic                    tap_last,
    input  logic                    rd_valid,
    output logic                    rd_ready,
    input  cir_idx_t                rd_addr,
    output logic                    rd_data_valid,
    output logic signed [TAP_W-1:0] rd_data_i,
    output logic signed [TAP_W-1:0] rd_data_q,
    input  logic        [      7:0] fp_thresh_mult,
    input  cir_idx_t                fp_tail_start,
    input  logic        [      3:0] fp_tail_log2,

    // TAP READS
    input  logic                            apb_req,
    input  logic        [STS_TAP_IDX_W-1:0] apb_addr,
    output logic                            apb_ack,
    output logic                            apb_err,
    output logic signed [    STS_TAP_W-1:0] apb_data_i,
    output logic signed [    STS_TAP_W-1:0] apb_data_q,
    input  logic                            relay_req,
    input  logic        [STS_TAP_IDX_W-1:0] relay_addr,
    output logic                            relay_ack,
    output logic                            relay_err,
    output logic signed [    STS_TAP_W-1:0] relay_data_i,
    output logic signed [    STS_TAP_W-1:0] relay_data_q,

    // RESULTS
    input  logic                     csr_abort,
    output logic                     sts_busy,
    output logic                     sts_sat,
    output logic                     ref_active,
    output logic                     ref_valid,
    output soft_t                    ref_re,
    output soft_t                    ref_im,
    output logic                     relay_sts_done,
    output logic  [   STS_POS_W-1:0] relay_lead,
    output logic  [STS_PULSES_W-1:0] relay_pulses,
    output logic                     relay_sts_sat
);

  eu_sts_time_if sts_time ();
  eu_frame_if frame ();
  eu_sts_if sts ();
  eu_cir_if cir ();
  eu_sts_rd_if apb_rd ();
  eu_sts_rd_if relay_rd ();
  eu_sts_ref_if sts_ref ();
  eu_relay_if relay ();
  eu_csr_if csr ();
  eu_sts_ring_if ring ();

  sts_cfg_t sts_cfg;

  assign sts_cfg = '{
          segs: segs,
          spacing8: spacing8,
          seg_kchips: seg_kchips,
          gap0: gap0,
          gap: gap,
          margin: margin
      };

  // TIMER
  eu_sfd_sts u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .arm          (arm),
      .sts_cfg      (sts_cfg),
      .set          (set),
      .begin_sts    (begin_sts),
      .halt         (halt),
      .sts_enable   (sts_enable),
      .sts_end      (sts_end),
      .early_valid  (early_valid),
      .early_chips  (early_chips),
      .in_valid     (in_valid),
      .in_lane_valid(in_lane_valid),
      .in_skip      (in_skip),
      .out_addr     (out_addr),
      .sts_time     (sts_time.timer)
  );

  // TIMEBASE SAMPLES
  always_comb begin
    frame.valid      = 1'b1;
    frame.lane_valid = '0;
    frame.addr       = out_addr;
    frame.sym_start  = '0;
    frame.sym_count  = '0;
    frame.detect     = 1'b0;
    frame.state      = RX_STS;
    frame.dec_valid  = 1'b0;
    frame.dec_sym    = '0;
    frame.dec        = TRIT_ZERO;
    frame.dec_last   = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      frame.sample[l].i = out_i[l*SAMPLE_W+:SAMPLE_W];
      frame.sample[l].q = out_q[l*SAMPLE_W+:SAMPLE_W];
    end
  end

  // CSR
  always_comb begin
    csr.frame_cfg = '0;
    csr.sts_cfg = sts_cfg;
    csr.abort = csr_abort;
    csr.fp_sts_cfg = '{
        thresh_mult: fp_thresh_mult,
        sidelobe_shift: 4'd4,
        floor_margin: 4'd0,
        bound: cir_idx_t'(0),
        tail_start: fp_tail_start,
        tail_log2: fp_tail_log2
    };
  end

  // CORRELATOR
  eu_sts_corr u_corr (
      .clk     (clk),
      .rst_n   (rst_n),
      .frame   (frame.snk),
      .sts_time(sts_time.corr),
      .sts     (sts.user),
      .cir     (cir.src),
      .apb_rd  (apb_rd.corr),
      .relay_rd(relay_rd.corr),
      .sts_ref (sts_ref.corr),
      .relay   (relay.corr),
      .csr     (csr.sts_corr),
      .ring    (ring.corr)
  );

  eu_sts_corr_acc u_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .ring (ring.ring)
  );

  // POLARITY SOURCE
  assign gen_start       = sts.start;
  assign gen_stop        = sts.stop;
  assign gen_ready       = sts.ready;
  assign sts.valid       = gen_valid;
  assign sts.pol         = gen_pol;

  // FIRST-PATH ENGINE SIDE
  assign job_valid       = cir.job_valid;
  assign cir.job_ready   = job_ready;
  assign job_src         = cir.job.src;
  assign job_size        = cir.job.size;
  assign job_thresh_mult = cir.job.cfg.thresh_mult;
  assign job_tail_start  = cir.job.cfg.tail_start;
  assign job_tail_log2   = cir.job.cfg.tail_log2;
  assign cir.job_done    = job_done;
  assign tap_valid       = cir.tap_valid;
  assign cir.tap_ready   = tap_ready;
  assign tap_idx         = cir.tap_idx;
  assign tap_i           = cir.tap.i;
  assign tap_q           = cir.tap.q;
  assign tap_last        = cir.tap_last;
  assign cir.rd_valid    = rd_valid;
  assign rd_ready        = cir.rd_ready;
  assign cir.rd_addr     = rd_addr;
  assign rd_data_valid   = cir.rd_data_valid;
  assign rd_data_i       = cir.rd_data.i;
  assign rd_data_q       = cir.rd_data.q;

  // TAP READS
  assign apb_rd.req      = apb_req;
  assign apb_rd.addr     = apb_addr;
  assign apb_ack         = apb_rd.ack;
  assign apb_err         = apb_rd.err;
  assign apb_data_i      = apb_rd.data.i;
  assign apb_data_q      = apb_rd.data.q;
  assign relay_rd.req    = relay_req;
  assign relay_rd.addr   = relay_addr;
  assign relay_ack       = relay_rd.ack;
  assign relay_err       = relay_rd.err;
  assign relay_data_i    = relay_rd.data.i;
  assign relay_data_q    = relay_rd.data.q;

  // RESULTS
  assign sts_busy        = csr.sts_busy;
  assign sts_sat         = csr.sts_sat;
  assign ref_active      = sts_ref.active;
  assign ref_valid       = sts_ref.valid;
  assign ref_re          = sts_ref.re;
  assign ref_im          = sts_ref.im;
  assign relay_sts_done  = relay.sts_done;
  assign relay_lead      = relay.lead;
  assign relay_pulses    = relay.pulses;
  assign relay_sts_sat   = relay.sts_sat;

endmodule

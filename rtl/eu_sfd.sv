// SFD detector and frame timer of the receive path.
module eu_sfd
  import eu_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
           eu_stream_if.snk       stream,
           eu_acq_if.timer        acq,
           eu_frame_if.timer      frame,
           eu_rx_time_if.timer    rx_time,
           eu_front_ctrl_if.timer front_ctrl,
           eu_csr_if.timer        csr,
           eu_sts_time_if.timer   sts_time,
           eu_relay_if.timer      relay,
    output logic                  rx_en
);

  // CONTROL NETS
  logic      arm;
  logic      set;
  logic      enable;
  logic      drop;
  logic      clear;
  logic      hit;
  sym_cnt_t  hit_sym;
  logic      finishing;
  logic      start_valid;
  lane_t     start_lane;
  frac_t     start_phase;
  logic      start_gap;
  sym_cnt_t  start_count;
  rx_state_e state;
  logic      sts_enable;
  logic      sts_end;
  logic      sts_begin;
  logic      offset_hit;
  logic      offset_won;
  sym_cnt_t  offset_sym;
  sym_cnt_t  frame_count;

  // TIMEBASE
  eu_sfd_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm           (arm),
      .sym_samples   (csr.frame_cfg.sym_samples),
      .set           (set),
      .origin_addr   (acq.origin_addr),
      .in_valid      (stream.valid),
      .in_sample     (stream.sample),
      .in_lane_valid (stream.lane_valid),
      .in_skip       (stream.skip),
      .in_phase      (stream.phase),
      .out_valid     (frame.valid),
      .out_sample    (frame.sample),
      .out_lane_valid(frame.lane_valid),
      .out_addr      (frame.addr),
      .out_sym_start (frame.sym_start),
      .out_sym_count (frame.sym_count),
      .out_detect    (frame.detect),
      .start_valid   (start_valid),
      .start_lane    (start_lane),
      .start_phase   (start_phase),
      .start_gap     (start_gap),
      .start_count   (start_count)
  );

  // SFD SEARCH PER CHIP OFFSET
  logic [SFD_OFFSET_W-1:0] offset_chips;

  eu_sfd_offset u_offset (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm        (arm),
      .sfd_len    (csr.frame_cfg.sfd_len),
      .sfd_pattern(csr.sfd_pattern),
      .search_en  (csr.sfd_cfg.offset_en),
      .search_frac(csr.sfd_cfg.offset_frac),
      .sym_samples(csr.frame_cfg.sym_samples),
      .delta_log2 (csr.frame_cfg.delta_log2),
      .clear      (clear),
      .lane_valid (frame.lane_valid),
      .addr       (frame.addr),
      .sym_count  (frame.sym_count),
      .frame_state(frame.state),
      .pair_phase (acq.pair_phase),
      .y          (acq.corr_y),
      .noise      (acq.noise),
      .hit        (offset_hit),
      .hit_sym    (offset_sym),
      .hit_offset (offset_chips)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || set || arm) begin
      frame_count <= '0;
    end else if (start_valid) begin
      frame_count <= start_count;
    end
  end

  // SFD AND DECISIONS
  eu_sfd_detect u_detect (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm        (arm),
      .sfd_len    (csr.frame_cfg.sfd_len),
      .sfd_pattern(csr.sfd_pattern),
      .detect_frac(csr.sfd_cfg.detect_frac),
      .enable     (enable),
      .clear      (clear),
      .drop       (drop),
      .soft_valid (acq.soft_valid),
      .soft_sym   (acq.soft_sym),
      .soft_re    (acq.soft_re),
      .amplitude  (acq.amplitude),
      .offset_hit (offset_hit),
      .offset_sym (offset_sym),
      .frame_count(frame_count),
      .hit        (hit),
      .hit_sym    (hit_sym),
      .hit_offset (offset_won),
      .dec_valid  (frame.dec_valid),
      .dec_sym    (frame.dec_sym),
      .dec        (frame.dec),
      .dec_last   (frame.dec_last)
  );

  // BOUNDARY
  eu_sfd_boundary u_boundary (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .request      (hit && !drop),
      .req_count    (hit_sym + sym_cnt_t'(1)),
      .start_valid  (start_valid),
      .start_lane   (start_lane),
      .start_phase  (start_phase),
      .start_gap    (start_gap),
      .start_count  (start_count),
      .counter      (rx_time.counter),
      .finishing    (finishing),
      .boundary     (rx_time.boundary),
      .boundary_time(rx_time.boundary_time)
  );

  // RECEIVE STATE
  eu_sfd_ctrl u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_start    (csr.rx_start),
      .abort       (csr.abort),
      .pll_locked  (csr.pll_locked),
      .sfd_timeout (csr.sfd_cfg.sfd_timeout),
      .rx_window   (csr.sfd_cfg.rx_window),
      .tx_start    (rx_time.tx_start),
      .acq_detect  (acq.detect),
      .acq_lost    (acq.lost),
      .stream_valid(stream.valid),
      .hit         (hit),
      .finishing   (finishing),
      .start_valid (start_valid),
      .start_count (start_count),
      .sts_enable  (sts_enable),
      .sts_end     (sts_end),
      .arm         (arm),
      .set         (set),
      .enable      (enable),
      .drop        (drop),
      .clear       (clear),
      .sts_begin   (sts_begin),
      .state       (state),
      .frame_state (frame.state),
      .events      (csr.rx_evt),
      .search      (acq.search),
      .restart     (front_ctrl.restart),
      .agc_freeze  (front_ctrl.agc_freeze),
      .rx_frame    (rx_time.rx_frame),
      .rx_abort    (rx_time.rx_abort),
      .frame_end   (relay.frame_end),
      .frame_sfd   (relay.frame_sfd),
      .rx_en       (rx_en)
  );

  // STS TIMING
  eu_sfd_sts u_sts (
      .clk          (clk),
      .rst_n        (rst_n),
      .arm          (arm),
      .sts_cfg      (csr.sts_cfg),
      .set          (set),
      .begin_sts    (sts_begin),
      .halt         (drop && state == RX_STS),
      .sts_enable   (sts_enable),
      .sts_end      (sts_end),
      .early_valid  (acq.early_valid),
      .early_chips  (acq.early_chips),
      .in_valid     (stream.valid),
      .in_lane_valid(stream.lane_valid),
      .in_skip      (stream.skip),
      .out_addr     (frame.addr),
      .sts_time     (sts_time)
  );

  assign csr.rx_state = state;

  // The offset is held from the SFD until the next detection.
  logic [SFD_OFFSET_W:0] sfd_found;

  always_ff @(posedge clk) begin
    if (!rst_n || set || arm) begin
      sfd_found <= '0;
    end else if (hit && !drop && state == RX_PREAMBLE) begin
      sfd_found <= offset_won ? {1'b1, offset_chips} : '0;
    end
  end

  assign csr.sfd_offset       = sfd_found;
  assign relay.sfd_offset_hit = sfd_found[SFD_OFFSET_W];
  assign relay.sfd_offset     = sfd_found[SFD_OFFSET_W-1:0];
  assign relay.detect         = csr.rx_evt.detect;

endmodule

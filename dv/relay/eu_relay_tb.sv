// Flat-port wrapper of the relay checker for its unit testbench.
module eu_relay_tb
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FIRST-PATH RESULTS
    input logic     fp_valid,
    input logic     fp_src,
    input logic     fp_found,
    input fp_idx_t  fp_first_path,
    input cir_idx_t fp_peak_idx,
    input power_t   fp_peak_power,
    input power_t   fp_fp_power,
    input power_t   fp_noise,

    // FRAME
    input logic                                     boundary,
    input ts_t                                      boundary_time,
    input logic                                     rx_abort,
    input logic                                     sts_done,
    input logic        [             STS_POS_W-1:0] lead,
    input logic        [          STS_PULSES_W-1:0] pulses,
    input logic        [$clog2(ACC_SYMS_MAX+1)-1:0] acc_syms,
    input code_len_t                                code_len,
    input code_table_t                              code,
    input sym_len_t                                 sym_samples,
    input logic                                     spacing8,
    input logic        [                      15:0] rx_ant_dly,
    input logic                                     sfd_offset_hit,
    input logic        [          SFD_OFFSET_W-1:0] sfd_offset,
    input logic                                     detect,
    input logic                                     frame_end,
    input logic                                     frame_sfd,

    // TAP READS
    output logic                            rd_req,
    output logic        [STS_TAP_IDX_W-1:0] rd_addr,
    input  logic                            rd_ack,
    input  logic                            rd_err,
    input  logic signed [    STS_TAP_W-1:0] rd_data_i,
    input  logic signed [    STS_TAP_W-1:0] rd_data_q,

    // REGISTERS
    input  logic                        bus_sel,
    input  logic                        bus_write,
    input  logic      [REG_RANGE_W-1:0] bus_offset,
    input  apb_data_t                   bus_wdata,
    input  logic      [ APB_STRB_W-1:0] bus_strb,
    input  logic                        bus_locked,
    output logic                        bus_ready,
    output logic                        bus_err,
    output apb_data_t                   bus_rdata,

    output logic relay_busy,
    output logic relay_done
);

  eu_fp_res_if fp ();
  eu_rx_time_if rx_time ();
  eu_relay_if facts ();
  eu_sts_rd_if rd ();
  eu_reg_bus_if bus ();
  eu_csr_if csr ();

  assign fp.valid = fp_valid;
  assign fp.result = '{
          src: cir_src_e'(fp_src),
          found: fp_found,
          first_path: fp_first_path,
          peak_idx: fp_peak_idx,
          peak_power: fp_peak_power,
          fp_power: fp_fp_power,
          noise: fp_noise
      };

  assign rx_time.counter = '0;
  assign rx_time.boundary = boundary;
  assign rx_time.boundary_time = boundary_time;
  assign rx_time.rx_frame = 1'b0;
  assign rx_time.rx_abort = rx_abort;

  assign facts.acc_syms = acc_syms;
  assign facts.sts_done = sts_done;
  assign facts.lead = lead;
  assign facts.pulses = pulses;
  assign facts.sts_sat = 1'b0;
  assign facts.sfd_offset_hit = sfd_offset_hit;
  assign facts.sfd_offset = sfd_offset;
  assign facts.detect = detect;
  assign facts.frame_end = frame_end;
  assign facts.frame_sfd = frame_sfd;

  assign rd_req = rd.req;
  assign rd_addr = rd.addr;
  assign rd.ack = rd_ack;
  assign rd.err = rd_err;
  assign rd.data = '{i: rd_data_i, q: rd_data_q};

  assign bus.sel = bus_sel;
  assign bus.write = bus_write;
  assign bus.offset = bus_offset;
  assign bus.wdata = bus_wdata;
  assign bus.strb = bus_strb;
  assign bus.secure = 1'b1;
  assign bus.locked = bus_locked;
  assign bus_ready = bus.ready;
  assign bus_err = bus.err;
  assign bus_rdata = bus.rdata;

  assign csr.frame_cfg = '{
          code_len: code_len,
          delta_log2: 3'd1,
          sfd_len: '0,
          pre_syms: '0,
          sym_samples: sym_samples
      };
  assign csr.sts_cfg = '{
          segs: 3'd1,
          spacing8: spacing8,
          seg_kchips: 8'd1,
          gap0: 16'd256,
          gap: '0,
          margin: '0
      };
  assign csr.ts_cfg = '{tx_time: '0, tx_ant_dly: '0, rx_ant_dly: rx_ant_dly, tx_lead: '0};
  assign csr.code = code;
  assign relay_busy = csr.relay_busy;
  assign relay_done = csr.relay_done;

  eu_relay dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fp     (fp.snk),
      .rx_time(rx_time.snk),
      .facts  (facts.relay),
      .rd     (rd.user),
      .bus    (bus.unit),
      .csr    (csr.relay)
  );

endmodule

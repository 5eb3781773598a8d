// Flat-port wrapper of the carrier and timing loop for its unit testbench.
module eu_loop_tb
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACQUISITION AND FRAME TIMER
    input logic            restart,
    input logic            coarse_load,
    input nco_freq_t       coarse_freq,
    input soft_t           soft_re,
    input soft_t           soft_im,
    input soft_t           amplitude,
    input logic            frozen,
    input logic            detect,
    input logic      [2:0] state,
    input logic            dec_valid,
    input sym_cnt_t        dec_sym,
    input trit_t           dec,

    // STS CORRELATOR
    input logic  sts_active,
    input logic  sts_valid,
    input soft_t sts_re,
    input soft_t sts_im,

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
    input  drift_t                      drift_reg,
    input  sym_len_t                    sym_samples,
    input  logic                        spacing8,

    // OUTPUTS
    output nco_freq_t            fine_freq,
    output nco_freq_t            phase_step,
    output drift_t               drift,
    output logic                 loop_sat,
    output logic          [39:0] integrator,
    output clock_offset_t        clock_offset,
    output apb_data_t            status,
    output logic                 dropped,
    output logic                 fit_done
);

  eu_acq_if acq ();
  eu_frame_if frame ();
  eu_sts_ref_if sts_ref ();
  eu_front_ctrl_if front_ctrl ();
  eu_reg_bus_if bus ();
  eu_csr_if csr ();

  // STIMULUS
  assign acq.detect             = 1'b0;
  assign acq.origin_addr        = '0;
  assign acq.soft_valid         = 1'b0;
  assign acq.soft_sym           = '0;
  assign acq.soft_re            = soft_re;
  assign acq.soft_im            = soft_im;
  assign acq.amplitude          = amplitude;
  assign acq.frozen             = frozen;
  assign acq.early_valid        = 1'b0;
  assign acq.early_chips        = '0;

  assign frame.valid            = 1'b1;
  assign frame.sample           = '0;
  assign frame.lane_valid       = '1;
  assign frame.addr             = '0;
  assign frame.sym_start        = '0;
  assign frame.sym_count        = '0;
  assign frame.detect           = detect;
  assign frame.state            = rx_state_e'(state);
  assign frame.dec_valid        = dec_valid;
  assign frame.dec_sym          = dec_sym;
  assign frame.dec              = dec;
  assign frame.dec_last         = 1'b0;

  assign sts_ref.active         = sts_active;
  assign sts_ref.valid          = sts_valid;
  assign sts_ref.re             = sts_re;
  assign sts_ref.im             = sts_im;

  assign front_ctrl.restart     = restart;
  assign front_ctrl.agc_freeze  = 1'b0;
  assign front_ctrl.coarse_load = coarse_load;
  assign front_ctrl.coarse_freq = coarse_freq;

  assign bus.sel                = bus_sel;
  assign bus.write              = bus_write;
  assign bus.offset             = bus_offset;
  assign bus.wdata              = bus_wdata;
  assign bus.strb               = bus_strb;
  assign bus.secure             = 1'b1;
  assign bus.locked             = bus_locked;

  assign csr.frame_cfg          = '{sym_samples: sym_samples, default: '0};
  assign csr.sts_cfg            = '{spacing8: spacing8, default: '0};
  assign csr.front_cfg          = '{drift: drift_reg, default: '0};
  assign csr.abort              = 1'b0;

  eu_loop u_loop (
      .clk       (clk),
      .rst_n     (rst_n),
      .acq       (acq.snk),
      .frame     (frame.snk),
      .sts_ref   (sts_ref.loop),
      .front_ctrl(front_ctrl.loop),
      .bus       (bus.unit),
      .csr       (csr.loop)
  );

  // OBSERVATION
  assign bus_ready    = bus.ready;
  assign bus_err      = bus.err;
  assign bus_rdata    = bus.rdata;
  assign fine_freq    = front_ctrl.fine_freq;
  assign phase_step   = front_ctrl.phase_step;
  assign drift        = front_ctrl.drift;
  assign loop_sat     = csr.loop_sat;
  assign integrator   = u_loop.integrator;
  assign clock_offset = u_loop.clock_offset;
  assign status       = u_loop.status;
  assign dropped      = (u_loop.take_pre || u_loop.take_sts) && u_loop.cordic_busy && !u_loop.kill;
  assign fit_done     = u_loop.u_frame.fit_done;

endmodule

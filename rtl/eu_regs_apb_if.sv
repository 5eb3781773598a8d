// Decoded APB accesses from the register target to its register groups and unit ranges.
interface eu_regs_apb_if;
  import eu_pkg::*;
  import eu_regs_pkg::*;

  // SETUP PHASE, from the pins
  logic                       start;  // the setup phase is taken in this cycle
  apb_addr_t                  setup_addr;
  reg_sel_e                   setup_sel;

  // ACCESS PHASE, from the flops of the setup phase
  logic                       access;  // from the first access cycle until the answer
  logic                       write;
  apb_addr_t                  addr;
  apb_data_t                  wdata;
  logic      [APB_STRB_W-1:0] strb;
  logic                       secure;  // pprot[1] is zero
  reg_sel_e                   sel;

  // LOCAL REGISTERS
  logic                       reg_write;  // a legal write, taking effect in this cycle
  logic                       reg_read;  // a legal read, sampled in this cycle
  apb_data_t                  byte_mask;
  apb_data_t                  write_bits;  // wdata on the strobed lanes

  // LOCKS, sampled in the setup cycle
  logic                       frame_active;  // a frame or its CIR, STS or relay work is active
  logic                       tx_busy;
  logic                       round_active;
  logic                       locked;  // a frame or a round is active
  logic                       locked_now;  // the lock in this cycle, for STATUS

  // RESPONSES, read words are zero unless the group holds the address
  logic                       cfg_hit;  // setup_addr is a configuration word
  apb_data_t                  cfg_rdata;
  apb_data_t                  ctrl_rdata;
  apb_data_t                  status_rdata;
  logic                       tap_done;  // the tap answer is in this cycle
  logic                       tap_err;
  apb_data_t                  tap_rdata;

  modport target(
      output start, setup_addr, setup_sel,
      output access, write, addr, wdata, strb, secure, sel,
      output reg_write, reg_read, byte_mask, write_bits,
      output frame_active, tx_busy, round_active, locked, locked_now,
      input cfg_hit, cfg_rdata, ctrl_rdata, status_rdata, tap_done, tap_err, tap_rdata
  );
  modport cfg(
      input start, setup_addr, sel, reg_write, byte_mask, write_bits,
      output cfg_hit, cfg_rdata
  );
  modport ctrl(
      input sel, reg_write, reg_read, byte_mask, write_bits,
      input frame_active, tx_busy, round_active, locked,
      output ctrl_rdata
  );
  modport status(input sel, reg_write, byte_mask, write_bits, locked_now, output status_rdata);
  modport tap(input access, write, addr, sel, output tap_done, tap_err, tap_rdata);
  modport range(
      input start, setup_addr, setup_sel, write, wdata, strb, secure, frame_active, locked
  );
endinterface

// Forwarding of APB accesses to the register range of one unit.
module eu_regs_range
  import eu_pkg::*;
  import eu_regs_pkg::*;
#(
    parameter reg_sel_e  SEL             = SEL_NONE,
    parameter apb_addr_t BASE            = '0,
    parameter bit        FRAME_LOCK_ONLY = 1'b0       // the unit applies its own round lock
) (
           eu_regs_apb_if.range apb,
           eu_reg_bus_if.regs   bus,
    output logic                ready,
    output logic                err,
    output apb_data_t           rdata
);

  logic hit;

  assign hit = apb.sel == SEL;

  // ACCESS PHASE
  assign bus.sel = apb.access && hit;
  assign bus.write = apb.write;
  assign bus.offset = apb.addr[REG_RANGE_W-1:0] - BASE[REG_RANGE_W-1:0];
  assign bus.wdata = apb.wdata;
  assign bus.strb = apb.strb;
  assign bus.secure = apb.secure;
  assign bus.locked = FRAME_LOCK_ONLY ? apb.frame_active : apb.locked;

  // RESPONSE, zero outside the range
  assign ready = hit && bus.ready;
  assign err = hit && bus.err;
  assign rdata = hit ? bus.rdata : '0;

endmodule

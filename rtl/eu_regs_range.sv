// Forwarding of APB accesses to the register range of one unit.
module eu_regs_range
  import eu_pkg::*;
  import eu_regs_pkg::*;
#(
    parameter reg_sel_e  SEL             = SEL_NONE,
    parameter apb_addr_t BASE            = '0,
    parameter bit        FRAME_LOCK_ONLY = 1'b0       // the unit applies its own round lock
) (
    input  logic                clk,
    input  logic                rst_n,
           eu_regs_apb_if.range apb,
           eu_reg_bus_if.regs   bus,
    output logic                ready,
    output logic                err,
    output apb_data_t           rdata
);

  // ACCESS PHASE
  // The select is dropped at the edge after the unit's ready, so a unit
  // never sees one access twice.
  logic                   selected;
  logic [REG_RANGE_W-1:0] offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected <= 1'b0;
      offset   <= '0;
    end else if (apb.start) begin
      selected <= apb.setup_sel == SEL;
      offset   <= apb.setup_addr[REG_RANGE_W-1:0] - BASE[REG_RANGE_W-1:0];
    end else if (bus.ready) begin
      selected <= 1'b0;
    end
  end

  assign bus.sel = selected;
  assign bus.write = apb.write;
  assign bus.offset = offset;
  assign bus.wdata = apb.wdata;
  assign bus.strb = apb.strb;
  assign bus.secure = apb.secure;
  assign bus.locked = FRAME_LOCK_ONLY ? apb.frame_active : apb.locked;

  // RESPONSE, zero outside the range
  assign ready = selected && bus.ready;
  assign err = selected && bus.err;
  assign rdata = selected ? bus.rdata : '0;

endmodule

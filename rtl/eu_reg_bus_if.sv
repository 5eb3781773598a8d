// Register accesses forwarded from the APB target to a unit's own address range.
interface eu_reg_bus_if;
  import eu_pkg::*;

  // ACCESS PHASE
  logic                        sel;  // access phase to this range, held until ready
  logic                        write;
  logic      [REG_RANGE_W-1:0] offset;  // byte offset within the range
  apb_data_t                   wdata;
  logic      [ APB_STRB_W-1:0] strb;
  logic                        secure;  // pprot[1] is zero
  logic                        locked;  // a frame or its CIR work is active

  // RESPONSE, in the completing cycle; a write takes effect there unless err
  logic                        ready;
  logic                        err;
  apb_data_t                   rdata;

  modport regs(output sel, write, offset, wdata, strb, secure, locked, input ready, err, rdata);
  modport unit(input sel, write, offset, wdata, strb, secure, locked, output ready, err, rdata);
endinterface

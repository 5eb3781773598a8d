// Simulation model of the 32x46 register file macro, from the behaviour of the PDK's own model.
module fakeregfile_32x46 (
    input             rclk,
    input             ren_in,
    input      [ 4:0] raddr_in,
    output reg [45:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in
);

  reg [45:0] mem[0:31];

  integer word;

  // WRITE
  // An unknown enable or address leaves every word unknown.
  always @(posedge wclk) begin
    if ((^wen_in === 1'bx) || (^waddr_in === 1'bx)) begin
      for (word = 0; word < 32; word = word + 1) mem[word] <= {46{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // A read of the word written in the same cycle returns the old word. With
  // the enable low the data is unknown, which Verilator, having no unknown
  // value, gives as a new random word.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
`ifdef VERILATOR
      rdata_out <= 46'({$urandom, $urandom});
`else
      rdata_out <= {46{1'bx}};
`endif
    end
  end

endmodule

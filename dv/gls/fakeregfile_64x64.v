// Simulation model of the 64x64 register file macro, from the behaviour of the PDK's own model.
module fakeregfile_64x64 (
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] mem[0:63];

  integer word;

  // WRITE
  // An unknown enable or address leaves every word unknown.
  always @(posedge wclk) begin
    if ((^wen_in === 1'bx) || (^waddr_in === 1'bx)) begin
      for (word = 0; word < 64; word = word + 1) mem[word] <= {64{1'bx}};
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
      rdata_out <= 64'({$urandom, $urandom});
`else
      rdata_out <= {64{1'bx}};
`endif
    end
  end

endmodule

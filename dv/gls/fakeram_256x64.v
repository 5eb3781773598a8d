// Simulation model of the 256x64 single-port RAM macro, from the behaviour of the PDK's own model.
module fakeram_256x64 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 7:0] addr_in,
    input      [63:0] wd_in,
    output reg [63:0] rd_out
);

  reg [63:0] mem[0:255];

  integer word;

  // A write cycle also reads, and returns the old word of the written
  // address. With the enable low the data is unknown, which Verilator gives
  // as a new random word. An unknown write enable or address leaves every
  // word unknown.
  always @(posedge clk) begin
    if (ce_in) begin
      if ((^we_in === 1'bx) || (^addr_in === 1'bx)) begin
        for (word = 0; word < 256; word = word + 1) mem[word] <= {64{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
`ifdef VERILATOR
      rd_out <= {$urandom, $urandom};
`else
      rd_out <= {64{1'bx}};
`endif
    end
  end

endmodule

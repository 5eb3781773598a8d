// Single-port RAM, mapped to the ASAP7 single-port macro in synthesis.
module eu_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

`ifdef EU_ASAP7_MACROS
  // MACRO
  localparam int unsigned MACRO_W = 64;

  logic [MACRO_W-1:0] macro_read_data;

  if (DEPTH != 256 || WIDTH > MACRO_W) begin : g_bad_shape
    $error("eu_ram_sp: no single-port macro for this shape");
  end

  fakeram_256x64 u_macro (
      .clk    (clk),
      .ce_in  (enable),
      .we_in  (write_enable),
      .addr_in(addr),
      .wd_in  (MACRO_W'(write_data)),
      .rd_out (macro_read_data)
  );

  assign read_data = macro_read_data[WIDTH-1:0];
`else
  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] read_word;

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_enable) begin
        mem[addr] <= write_data;
      end else begin
        read_word <= mem[addr];
      end
    end
  end

`ifdef SYNTHESIS
  assign read_data = read_word;
`else
  // SCRAMBLED READ DATA
  // The macro makes its read data unknown after a cycle with the enable low
  // and returns the old word of the written address after a write. Neither
  // is a read, so simulation gives a new random word after both.
  logic             read_last;
  logic [WIDTH-1:0] noise;

  always_ff @(posedge clk) begin
    read_last <= enable && !write_enable;
    noise     <= WIDTH'({$urandom(), $urandom(), $urandom()});
  end

  assign read_data = read_last ? read_word : noise;
`endif
`endif

endmodule

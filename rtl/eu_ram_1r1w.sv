// One-read one-write RAM with bit write mask, mapped to the ASAP7 register file macro in synthesis.
module eu_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic [ WIDTH-1:0] write_mask,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

`ifdef EU_ASAP7_MACROS
  // MACRO
  localparam int unsigned MACRO_W = (DEPTH == 32) ? 46 : 64;

  logic [MACRO_W-1:0] macro_read_data;

  if (DEPTH == 128 && WIDTH <= MACRO_W) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_addr),
        .rdata_out(macro_read_data),
        .wen_in   (write_enable),
        .waddr_in (write_addr),
        .wdata_in (MACRO_W'(write_data)),
        .wmask_in (MACRO_W'(write_mask))
    );
  end else if (DEPTH == 64 && WIDTH <= MACRO_W) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_addr),
        .rdata_out(macro_read_data),
        .wen_in   (write_enable),
        .waddr_in (write_addr),
        .wdata_in (MACRO_W'(write_data)),
        .wmask_in (MACRO_W'(write_mask))
    );
  end else if (DEPTH == 32 && WIDTH <= MACRO_W) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_addr),
        .rdata_out(macro_read_data),
        .wen_in   (write_enable),
        .waddr_in (write_addr),
        .wdata_in (MACRO_W'(write_data)),
        .wmask_in (MACRO_W'(write_mask))
    );
  end else begin : g_bad_shape
    $error("eu_ram_1r1w: no register file macro for this shape");
  end

  assign read_data = macro_read_data[WIDTH-1:0];
`else
  // BEHAVIOURAL MODEL
  // A read of the address written in the same cycle returns the old word.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem[write_addr] <= (mem[write_addr] & ~write_mask) | (write_data & write_mask);
    end
  end

  logic [WIDTH-1:0] read_word;

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_word <= mem[read_addr];
    end
  end

`ifdef SYNTHESIS
  assign read_data = read_word;
`else
  // SCRAMBLED READ DATA
  // The macro's read data is unknown after every cycle with the read enable
  // low. Simulation gives a new random word there instead of the held one, so
  // a user that samples the data late fails in every test.
  logic             read_last;
  logic [WIDTH-1:0] noise;

  always_ff @(posedge clk) begin
    read_last <= read_enable;
    noise     <= WIDTH'({$urandom(), $urandom(), $urandom()});
  end

  assign read_data = read_last ? read_word : noise;
`endif
`endif

endmodule

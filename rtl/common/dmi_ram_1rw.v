// Single-port RAM wrapper with a registered read and no write mask.
module dmi_ram_1rw #(
    parameter DEPTH = 256,
    parameter WIDTH = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wdata,
    output wire [WIDTH-1:0]  rdata
);

  // Read data holds until the next read. A write returns no read data.
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
    if (en && !we) begin
      rdata_reg <= mem[addr];
    end
  end

  assign rdata = rdata_reg;

`ifndef SYNTHESIS
  // Unwritten rows and the first read hold unknown data
  integer row;
  integer bit_index;
  initial begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        mem[row][bit_index] = $random;
      end
    end
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      rdata_reg[bit_index] = $random;
    end
  end
`endif

endmodule

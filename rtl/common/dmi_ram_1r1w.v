// Two-port RAM wrapper with one registered read port and one write port.
module dmi_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [WIDTH-1:0]  rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;
  reg             collide_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_reg <= mem[rd_addr];
    end
    collide_reg <= rd_en && wr_en && (rd_addr == wr_addr);
  end

`ifdef SYNTHESIS
  assign rd_data = rd_data_reg;
`else
  // A read of the row written in the same cycle returns unknown data, so
  // simulation scrambles it and users must bypass.
  reg [WIDTH-1:0] scramble;
  integer bit_index;
  always @(posedge clk) begin
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      scramble[bit_index] <= $random;
    end
  end
  assign rd_data = collide_reg ? scramble : rd_data_reg;

  integer row;
  initial begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        mem[row][bit_index] = $random;
      end
    end
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      rd_data_reg[bit_index] = $random;
    end
    collide_reg = 1'b0;
  end
`endif

endmodule

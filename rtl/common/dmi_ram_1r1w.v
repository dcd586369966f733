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

`ifdef DMI_ASAP7_MACROS
  localparam BITS = DEPTH * WIDTH;
  localparam MACRO_W = (DEPTH == 64 || DEPTH == 128) ? 64 : (DEPTH <= 32) ? 46 : 0;
  localparam TILES = (MACRO_W == 0) ? 1 : (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = TILES * MACRO_W;
  localparam ROW_W = (MACRO_W == 46) ? 5 : ADDR_W;

  generate
    if (BITS <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end
      assign rd_data = rd_data_reg;
    end else if (MACRO_W == 0) begin : g_unsupported
      // No macro fits this shape, so elaboration stops here
      dmi_ram_shape_unsupported u_unsupported ();
    end else begin : g_macros
      wire [PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      wire [PAD_W-1:0] rd_data_pad;
      wire [ROW_W-1:0] rd_row;
      wire [ROW_W-1:0] wr_row;

      // Tables of fewer than 32 rows use the low rows of the 32-row macro
      if (ROW_W > ADDR_W) begin : g_row_pad
        assign rd_row = {{(ROW_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row = {{(ROW_W - ADDR_W) {1'b0}}, wr_addr};
      end else begin : g_row
        assign rd_row = rd_addr;
        assign wr_row = wr_addr;
      end

      genvar tile;
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(rd_data_pad[tile*MACRO_W+:MACRO_W]),
              .raddr_in (rd_row),
              .ren_in   (rd_en),
              .rclk     (clk),
              .wdata_in (wr_data_pad[tile*MACRO_W+:MACRO_W]),
              .waddr_in (wr_row),
              .wen_in   (wr_en),
              .wmask_in ({MACRO_W{1'b1}}),
              .wclk     (clk)
          );
        end else if (DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(rd_data_pad[tile*MACRO_W+:MACRO_W]),
              .raddr_in (rd_row),
              .ren_in   (rd_en),
              .rclk     (clk),
              .wdata_in (wr_data_pad[tile*MACRO_W+:MACRO_W]),
              .waddr_in (wr_row),
              .wen_in   (wr_en),
              .wmask_in ({MACRO_W{1'b1}}),
              .wclk     (clk)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(rd_data_pad[tile*MACRO_W+:MACRO_W]),
              .raddr_in (rd_row),
              .ren_in   (rd_en),
              .rclk     (clk),
              .wdata_in (wr_data_pad[tile*MACRO_W+:MACRO_W]),
              .waddr_in (wr_row),
              .wen_in   (wr_en),
              .wmask_in ({MACRO_W{1'b1}}),
              .wclk     (clk)
          );
        end
      end
      assign rd_data = rd_data_pad[WIDTH-1:0];
    end
  endgenerate
`else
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
  function random_bit;
    input dummy;
    reg [31:0] word;
    begin
      word = $random;
      random_bit = ^word ^ dummy;
    end
  endfunction

  // A read of the row written in the same cycle returns unknown data, so
  // simulation scrambles it and users must bypass.
  reg [WIDTH-1:0] scramble;
  integer bit_index;
  always @(posedge clk) begin
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      scramble[bit_index] <= random_bit(0);
    end
  end
  assign rd_data = collide_reg ? scramble : rd_data_reg;

  integer row;
  initial begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        mem[row][bit_index] = random_bit(0);
      end
    end
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      rd_data_reg[bit_index] = random_bit(0);
    end
    collide_reg = 1'b0;
  end
`endif

`endif

endmodule

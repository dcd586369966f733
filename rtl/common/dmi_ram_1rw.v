// Single-port RAM wrapper with a registered read and no write mask.
module dmi_ram_1rw #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef DMI_ASAP7_MACROS
  localparam BITS = DEPTH * WIDTH;
  localparam MACRO_W = (DEPTH == 256 && WIDTH % 256 == 0) ? 256 :
                       (DEPTH == 256 && WIDTH % 128 == 0) ? 128 :
                       (DEPTH == 256 && WIDTH % 64 == 0) ? 64 :
                       (DEPTH == 256) ? 32 :
                       (DEPTH == 128) ? 64 :
                       (DEPTH == 512) ? 8 : 0;
  localparam TILES = (MACRO_W == 0) ? 1 : (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = TILES * MACRO_W;

  generate
    if (BITS < 4096) begin : g_flops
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
    end else if (MACRO_W == 0) begin : g_unsupported
      // No macro fits this shape, so elaboration stops here
      dmi_ram_shape_unsupported u_unsupported ();
    end else begin : g_macros
      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      wire [PAD_W-1:0] rdata_pad;
      genvar tile;
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (DEPTH == 256 && MACRO_W == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W]),
              .addr_in(addr),
              .we_in  (we),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .clk    (clk),
              .ce_in  (en)
          );
        end else if (DEPTH == 256 && MACRO_W == 128) begin : g_256x128
          fakeram_256x128 u_macro (
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W]),
              .addr_in(addr),
              .we_in  (we),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .clk    (clk),
              .ce_in  (en)
          );
        end else if (DEPTH == 256 && MACRO_W == 64) begin : g_256x64
          fakeram_256x64 u_macro (
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W]),
              .addr_in(addr),
              .we_in  (we),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .clk    (clk),
              .ce_in  (en)
          );
        end else if (DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_macro (
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W]),
              .addr_in(addr),
              .we_in  (we),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .clk    (clk),
              .ce_in  (en)
          );
        end else if (DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W]),
              .addr_in(addr),
              .we_in  (we),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .clk    (clk),
              .ce_in  (en)
          );
        end else begin : g_512x8
          fakeram_512x8 u_macro (
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W]),
              .addr_in(addr),
              .we_in  (we),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .clk    (clk),
              .ce_in  (en)
          );
        end
      end
      assign rdata = rdata_pad[WIDTH-1:0];
    end
  endgenerate
`else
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
  function random_bit;
    input dummy;
    reg [31:0] word;
    begin
      word = $random;
      random_bit = ^word ^ dummy;
    end
  endfunction

  // Unwritten rows and the first read hold unknown data
  integer row;
  integer bit_index;
  initial begin
    for (row = 0; row < DEPTH; row = row + 1) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        mem[row][bit_index] = random_bit(0);
      end
    end
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      rdata_reg[bit_index] = random_bit(0);
    end
  end
`endif
`endif

endmodule

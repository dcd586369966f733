// L1I data array of eight half-line macros, with the fetch window of each way rotated in F1.
`include "dmi_defs.vh"

module dmi_ic_data (
    input wire clk,

    // FETCH READ
    input wire rd_en,
    input wire [`DMI_SET_W-1:0] rd_lower_set,
    input wire [`DMI_SET_W-1:0] rd_upper_set,
    input wire [4:0] rd_offset,  // window start in halfwords, held in F1
    output reg [`DMI_WAYS*`DMI_BLOCK_DATA_W-1:0] way_window,

    // REFILL WRITE
    input wire                        wr_en,
    input wire [      `DMI_WAY_W-1:0] wr_way,
    input wire                        wr_half,
    input wire [      `DMI_SET_W-1:0] wr_set,
    input wire [`DMI_HALF_LINE_W-1:0] wr_data
);

  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam WIN_W = `DMI_BLOCK_DATA_W;
  localparam WAYS = `DMI_WAYS;

  wire [WAYS*HALF_W-1:0] lower_data;
  wire [WAYS*HALF_W-1:0] upper_data;

  // MACROS
  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire lower_we = wr_en && (wr_way == w) && !wr_half;
      wire upper_we = wr_en && (wr_way == w) && wr_half;

      dmi_ram_1rw #(
          .DEPTH (1 << `DMI_SET_W),
          .WIDTH (HALF_W),
          .ADDR_W(`DMI_SET_W)
      ) u_lower (
          .clk  (clk),
          .en   (rd_en || lower_we),
          .we   (lower_we),
          .addr (lower_we ? wr_set : rd_lower_set),
          .wdata(wr_data),
          .rdata(lower_data[w*HALF_W+:HALF_W])
      );

      dmi_ram_1rw #(
          .DEPTH (1 << `DMI_SET_W),
          .WIDTH (HALF_W),
          .ADDR_W(`DMI_SET_W)
      ) u_upper (
          .clk  (clk),
          .en   (rd_en || upper_we),
          .we   (upper_we),
          .addr (upper_we ? wr_set : rd_upper_set),
          .wdata(wr_data),
          .rdata(upper_data[w*HALF_W+:HALF_W])
      );
    end
  endgenerate

  // WINDOW ROTATION
  // The lower macro was read at the next set when the window crosses a line,
  // so one rotation of {upper, lower} serves both cases.
  localparam HW = 16;

  reg     [2*HALF_W-1:0] line_view;
  reg     [         4:0] position;
  integer                i;
  integer                j;

  always @(*) begin
    for (i = 0; i < WAYS; i = i + 1) begin
      line_view = {upper_data[i*HALF_W+:HALF_W], lower_data[i*HALF_W+:HALF_W]};
      for (j = 0; j < WIN_W / HW; j = j + 1) begin
        position = rd_offset + j[4:0];
        way_window[i*WIN_W+j*HW+:HW] = line_view[position*HW+:HW];
      end
    end
  end

endmodule

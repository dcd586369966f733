// F2 window select from the L1I ways, the prefetch buffer or the uncached line buffers.
`include "dmi_defs.vh"

module dmi_ic_window (
    input  wire [                            4:0] f2_offset,
    input  wire                                   f2_cross_line,
    input  wire [`DMI_WAYS*`DMI_BLOCK_DATA_W-1:0] f2_window_reg,
    input  wire [                 `DMI_WAY_W-1:0] way_lo,
    input  wire [                 `DMI_WAY_W-1:0] way_hi,
    input  wire                                   pb_lo,
    input  wire                                   pb_hi,
    input  wire [         4*`DMI_HALF_LINE_W-1:0] pb_data,
    input  wire                                   uc_lo,
    input  wire                                   uc_hi,
    input  wire                                   uc_first_lo,
    input  wire                                   uc_first_hi,
    input  wire [         4*`DMI_HALF_LINE_W-1:0] uc_data,
    output reg  [          `DMI_BLOCK_DATA_W-1:0] pkt_data
);

  localparam WIN_W = `DMI_BLOCK_DATA_W;
  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam HW_W = 5;  // halfword offset in a line

  reg     [2*HALF_W-1:0] uc_view;
  reg     [ 2*WIN_W-1:0] uc_window;
  reg     [2*HALF_W-1:0] pb_view;
  reg     [ 2*WIN_W-1:0] pb_window;
  reg     [   WIN_W-1:0] window_lo;
  reg     [   WIN_W-1:0] window_hi;
  reg     [      HW_W:0] position;
  integer                k;
  integer                h;

  always @(*) begin
    for (k = 0; k < 2; k = k + 1) begin
      uc_view = uc_data[k*2*HALF_W+:2*HALF_W];
      for (h = 0; h < `DMI_BLOCK_HW; h = h + 1) begin
        position = {1'b0, f2_offset} + h[HW_W:0];
        uc_window[k*WIN_W+h*16+:16] = uc_view[position[HW_W-1:0]*16+:16];
      end
      pb_view = pb_data[k*2*HALF_W+:2*HALF_W];
      for (h = 0; h < `DMI_BLOCK_HW; h = h + 1) begin
        position = {1'b0, f2_offset} + h[HW_W:0];
        pb_window[k*WIN_W+h*16+:16] = pb_view[position[HW_W-1:0]*16+:16];
      end
    end
    window_lo = pb_lo ? pb_window[0+:WIN_W] :
        uc_lo ? uc_window[(uc_first_lo ? 0 : 1)*WIN_W+:WIN_W] :
        f2_window_reg[way_lo*WIN_W+:WIN_W];
    window_hi = pb_hi ? pb_window[WIN_W+:WIN_W] :
        uc_hi ? uc_window[(uc_first_hi ? 0 : 1)*WIN_W+:WIN_W] :
        f2_window_reg[way_hi*WIN_W+:WIN_W];
    for (h = 0; h < `DMI_BLOCK_HW; h = h + 1) begin
      position = {1'b0, f2_offset} + h[HW_W:0];
      if (f2_cross_line && position[HW_W]) begin
        pkt_data[h*16+:16] = window_hi[h*16+:16];
      end else begin
        pkt_data[h*16+:16] = window_lo[h*16+:16];
      end
    end
  end

endmodule

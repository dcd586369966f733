// L1I tag array split into even and odd sets, with the prefetch probe copy beside it.
`include "dmi_defs.vh"

module dmi_ic_tags (
    input wire clk,

    // FETCH READ
    input  wire                            rd_en,
    input  wire [          `DMI_SET_W-2:0] rd_even_row,
    input  wire [          `DMI_SET_W-2:0] rd_odd_row,
    output wire [`DMI_WAYS*`DMI_TAG_W-1:0] rd_even_tags,
    output wire [`DMI_WAYS*`DMI_TAG_W-1:0] rd_odd_tags,

    // PROBE READ OF THE COPY
    input  wire                            probe_en,
    input  wire [          `DMI_SET_W-2:0] probe_even_row,
    input  wire [          `DMI_SET_W-2:0] probe_odd_row,
    output wire [`DMI_WAYS*`DMI_TAG_W-1:0] probe_even_tags,
    output wire [`DMI_WAYS*`DMI_TAG_W-1:0] probe_odd_tags,

    // REFILL WRITE, BOTH COPIES
    input wire                  wr_en,
    input wire [`DMI_WAY_W-1:0] wr_way,
    input wire [`DMI_SET_W-1:0] wr_set,
    input wire [`DMI_TAG_W-1:0] wr_tag
);

  localparam ROW_W = `DMI_SET_W - 1;
  localparam ENTRY_W = 64;  // macro width, tag in the low bits
  localparam TAG_W = `DMI_TAG_W;
  localparam WAYS = `DMI_WAYS;

  wire [ENTRY_W-1:0] wr_entry = {{(ENTRY_W - TAG_W) {1'b0}}, wr_tag};
  wire [  ROW_W-1:0] wr_row = wr_set[`DMI_SET_W-1:1];
  wire               wr_odd = wr_set[0];

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire even_we = wr_en && (wr_way == w) && !wr_odd;
      wire odd_we = wr_en && (wr_way == w) && wr_odd;
      wire [ENTRY_W-1:0] even_entry;
      wire [ENTRY_W-1:0] odd_entry;
      wire [ENTRY_W-1:0] probe_even_entry;
      wire [ENTRY_W-1:0] probe_odd_entry;

      dmi_ram_1rw #(
          .DEPTH (1 << ROW_W),
          .WIDTH (ENTRY_W),
          .ADDR_W(ROW_W)
      ) u_even (
          .clk  (clk),
          .en   (rd_en || even_we),
          .we   (even_we),
          .addr (even_we ? wr_row : rd_even_row),
          .wdata(wr_entry),
          .rdata(even_entry)
      );

      dmi_ram_1rw #(
          .DEPTH (1 << ROW_W),
          .WIDTH (ENTRY_W),
          .ADDR_W(ROW_W)
      ) u_odd (
          .clk  (clk),
          .en   (rd_en || odd_we),
          .we   (odd_we),
          .addr (odd_we ? wr_row : rd_odd_row),
          .wdata(wr_entry),
          .rdata(odd_entry)
      );

      dmi_ram_1rw #(
          .DEPTH (1 << ROW_W),
          .WIDTH (ENTRY_W),
          .ADDR_W(ROW_W)
      ) u_probe_even (
          .clk  (clk),
          .en   (probe_en || even_we),
          .we   (even_we),
          .addr (even_we ? wr_row : probe_even_row),
          .wdata(wr_entry),
          .rdata(probe_even_entry)
      );

      dmi_ram_1rw #(
          .DEPTH (1 << ROW_W),
          .WIDTH (ENTRY_W),
          .ADDR_W(ROW_W)
      ) u_probe_odd (
          .clk  (clk),
          .en   (probe_en || odd_we),
          .we   (odd_we),
          .addr (odd_we ? wr_row : probe_odd_row),
          .wdata(wr_entry),
          .rdata(probe_odd_entry)
      );

      assign rd_even_tags[w*TAG_W+:TAG_W] = even_entry[TAG_W-1:0];
      assign rd_odd_tags[w*TAG_W+:TAG_W] = odd_entry[TAG_W-1:0];
      assign probe_even_tags[w*TAG_W+:TAG_W] = probe_even_entry[TAG_W-1:0];
      assign probe_odd_tags[w*TAG_W+:TAG_W] = probe_odd_entry[TAG_W-1:0];

      // Bits above the tag are written as zero and never read
      wire unused_high = |{even_entry[ENTRY_W-1:TAG_W], odd_entry[ENTRY_W-1:TAG_W],
                           probe_even_entry[ENTRY_W-1:TAG_W], probe_odd_entry[ENTRY_W-1:TAG_W]};
    end
  endgenerate

endmodule

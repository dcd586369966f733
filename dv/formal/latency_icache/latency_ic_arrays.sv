// Free-value models of the L1I valid, tag and data arrays for the latency proof.
`include "dmi_defs.vh"

// Every read returns a free value in every cycle. The latency harness
// constrains only the read launched by the tracked redirect, so these models
// cover every content the real arrays can hold. Writes are ignored.

module dmi_ic_valid (
    input wire clk,
    input wire rst,
    input wire fencei,

    // READ
    input  wire [`DMI_SET_W-1:0] rd_set_a,
    input  wire [`DMI_SET_W-1:0] rd_set_b,
    output wire [ `DMI_WAYS-1:0] rd_valid_a,
    output wire [ `DMI_WAYS-1:0] rd_valid_b,
    input  wire [`DMI_SET_W-1:0] rd_set_c,
    output wire [ `DMI_WAYS-1:0] rd_valid_c,

    // REFILL
    input wire                  clr_en,
    input wire [`DMI_SET_W-1:0] clr_set,
    input wire [`DMI_WAY_W-1:0] clr_way,
    input wire                  set_en,
    input wire [`DMI_SET_W-1:0] set_set,
    input wire [`DMI_WAY_W-1:0] set_way
);

  wire [`DMI_WAYS-1:0] free_a;  // left undriven, made free by setundef
  wire [`DMI_WAYS-1:0] free_b;
  wire [`DMI_WAYS-1:0] free_c;

  assign rd_valid_a = free_a;
  assign rd_valid_b = free_b;
  assign rd_valid_c = free_c;

endmodule

// The prefetched marks only feed the counters, so free values cover them.
module dmi_ic_mark #(
    parameter COUNT_W = 11
) (
    input wire clk,
    input wire rst,
    input wire fencei,

    input  wire [`DMI_SET_W-1:0] rd_set_a,
    input  wire [`DMI_SET_W-1:0] rd_set_b,
    input  wire [`DMI_SET_W-1:0] rd_set_c,
    output wire [ `DMI_WAYS-1:0] rd_mark_a,
    output wire [ `DMI_WAYS-1:0] rd_mark_b,
    output wire [ `DMI_WAYS-1:0] rd_mark_c,

    input wire [             1:0] use_valid,
    input wire [2*`DMI_SET_W-1:0] use_set,
    input wire [2*`DMI_WAY_W-1:0] use_way,

    input  wire                  evict_en,
    input  wire [`DMI_SET_W-1:0] evict_set,
    input  wire [`DMI_WAY_W-1:0] evict_way,
    input  wire                  evict_marked,
    input  wire                  mark_en,
    input  wire [`DMI_SET_W-1:0] mark_set,
    input  wire [`DMI_WAY_W-1:0] mark_way,

    output wire [COUNT_W-1:0] marked_count
);

  wire [`DMI_WAYS-1:0] free_a;
  wire [`DMI_WAYS-1:0] free_b;
  wire [`DMI_WAYS-1:0] free_c;
  wire [COUNT_W-1:0] free_count;

  assign rd_mark_a = free_a;
  assign rd_mark_b = free_b;
  assign rd_mark_c = free_c;
  assign marked_count = free_count;

endmodule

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

  wire [`DMI_WAYS*`DMI_TAG_W-1:0] free_even;
  wire [`DMI_WAYS*`DMI_TAG_W-1:0] free_odd;
  wire [`DMI_WAYS*`DMI_TAG_W-1:0] free_probe_even;
  wire [`DMI_WAYS*`DMI_TAG_W-1:0] free_probe_odd;

  assign rd_even_tags = free_even;
  assign rd_odd_tags = free_odd;
  assign probe_even_tags = free_probe_even;
  assign probe_odd_tags = free_probe_odd;

endmodule

module dmi_ic_data (
    input wire clk,

    // FETCH READ
    input wire rd_en,
    input wire [`DMI_SET_W-1:0] rd_lower_set,
    input wire [`DMI_SET_W-1:0] rd_upper_set,
    input wire [4:0] rd_offset,
    output wire [`DMI_WAYS*`DMI_BLOCK_DATA_W-1:0] way_window,

    // REFILL WRITE
    input wire                        wr_en,
    input wire [      `DMI_WAY_W-1:0] wr_way,
    input wire                        wr_half,
    input wire [      `DMI_SET_W-1:0] wr_set,
    input wire [`DMI_HALF_LINE_W-1:0] wr_data
);

  wire [`DMI_WAYS*`DMI_BLOCK_DATA_W-1:0] free_window;

  assign way_window = free_window;

endmodule

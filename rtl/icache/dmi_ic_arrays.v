// Valid, tag and data arrays of the L1I with their fetch, probe and fill ports.
`include "dmi_defs.vh"

module dmi_ic_arrays (
    input wire clk,
    input wire rst,
    input wire fn_fencei,

    // FETCH READ
    input  wire                                   read_en,
    input  wire [                  `DMI_VA_W-1:0] read_start,
    input  wire [                 `DMI_SET_W-1:0] read_set,
    input  wire [                 `DMI_SET_W-1:0] read_set_next,
    input  wire [                  `DMI_VA_W-1:0] f1_start_reg,
    output wire [                  `DMI_WAYS-1:0] read_valid_a,
    output wire [                  `DMI_WAYS-1:0] read_valid_b,
    output wire [`DMI_WAYS*`DMI_BLOCK_DATA_W-1:0] way_window,
    output wire [       `DMI_WAYS*`DMI_TAG_W-1:0] even_tags,
    output wire [       `DMI_WAYS*`DMI_TAG_W-1:0] odd_tags,

    // PREFETCH ENGINE PROBE
    input  wire                            pf_probe_en,
    input  wire [          `DMI_SET_W-1:0] pf_probe_set,
    output wire [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags,
    output wire [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags,
    output wire [           `DMI_WAYS-1:0] ic_probe_valid,
    output wire                            ic_probe_done,

    // FILL
    input wire                        fill_tag_wanted,
    input wire                        fill_data_we,
    input wire                        fill_tag_we,
    input wire [      `DMI_SET_W-1:0] fill_set,
    input wire [      `DMI_WAY_W-1:0] fill_way,
    input wire                        fill_half,
    input wire [`DMI_HALF_LINE_W-1:0] fill_data,
    input wire [      `DMI_TAG_W-1:0] fill_tag,
    input wire                        fill_valid_clr,
    input wire                        fill_valid_set
);

  localparam VA_W = `DMI_VA_W;
  localparam SET_W = `DMI_SET_W;

  // ARRAYS
  dmi_ic_valid u_valid (
      .clk       (clk),
      .rst       (rst),
      .fencei    (fn_fencei),
      .rd_set_a  (read_set),
      .rd_set_b  (read_set_next),
      .rd_valid_a(read_valid_a),
      .rd_valid_b(read_valid_b),
      .rd_set_c  (pf_probe_set),
      .rd_valid_c(ic_probe_valid),
      .clr_en    (fill_valid_clr),
      .clr_set   (fill_set),
      .clr_way   (fill_way),
      .set_en    (fill_valid_set),
      .set_set   (fill_set),
      .set_way   (fill_way)
  );

  dmi_ic_data u_data (
      .clk         (clk),
      .rd_en       (read_en),
      .rd_lower_set(read_set + {{(SET_W - 1) {1'b0}}, read_start[5]}),
      .rd_upper_set(read_set),
      .rd_offset   (f1_start_reg[5:1]),
      .way_window  (way_window),
      .wr_en       (fill_data_we),
      .wr_way      (fill_way),
      .wr_half     (fill_half),
      .wr_set      (fill_set),
      .wr_data     (fill_data)
  );

  // A tag write takes the copy's macro, so the probe read of that cycle is lost
  assign ic_probe_done = !fill_tag_wanted;

  dmi_ic_tags u_tags (
      .clk            (clk),
      .rd_en          (read_en),
      .rd_even_row    (read_set_next[SET_W-1:1]),
      .rd_odd_row     (read_set[SET_W-1:1]),
      .rd_even_tags   (even_tags),
      .rd_odd_tags    (odd_tags),
      .probe_en       (pf_probe_en),
      .probe_even_row (pf_probe_set[SET_W-1:1]),
      .probe_odd_row  (pf_probe_set[SET_W-1:1]),
      .probe_even_tags(ic_probe_even_tags),
      .probe_odd_tags (ic_probe_odd_tags),
      .wr_en          (fill_tag_we),
      .wr_way         (fill_way),
      .wr_set         (fill_set),
      .wr_tag         (fill_tag)
  );

  // The data macros take only the offset bits of the two start addresses
  wire unused_start = |{read_start[VA_W-1:6], read_start[4:0], f1_start_reg[VA_W-1:6],
      f1_start_reg[0]};

endmodule

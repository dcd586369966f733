// Table indices and tags of a block start.
`include "dmi_defs.vh"

module dmi_bpu_hash (
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DMI_VA_W-1:0] start,  // bits above 46 are not hashed
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [9:0] btb_set,
    output wire [19:0] btb_tag,
    output wire [11:0] bim_index
);

  // BTB SET AND TAG
  assign btb_set   = start[14:5] ^ start[24:15];
  assign btb_tag   = {start[4:1], start[30:15] ^ start[46:31]};

  // BIMODAL ROW
  assign bim_index = start[16:5] ^ start[28:17] ^ {8'd0, start[4:1]};

endmodule

// Micro BTB, 64 fully associative entries with partial tags, read in P1.
`include "dmi_defs.vh"

module dmi_ubtb #(
    parameter ENTRIES = 64,
    parameter IDX_W   = 6,
    parameter TAG_W   = 16
) (
    input wire clk,
    input wire rst,

    // LOOKUP
    input  wire [    `DMI_VA_W-1:0] lookup_start,
    output wire                     lookup_hit,
    output wire                     lookup_use,
    output wire                     lookup_taken,
    output wire [              1:0] lookup_count,
    output wire [`DMI_HW_IDX_W-1:0] lookup_offset,
    output wire [   `DMI_CFI_W-1:0] lookup_cfi,
    output wire [    `DMI_VA_W-1:0] lookup_target,

    // UPDATE
    input wire                     upd_valid,
    input wire [    `DMI_VA_W-1:0] upd_start,
    input wire                     upd_taken,
    input wire [`DMI_HW_IDX_W-1:0] upd_offset,
    input wire [   `DMI_CFI_W-1:0] upd_cfi,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `DMI_VA_W-1:0] upd_target,  // bit 0 is always zero
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [              1:0] upd_count,
    input wire                     upd_keep     // an exit that P1 should predict
);

  localparam CTR_W = 2;
  localparam CTR_MAX = 2'd3;
  localparam CTR_WEAK_TAKEN = 2'd2;

  // ENTRY STORAGE
  reg [      ENTRIES-1:0] valid_reg;
  reg [        TAG_W-1:0] tag_reg                               [0:ENTRIES-1];
  reg [        CTR_W-1:0] ctr_reg                               [0:ENTRIES-1];
  reg [      ENTRIES-1:0] taken_reg;
  reg [              1:0] count_reg                             [0:ENTRIES-1];
  reg [`DMI_HW_IDX_W-1:0] offset_reg                            [0:ENTRIES-1];
  reg [   `DMI_CFI_W-1:0] cfi_reg                               [0:ENTRIES-1];
  reg [    `DMI_VA_W-1:1] target_reg                            [0:ENTRIES-1];
  reg [        IDX_W-1:0] victim_reg;  // round-robin allocation

  // Partial tags fold the start so that blocks at every halfword differ
  function [TAG_W-1:0] fold_tag;
    /* verilator lint_off UNUSEDSIGNAL */
    input [`DMI_VA_W-1:0] start;  // partial tag, upper bits left out
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      fold_tag = start[TAG_W:1] ^ start[2*TAG_W:TAG_W+1];
    end
  endfunction

  // LOOKUP MATCH
  wire    [        TAG_W-1:0] lookup_tag = fold_tag(lookup_start);
  reg     [      ENTRIES-1:0] lookup_match;
  reg                         hit_any;
  reg     [        CTR_W-1:0] hit_ctr;
  reg                         hit_taken;
  reg     [              1:0] hit_count;
  reg     [`DMI_HW_IDX_W-1:0] hit_offset;
  reg     [   `DMI_CFI_W-1:0] hit_cfi;
  reg     [    `DMI_VA_W-1:1] hit_target;
  integer                     lookup_entry;

  // Training never leaves two entries with one tag, so the match is one-hot
  // and an AND-OR select is enough.
  always @(*) begin
    hit_any = 1'b0;
    hit_ctr = {CTR_W{1'b0}};
    hit_taken = 1'b0;
    hit_count = 2'd0;
    hit_offset = {`DMI_HW_IDX_W{1'b0}};
    hit_cfi = {`DMI_CFI_W{1'b0}};
    hit_target = {(`DMI_VA_W - 1) {1'b0}};
    for (lookup_entry = 0; lookup_entry < ENTRIES; lookup_entry = lookup_entry + 1) begin
      lookup_match[lookup_entry] = valid_reg[lookup_entry] && (tag_reg[lookup_entry] == lookup_tag);
      hit_any = hit_any | lookup_match[lookup_entry];
      hit_ctr = hit_ctr | ({CTR_W{lookup_match[lookup_entry]}} & ctr_reg[lookup_entry]);
      hit_taken = hit_taken | (lookup_match[lookup_entry] & taken_reg[lookup_entry]);
      hit_count = hit_count | ({2{lookup_match[lookup_entry]}} & count_reg[lookup_entry]);
      hit_offset = hit_offset | ({`DMI_HW_IDX_W{lookup_match[lookup_entry]}} & offset_reg[lookup_entry]);
      hit_cfi = hit_cfi | ({`DMI_CFI_W{lookup_match[lookup_entry]}} & cfi_reg[lookup_entry]);
      hit_target = hit_target | ({(`DMI_VA_W - 1) {lookup_match[lookup_entry]}} & target_reg[lookup_entry]);
    end
  end

  assign lookup_hit = hit_any;
  assign lookup_use = hit_any && hit_ctr[CTR_W-1];
  assign lookup_taken = hit_taken;
  assign lookup_count = hit_count;
  assign lookup_offset = hit_offset;
  assign lookup_cfi = hit_cfi;
  assign lookup_target = {hit_target, 1'b0};

  // UPDATE MATCH
  wire    [TAG_W-1:0] upd_tag = fold_tag(upd_start);
  reg                 upd_hit;
  reg     [IDX_W-1:0] upd_index;

  integer             upd_entry;

  always @(*) begin
    upd_hit   = 1'b0;
    upd_index = {IDX_W{1'b0}};
    for (upd_entry = ENTRIES - 1; upd_entry >= 0; upd_entry = upd_entry - 1) begin
      if (valid_reg[upd_entry] && (tag_reg[upd_entry] == upd_tag)) begin
        upd_hit   = 1'b1;
        upd_index = upd_entry[IDX_W-1:0];
      end
    end
  end

  // UPDATE RULE
  wire [CTR_W-1:0] upd_old_ctr = ctr_reg[upd_index];
  wire upd_kept = upd_keep;
  wire                 upd_same = (taken_reg[upd_index] == upd_taken) &&
                                  (count_reg[upd_index] == upd_count) &&
                                  (offset_reg[upd_index] == upd_offset) &&
                                  (cfi_reg[upd_index] == upd_cfi) &&
                                  (target_reg[upd_index] == upd_target[`DMI_VA_W-1:1]);
  wire upd_strengthen = upd_valid && upd_hit && upd_kept && upd_same;
  wire upd_replace = upd_valid && upd_hit && upd_kept && !upd_same;
  wire upd_weaken = upd_valid && upd_hit && !upd_kept;
  wire upd_allocate = upd_valid && !upd_hit && upd_kept;
  wire [IDX_W-1:0] write_index = upd_hit ? upd_index : victim_reg;
  wire write_fields = upd_replace || upd_allocate;
  reg [CTR_W-1:0] ctr_next;

  always @(*) begin
    ctr_next = upd_old_ctr;
    if (write_fields) begin
      ctr_next = CTR_WEAK_TAKEN;
    end else if (upd_strengthen && (upd_old_ctr != CTR_MAX)) begin
      ctr_next = upd_old_ctr + 1'b1;
    end else if (upd_weaken && (upd_old_ctr != {CTR_W{1'b0}})) begin
      ctr_next = upd_old_ctr - 1'b1;
    end
  end

  // VALID AND VICTIM
  always @(posedge clk) begin
    if (rst) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {IDX_W{1'b0}};
    end else if (upd_allocate) begin
      valid_reg[victim_reg] <= 1'b1;
      victim_reg <= victim_reg + 1'b1;
    end
  end

  // ENTRY FIELDS
  always @(posedge clk) begin
    if (write_fields) begin
      tag_reg[write_index] <= upd_tag;
      taken_reg[write_index] <= upd_taken;
      count_reg[write_index] <= upd_count;
      offset_reg[write_index] <= upd_offset;
      cfi_reg[write_index] <= upd_cfi;
      target_reg[write_index] <= upd_target[`DMI_VA_W-1:1];
    end
    if (write_fields || upd_strengthen || upd_weaken) begin
      ctr_reg[write_index] <= ctr_next;
    end
  end

endmodule

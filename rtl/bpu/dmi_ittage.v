// ITTAGE tables, lookup and provider choice for the P3 target override.
`include "dmi_defs.vh"

module dmi_ittage #(
    parameter TABLES = 5,
    parameter INDEX_W = 9,
    parameter ITT_TAG_W = 9,
    parameter ENTRY_W = 64,
    parameter META_W = 160,
    parameter FOLD_W = 26  // index fold, first and second tag fold of one table
) (
    input wire clk,
    input wire rst,

    // P1 LOOKUP
    input wire                     lookup_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [    `DMI_VA_W-1:0] lookup_start,  // bits 49:28 and 0 are not hashed
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [TABLES*FOLD_W-1:0] hist_folds,
    input wire                     p1_fire,
    input wire                     p1_sweep,

    // P3 RESULT
    input  wire                 p2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DMI_VA_W-1:0] p3_next,     // P2 next start of the block in P3, bit 0 unused
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 p3_predict,
    output wire [`DMI_VA_W-1:0] p3_target,
    output wire [   META_W-1:0] p3_meta,

    // TRAINING WRITES
    input  wire [        TABLES-1:0] wr_valid,
    output wire [        TABLES-1:0] wr_ready,
    input  wire [TABLES*INDEX_W-1:0] wr_index,
    input  wire [TABLES*ENTRY_W-1:0] wr_entry,

    // INIT SWEEP
    input wire               sweep_valid,
    input wire [INDEX_W-2:0] sweep_row
);

  // ENTRY FIELDS
  localparam TAG_LSB = 1;
  localparam CTR_LSB = 10;
  localparam USEFUL_BIT = 12;
  localparam FIELD_LSB = 13;
  localparam FIELD_W = 49;
  localparam EPOCH_LSB = 62;
  localparam UPPER_LSB = FIELD_W + 1;  // target bits above the field come from the start
  localparam TABLE_W = 3;

  // METADATA FIELDS
  localparam META_TABLE_W = 21;

  // P1 INDEX AND TAG
  wire [  TABLES*INDEX_W-1:0] p1_index;
  wire [TABLES*ITT_TAG_W-1:0] p1_tag;

  genvar table_hash;
  generate
    for (table_hash = 0; table_hash < TABLES; table_hash = table_hash + 1) begin : g_hash
      wire [FOLD_W-1:0] fold = hist_folds[table_hash*FOLD_W+:FOLD_W];

      assign p1_index[table_hash*INDEX_W+:INDEX_W] = lookup_start[9:1] ^ lookup_start[18:10] ^
          fold[INDEX_W-1:0];
      assign p1_tag[table_hash*ITT_TAG_W+:ITT_TAG_W] = lookup_start[18:10] ^
          lookup_start[27:19] ^ fold[INDEX_W+:ITT_TAG_W] ^
          {fold[INDEX_W+ITT_TAG_W+:ITT_TAG_W-1], 1'b0};
    end
  endgenerate

  // P2 REGISTERS
  reg [   TABLES*INDEX_W-1:0] p2_index_reg;
  reg [ TABLES*ITT_TAG_W-1:0] p2_tag_reg;
  reg [`DMI_VA_W-1:UPPER_LSB] p2_upper_reg;
  reg                         p2_sweep_reg;

  always @(posedge clk) begin
    if (p1_fire) begin
      p2_index_reg <= p1_index;
      p2_tag_reg   <= p1_tag;
      p2_upper_reg <= lookup_start[`DMI_VA_W-1:UPPER_LSB];
      p2_sweep_reg <= p1_sweep;
    end
  end

  // TABLES
  wire [TABLES*ENTRY_W-1:0] p2_entry;

  genvar table_ram;
  generate
    for (table_ram = 0; table_ram < TABLES; table_ram = table_ram + 1) begin : g_table
      dmi_bpu_table #(
          .SET_W  (INDEX_W),
          .BANK_W (1),
          .WAYS   (1),
          .ENTRY_W(ENTRY_W)
      ) u_table (
          .clk        (clk),
          .rst        (rst),
          .lookup_en  (lookup_en),
          .lookup_set (p1_index[table_ram*INDEX_W+:INDEX_W]),
          .lookup_ways(p2_entry[table_ram*ENTRY_W+:ENTRY_W]),
          .wr_valid   (wr_valid[table_ram]),
          .wr_ready   (wr_ready[table_ram]),
          .wr_set     (wr_index[table_ram*INDEX_W+:INDEX_W]),
          .wr_ways    (1'b1),
          .wr_entries (wr_entry[table_ram*ENTRY_W+:ENTRY_W]),
          .sweep_valid(sweep_valid),
          .sweep_row  (sweep_row)
      );
    end
  endgenerate

  // P2 PROVIDER AND ALTERNATE
  reg     [             TABLES-1:0] hit;
  reg     [            TABLE_W-1:0] provider;
  reg     [            TABLE_W-1:0] alternate;
  reg     [                    1:0] provider_ctr;
  reg     [            FIELD_W-1:0] provider_field;
  reg     [            FIELD_W-1:0] alternate_field;
  reg     [            ENTRY_W-1:0] entry;
  reg     [TABLES*META_TABLE_W-1:0] table_meta;
  integer                           k;

  always @(*) begin
    provider = {TABLE_W{1'b0}};
    alternate = {TABLE_W{1'b0}};
    provider_ctr = 2'd0;
    provider_field = {FIELD_W{1'b0}};
    alternate_field = {FIELD_W{1'b0}};
    for (k = 0; k < TABLES; k = k + 1) begin
      entry = p2_entry[k*ENTRY_W+:ENTRY_W];
      hit[k] = !p2_sweep_reg && entry[0] &&
          (entry[TAG_LSB+:ITT_TAG_W] == p2_tag_reg[k*ITT_TAG_W+:ITT_TAG_W]);
      table_meta[k*META_TABLE_W+:META_TABLE_W] = {
        entry[EPOCH_LSB+:2],
        entry[USEFUL_BIT],
        p2_tag_reg[k*ITT_TAG_W+:ITT_TAG_W],
        p2_index_reg[k*INDEX_W+:INDEX_W]
      };
      if (hit[k]) begin
        alternate = provider;
        alternate_field = provider_field;
        provider = k[TABLE_W-1:0] + 1'b1;
        provider_ctr = entry[CTR_LSB+:2];
        provider_field = entry[FIELD_LSB+:FIELD_W];
      end
    end
  end

  wire                           alternate_hit = alternate != {TABLE_W{1'b0}};
  wire                           provider_hit = provider != {TABLE_W{1'b0}};
  wire                           use_alternate = alternate_hit && (provider_ctr == 2'd0);

  // P3 REGISTERS
  reg  [  `DMI_VA_W-1:UPPER_LSB] p3_upper_reg;
  reg                            p3_predict_reg;
  reg  [            FIELD_W-1:0] p3_field_reg;
  reg                            p3_alternate_hit_reg;
  reg  [            FIELD_W-1:0] p3_alternate_field_reg;
  reg  [            FIELD_W-1:0] p3_provider_field_reg;
  reg  [            TABLE_W-1:0] p3_provider_reg;
  reg  [                    1:0] p3_provider_ctr_reg;
  reg  [TABLES*META_TABLE_W-1:0] p3_table_meta_reg;

  always @(posedge clk) begin
    if (p2_valid) begin
      p3_upper_reg <= p2_upper_reg;
      p3_predict_reg <= provider_hit;
      p3_field_reg <= use_alternate ? alternate_field : provider_field;
      p3_alternate_hit_reg <= alternate_hit;
      p3_alternate_field_reg <= alternate_field;
      p3_provider_field_reg <= provider_field;
      p3_provider_reg <= provider;
      p3_provider_ctr_reg <= provider_ctr;
      p3_table_meta_reg <= table_meta;
    end
  end

  // P3 TARGET
  wire [`DMI_VA_W-1:1] provider_target = {p3_upper_reg, p3_provider_field_reg};
  wire [`DMI_VA_W-1:1] alternate_target = p3_alternate_hit_reg ?
      {p3_upper_reg, p3_alternate_field_reg} : p3_next[`DMI_VA_W-1:1];
  wire alternate_differs = p3_predict_reg && (provider_target != alternate_target);

  assign p3_predict = p3_predict_reg;
  assign p3_target = {p3_upper_reg, p3_field_reg, 1'b0};
  assign p3_meta = {
    alternate_differs,
    p3_provider_field_reg,
    p3_provider_ctr_reg,
    p3_provider_reg,
    p3_table_meta_reg
  };

endmodule

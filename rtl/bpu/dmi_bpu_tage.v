// Six tagged direction tables read in P1 and resolved for both slots in P2.
`include "dmi_defs.vh"

module dmi_bpu_tage #(
    parameter TABLES  = 6,
    parameter INDEX_W = 10,
    parameter TAG_W   = 12,
    parameter ENTRY_W = 18,
    parameter FOLDS_W = 33
) (
    input wire clk,
    input wire rst,

    // P1 LOOKUP
    input wire                      lookup_en,
    input wire                      p1_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `DMI_VA_W-1:0] p1_start,   // bits above 24 are not hashed
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [TABLES*FOLDS_W-1:0] p1_folds,

    // P2 RESOLUTION
    input  wire [                                 3:0] bim_row,
    input  wire                                        use_alt,    // counter at 8 or more
    output wire [                                 1:0] direction,
    output wire [                                 5:0] provider,
    output wire [                                 1:0] alt_pred,
    output wire [TABLES*(INDEX_W+TAG_W+2*ENTRY_W)-1:0] snapshot,

    // TRAINING WRITES
    input  wire [          TABLES-1:0] wr_valid,
    output wire [          TABLES-1:0] wr_ready,
    input  wire [  TABLES*INDEX_W-1:0] wr_index,
    input  wire [        2*TABLES-1:0] wr_slots,
    input  wire [2*TABLES*ENTRY_W-1:0] wr_entries,

    // INIT SWEEP
    input wire       sweep_valid,
    input wire [7:0] sweep_row
);

  localparam ROW_W = 32;
  localparam CTR_LSB = 1 + TAG_W;
  localparam USEFUL_LSB = CTR_LSB + 3;
  localparam SNAP_W = INDEX_W + TAG_W + 2 * ENTRY_W;

  // P1 HASH
  wire [TABLES*INDEX_W-1:0] p1_index;
  wire [  TABLES*TAG_W-1:0] p1_tag;

  genvar hash_table;
  generate
    for (hash_table = 0; hash_table < TABLES; hash_table = hash_table + 1) begin : g_hash
      wire [INDEX_W-1:0] index_fold = p1_folds[hash_table*FOLDS_W+:INDEX_W];
      wire [  TAG_W-1:0] tag_fold = p1_folds[hash_table*FOLDS_W+INDEX_W+:TAG_W];
      wire [  TAG_W-2:0] alt_tag_fold = p1_folds[hash_table*FOLDS_W+INDEX_W+TAG_W+:TAG_W-1];
      assign p1_index[hash_table*INDEX_W+:INDEX_W] = p1_start[14:5] ^ p1_start[24:15] ^
          {6'd0, p1_start[4:1]} ^ index_fold;
      assign p1_tag[hash_table*TAG_W+:TAG_W] = p1_start[12:1] ^ p1_start[24:13] ^ tag_fold ^
          {alt_tag_fold, 1'b0};
    end
  endgenerate

  // P2 REGISTERS
  reg [TABLES*INDEX_W-1:0] p2_index_reg;
  reg [  TABLES*TAG_W-1:0] p2_tag_reg;

  always @(posedge clk) begin
    if (p1_fire) begin
      p2_index_reg <= p1_index;
      p2_tag_reg   <= p1_tag;
    end
  end

  // TABLE MACROS
  wire [2*ROW_W-1:0] table_rows[0:TABLES-1];

  genvar macro_table;
  generate
    for (macro_table = 0; macro_table < TABLES; macro_table = macro_table + 1) begin : g_table
      wire [ENTRY_W-1:0] entry0 = wr_entries[(2*macro_table)*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] entry1 = wr_entries[(2*macro_table+1)*ENTRY_W+:ENTRY_W];
      wire [ROW_W-ENTRY_W-1:0] row_zero = {(ROW_W - ENTRY_W) {1'b0}};

      dmi_bpu_table #(
          .SET_W  (INDEX_W),
          .BANK_W (2),
          .WAYS   (2),
          .ENTRY_W(ROW_W)
      ) u_table (
          .clk        (clk),
          .rst        (rst),
          .lookup_en  (lookup_en),
          .lookup_set (p1_index[macro_table*INDEX_W+:INDEX_W]),
          .lookup_ways(table_rows[macro_table]),
          .wr_valid   (wr_valid[macro_table]),
          .wr_ready   (wr_ready[macro_table]),
          .wr_set     (wr_index[macro_table*INDEX_W+:INDEX_W]),
          .wr_ways    (wr_slots[2*macro_table+:2]),
          .wr_entries ({row_zero, entry1, row_zero, entry0}),
          .sweep_valid(sweep_valid),
          .sweep_row  (sweep_row)
      );
    end
  endgenerate

  // P2 PROVIDER AND ALTERNATE
  reg     [        1:0] slot_direction;
  reg     [        5:0] slot_provider;
  reg     [        1:0] slot_alt_pred;
  reg     [ENTRY_W-1:0] entry;
  reg     [ TABLES-1:0] hit;
  reg     [ TABLES-1:0] pred;
  reg     [ TABLES-1:0] weak_ctr;
  reg     [ TABLES-1:0] useless;
  reg     [        2:0] provider_table;
  reg                   provider_pred;
  reg                   provider_new;
  reg                   alt;
  integer               slot;
  integer               tage_table;

  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      provider_table = 3'd0;
      provider_pred = 1'b0;
      provider_new = 1'b0;
      alt = bim_row[2*slot+1];
      for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin
        entry = table_rows[tage_table][slot*ROW_W+:ENTRY_W];
        hit[tage_table] = entry[0] && (entry[1+:TAG_W] == p2_tag_reg[tage_table*TAG_W+:TAG_W]);
        pred[tage_table] = !entry[CTR_LSB+2];
        weak_ctr[tage_table] = (entry[CTR_LSB+:3] == 3'b000) || (entry[CTR_LSB+:3] == 3'b111);
        useless[tage_table] = entry[USEFUL_LSB+:2] == 2'd0;
      end
      for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin
        if (hit[tage_table]) begin
          if (provider_table != 3'd0) begin
            alt = provider_pred;
          end
          provider_table = tage_table[2:0] + 3'd1;
          provider_pred  = pred[tage_table];
          provider_new   = weak_ctr[tage_table] && useless[tage_table];
        end
      end
      slot_provider[3*slot+:3] = provider_table;
      slot_alt_pred[slot] = alt;
      if (provider_table == 3'd0) begin
        slot_direction[slot] = alt;
      end else if (provider_new && use_alt) begin
        slot_direction[slot] = alt;
      end else begin
        slot_direction[slot] = provider_pred;
      end
    end
  end

  assign direction = slot_direction;
  assign provider  = slot_provider;
  assign alt_pred  = slot_alt_pred;

  // SNAPSHOT FOR TRAINING
  genvar snap_table;
  generate
    for (snap_table = 0; snap_table < TABLES; snap_table = snap_table + 1) begin : g_snapshot
      assign snapshot[snap_table*SNAP_W+:SNAP_W] = {
        table_rows[snap_table][ROW_W+:ENTRY_W],
        table_rows[snap_table][0+:ENTRY_W],
        p2_tag_reg[snap_table*TAG_W+:TAG_W],
        p2_index_reg[snap_table*INDEX_W+:INDEX_W]
      };
    end
  endgenerate

endmodule

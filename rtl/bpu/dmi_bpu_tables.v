// Main BTB, bimodal and tagged tables with the commit training that writes every table.
`include "dmi_defs.vh"

module dmi_bpu_tables #(
    parameter FTQ_ENTRIES  = 64,
    parameter FTQ_IDX_W    = 6,
    parameter META_W       = 511,
    parameter BTB_WAYS     = 4,
    parameter BTB_ENTRY_W  = 128,
    parameter BTB_SET_W    = 10,
    parameter BIM_INDEX_W  = 12,
    parameter BIM_ROW_W    = 8,
    parameter TABLES       = 6,
    parameter TAGE_SNAP_W  = TABLES * 58,
    parameter TAGE_FOLDS_W = 198,
    parameter SWEEP_W      = 10,
    parameter ITT_TABLES   = 5,
    parameter ITT_INDEX_W  = 9,
    parameter ITT_ENTRY_W  = 64,
    parameter ITT_META_W   = 160
) (
    input wire clk,
    input wire rst,

    // P1 LOOKUP
    input wire                    lookup_en,
    input wire                    p1_fire,
    input wire [   `DMI_VA_W-1:0] p1_start,
    input wire [   BTB_SET_W-1:0] p1_btb_set,
    input wire [ BIM_INDEX_W-1:0] p1_bim_index,
    input wire [TAGE_FOLDS_W-1:0] hist_tage_folds,

    // P2 RESULT
    output wire [BTB_WAYS*BTB_ENTRY_W-1:0] btb_ways,
    output wire [           BIM_ROW_W-1:0] bim_row,
    output wire [                     1:0] tage_direction,
    output wire [                     5:0] tage_provider,
    output wire [                     1:0] tage_alt_pred,
    output wire [         TAGE_SNAP_W-1:0] tage_snapshot,
    output wire [                     7:0] btb_write_count,

    // METADATA WRITE AT P3
    input wire                  meta_wr_valid,
    input wire [ FTQ_IDX_W-1:0] meta_wr_index,
    input wire [    META_W-1:0] meta_wr_data,
    input wire [ITT_META_W-1:0] itt_meta_wr_data,

    // COMMIT
    input  wire                       ftq_cm_valid,
    output wire                       bp_cm_ready,
    input  wire [        FTQ_IDX_W:0] ftq_cm_ptr,
    input  wire [      `DMI_VA_W-1:0] ftq_cm_start,
    input  wire                       ftq_cm_taken,
    input  wire [  `DMI_HW_IDX_W-1:0] ftq_cm_offset,
    input  wire [     `DMI_CFI_W-1:0] ftq_cm_cfi,
    input  wire [      `DMI_VA_W-1:0] ftq_cm_target,
    input  wire                       ftq_cm_redirected,
    input  wire [    `DMI_KIND_W-1:0] ftq_cm_kind,
    input  wire                       ftq_cm_sweep,
    input  wire [                1:0] ftq_cm_br_valid,
    input  wire [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset,
    input  wire [   2*`DMI_CFI_W-1:0] ftq_cm_br_cfi,
    input  wire [    2*`DMI_VA_W-1:0] ftq_cm_br_target,
    input  wire                       ftq_cm_br_more,

    // MICRO BTB UPDATE
    output wire                     ubtb_upd_valid,
    output wire [    `DMI_VA_W-1:0] ubtb_upd_start,
    output wire                     ubtb_upd_taken,
    output wire [`DMI_HW_IDX_W-1:0] ubtb_upd_offset,
    output wire [   `DMI_CFI_W-1:0] ubtb_upd_cfi,
    output wire [    `DMI_VA_W-1:0] ubtb_upd_target,
    output wire [              1:0] ubtb_upd_count,
    output wire                     ubtb_upd_keep,

    // ITTAGE WRITES
    output wire [            ITT_TABLES-1:0] itt_wr_valid,
    input  wire [            ITT_TABLES-1:0] itt_wr_ready,
    output wire [ITT_TABLES*ITT_INDEX_W-1:0] itt_wr_index,
    output wire [ITT_TABLES*ITT_ENTRY_W-1:0] itt_wr_entry,

    // COMMITTED RAS
    output wire                 ras_cm_valid,
    output wire                 ras_cm_pop,
    output wire                 ras_cm_push,
    output wire [`DMI_VA_W-1:0] ras_cm_addr,
    output wire                 ras_cm_free,
    output wire [          5:0] ras_cm_free_ptr,

    // TAGGED TABLE WRITES
    output wire [   TABLES-1:0] tage_wr_fire,
    output wire [TABLES*10-1:0] tage_wr_index,
    output wire [ 2*TABLES-1:0] tage_wr_slots,
    output wire [TABLES*36-1:0] tage_wr_entries,

    // INIT SWEEP
    input wire               sweeping,
    input wire               table_sweep,
    input wire [SWEEP_W-2:0] sweep_count
);

  // TABLE MACROS
  wire                   btb_wr_valid;
  wire                   btb_wr_ready;
  wire [  BTB_SET_W-1:0] btb_wr_set;
  wire [            1:0] btb_wr_way;
  wire [BTB_ENTRY_W-1:0] btb_wr_entry;
  wire                   bim_wr_valid;
  wire                   bim_wr_ready;
  wire [BIM_INDEX_W-1:0] bim_wr_index;
  wire [  BIM_ROW_W-1:0] bim_wr_row;

  dmi_bpu_table #(
      .SET_W  (BTB_SET_W),
      .BANK_W (2),
      .WAYS   (BTB_WAYS),
      .ENTRY_W(BTB_ENTRY_W)
  ) u_btb (
      .clk        (clk),
      .rst        (rst),
      .lookup_en  (lookup_en),
      .lookup_set (p1_btb_set),
      .lookup_ways(btb_ways),
      .wr_valid   (btb_wr_valid),
      .wr_ready   (btb_wr_ready),
      .wr_set     (btb_wr_set),
      .wr_ways    (4'b0001 << btb_wr_way),
      .wr_entries ({BTB_WAYS{btb_wr_entry}}),
      .sweep_valid(table_sweep),
      .sweep_row  (sweep_count[SWEEP_W-3:0])
  );

  dmi_bpu_table #(
      .SET_W  (BIM_INDEX_W),
      .BANK_W (3),
      .WAYS   (1),
      .ENTRY_W(BIM_ROW_W)
  ) u_bim (
      .clk        (clk),
      .rst        (rst),
      .lookup_en  (lookup_en),
      .lookup_set (p1_bim_index),
      .lookup_ways(bim_row),
      .wr_valid   (bim_wr_valid),
      .wr_ready   (bim_wr_ready),
      .wr_set     (bim_wr_index),
      .wr_ways    (1'b1),
      .wr_entries (bim_wr_row),
      .sweep_valid(sweeping),
      .sweep_row  (sweep_count[SWEEP_W-2:0])
  );

  // TAGGED TABLES
  wire              use_alt;
  wire [TABLES-1:0] tage_wr_valid;
  wire [TABLES-1:0] tage_wr_ready;

  dmi_bpu_tage #(
      .TABLES(TABLES)
  ) u_tage (
      .clk        (clk),
      .rst        (rst),
      .lookup_en  (lookup_en),
      .p1_fire    (p1_fire),
      .p1_start   (p1_start),
      .p1_folds   (hist_tage_folds),
      .bim_row    (bim_row[3:0]),
      .use_alt    (use_alt),
      .direction  (tage_direction),
      .provider   (tage_provider),
      .alt_pred   (tage_alt_pred),
      .snapshot   (tage_snapshot),
      .wr_valid   (tage_wr_valid),
      .wr_ready   (tage_wr_ready),
      .wr_index   (tage_wr_index),
      .wr_slots   (tage_wr_slots),
      .wr_entries (tage_wr_entries),
      .sweep_valid(table_sweep),
      .sweep_row  (sweep_count[SWEEP_W-3:0])
  );

  assign tage_wr_fire = tage_wr_valid & tage_wr_ready;

  // TRAINING
  dmi_bpu_train #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .META_W     (META_W),
      .BTB_ENTRY_W(BTB_ENTRY_W)
  ) u_train (
      .clk              (clk),
      .rst              (rst),
      .meta_wr_valid    (meta_wr_valid),
      .meta_wr_index    (meta_wr_index),
      .meta_wr_data     (meta_wr_data),
      .itt_meta_wr_data (itt_meta_wr_data),
      .ftq_cm_valid     (ftq_cm_valid),
      .bp_cm_ready      (bp_cm_ready),
      .ftq_cm_ptr       (ftq_cm_ptr),
      .ftq_cm_start     (ftq_cm_start),
      .ftq_cm_taken     (ftq_cm_taken),
      .ftq_cm_offset    (ftq_cm_offset),
      .ftq_cm_cfi       (ftq_cm_cfi),
      .ftq_cm_target    (ftq_cm_target),
      .ftq_cm_redirected(ftq_cm_redirected),
      .ftq_cm_kind      (ftq_cm_kind),
      .ftq_cm_sweep     (ftq_cm_sweep),
      .ftq_cm_br_valid  (ftq_cm_br_valid),
      .ftq_cm_br_offset (ftq_cm_br_offset),
      .ftq_cm_br_cfi    (ftq_cm_br_cfi),
      .ftq_cm_br_target (ftq_cm_br_target),
      .ftq_cm_br_more   (ftq_cm_br_more),
      .ubtb_upd_valid   (ubtb_upd_valid),
      .ubtb_upd_start   (ubtb_upd_start),
      .ubtb_upd_taken   (ubtb_upd_taken),
      .ubtb_upd_offset  (ubtb_upd_offset),
      .ubtb_upd_cfi     (ubtb_upd_cfi),
      .ubtb_upd_target  (ubtb_upd_target),
      .ubtb_upd_count   (ubtb_upd_count),
      .ubtb_upd_keep    (ubtb_upd_keep),
      .btb_wr_valid     (btb_wr_valid),
      .btb_wr_ready     (btb_wr_ready),
      .btb_wr_set       (btb_wr_set),
      .btb_wr_way       (btb_wr_way),
      .btb_wr_entry     (btb_wr_entry),
      .btb_sweep        (table_sweep),
      .btb_write_count  (btb_write_count),
      .bim_wr_valid     (bim_wr_valid),
      .bim_wr_ready     (bim_wr_ready),
      .bim_wr_index     (bim_wr_index),
      .bim_wr_row       (bim_wr_row),
      .tage_wr_valid    (tage_wr_valid),
      .tage_wr_ready    (tage_wr_ready),
      .tage_wr_index    (tage_wr_index),
      .tage_wr_slots    (tage_wr_slots),
      .tage_wr_entries  (tage_wr_entries),
      .use_alt          (use_alt),
      .itt_wr_valid     (itt_wr_valid),
      .itt_wr_ready     (itt_wr_ready),
      .itt_wr_index     (itt_wr_index),
      .itt_wr_entry     (itt_wr_entry),
      .ras_cm_valid     (ras_cm_valid),
      .ras_cm_pop       (ras_cm_pop),
      .ras_cm_push      (ras_cm_push),
      .ras_cm_addr      (ras_cm_addr),
      .ras_cm_free      (ras_cm_free),
      .ras_cm_free_ptr  (ras_cm_free_ptr)
  );

endmodule

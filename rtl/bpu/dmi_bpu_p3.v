// P3 registers, the ITTAGE lookup and the P3 target override.
`include "dmi_defs.vh"

module dmi_bpu_p3 #(
    parameter FTQ_IDX_W   = 6,
    parameter HIST_W      = 305,
    parameter META_W      = 511,
    parameter BTB_WAYS    = 4,
    parameter BTB_ENTRY_W = 128,
    parameter TAGE_SNAP_W = 348,
    parameter RAS_STATE_W = 18,
    parameter BIM_ROW_W   = 8,
    parameter ITT_TABLES  = 5,
    parameter ITT_INDEX_W = 9,
    parameter ITT_TAG_W   = 9,
    parameter ITT_ENTRY_W = 64,
    parameter ITT_META_W  = 160,
    parameter ITT_FOLD_W  = 26
) (
    input wire clk,
    input wire rst,

    // ITTAGE LOOKUP
    input wire                             lookup_en,
    input wire [            `DMI_VA_W-1:0] p1_start,
    input wire [ITT_TABLES*ITT_FOLD_W-1:0] hist_ittage_folds,
    input wire                             p1_fire,
    input wire                             sweeping,

    // BLOCK IN P2
    input wire                     p2_valid,
    input wire                     p2_live,
    input wire [      FTQ_IDX_W:0] p2_ptr,
    input wire                     p2_taken,
    input wire [`DMI_HW_IDX_W-1:0] p2_offset,
    input wire [   `DMI_CFI_W-1:0] p2_cfi,
    input wire [    `DMI_VA_W-1:0] p2_next,
    input wire [       HIST_W-1:0] p2_hist,
    input wire [              1:0] p2_count,
    input wire                     p2_last,

    // P2 METADATA
    input wire [            1:0] tage_direction,
    input wire [            5:0] tage_provider,
    input wire [            1:0] tage_alt_pred,
    input wire [TAGE_SNAP_W-1:0] tage_snapshot,
    input wire [            7:0] p2_btb_count,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [RAS_STATE_W-1:0] ras_state,       // only the write pointer is recorded
    input wire [  BIM_ROW_W-1:0] bim_row,         // bits 7:4 are always zero
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   BTB_WAYS-1:0] way_valid,
    input wire [            1:0] hit_way,
    input wire                   btb_hit,
    input wire [BTB_ENTRY_W-1:0] hit_entry,

    // BLOCK IN P3
    output reg                      p3_valid_reg,
    output reg  [      FTQ_IDX_W:0] p3_ptr_reg,
    output reg                      p3_taken_reg,
    output reg  [`DMI_HW_IDX_W-1:0] p3_offset_reg,
    output reg  [   `DMI_CFI_W-1:0] p3_cfi_reg,
    output reg  [       HIST_W-1:0] p3_hist_reg,
    output reg  [              1:0] p3_count_reg,
    output reg                      p3_last_reg,
    output reg  [       META_W-1:0] p3_meta_reg,
    output wire [   ITT_META_W-1:0] itt_meta,

    // P3 OVERRIDE
    output wire                 p3_fire,
    output wire [`DMI_VA_W-1:0] p3_next,

    // ITTAGE WRITES
    input  wire [            ITT_TABLES-1:0] itt_wr_valid,
    output wire [            ITT_TABLES-1:0] itt_wr_ready,
    input  wire [ITT_TABLES*ITT_INDEX_W-1:0] itt_wr_index,
    input  wire [ITT_TABLES*ITT_ENTRY_W-1:0] itt_wr_entry,

    // INIT SWEEP
    input wire                   table_sweep,
    input wire [ITT_INDEX_W-2:0] sweep_row
);

  // P3 REGISTERS
  reg [`DMI_VA_W-1:0] p3_target_reg;

  always @(posedge clk) begin
    if (rst) begin
      p3_valid_reg <= 1'b0;
    end else begin
      p3_valid_reg <= p2_live;
    end
  end

  always @(posedge clk) begin
    if (p2_valid) begin
      p3_ptr_reg <= p2_ptr;
      p3_taken_reg <= p2_taken;
      p3_offset_reg <= p2_offset;
      p3_cfi_reg <= p2_cfi;
      p3_target_reg <= p2_next;
      p3_hist_reg <= p2_hist;
      p3_count_reg <= p2_count;
      p3_last_reg <= p2_last;
      p3_meta_reg <= {
        tage_direction[1],
        tage_alt_pred[1],
        tage_provider[5:3],
        tage_direction[0],
        tage_alt_pred[0],
        tage_provider[2:0],
        tage_snapshot,
        p2_btb_count,
        ras_state[12:7],
        bim_row[3:0],
        way_valid,
        hit_way,
        btb_hit,
        btb_hit ? hit_entry : {BTB_ENTRY_W{1'b0}}
      };
    end
  end

  // ITTAGE
  wire                 itt_predict;
  wire [`DMI_VA_W-1:0] itt_target;

  dmi_ittage #(
      .TABLES   (ITT_TABLES),
      .INDEX_W  (ITT_INDEX_W),
      .ITT_TAG_W(ITT_TAG_W),
      .ENTRY_W  (ITT_ENTRY_W),
      .META_W   (ITT_META_W),
      .FOLD_W   (ITT_FOLD_W)
  ) u_ittage (
      .clk         (clk),
      .rst         (rst),
      .lookup_en   (lookup_en),
      .lookup_start(p1_start),
      .hist_folds  (hist_ittage_folds),
      .p1_fire     (p1_fire),
      .p1_sweep    (sweeping),
      .p2_valid    (p2_valid),
      .p3_next     (p3_target_reg),
      .p3_predict  (itt_predict),
      .p3_target   (itt_target),
      .p3_meta     (itt_meta),
      .wr_valid    (itt_wr_valid),
      .wr_ready    (itt_wr_ready),
      .wr_index    (itt_wr_index),
      .wr_entry    (itt_wr_entry),
      .sweep_valid (table_sweep),
      .sweep_row   (sweep_row)
  );

  // P3 OVERRIDE
  // The target compare follows the P3 registers, so the override reaches the
  // PC register and the P2 squash late in the cycle. P2 gates on it only at
  // its last AND.
  wire p3_indirect = p3_taken_reg && ((p3_cfi_reg == `DMI_CFI_IJUMP) ||
                                      (p3_cfi_reg == `DMI_CFI_ICALL));
  wire p3_use = p3_indirect && itt_predict;
  assign p3_fire = p3_valid_reg && p3_use &&
      (itt_target[`DMI_VA_W-1:1] != p3_target_reg[`DMI_VA_W-1:1]);
  assign p3_next = p3_use ? itt_target : p3_target_reg;

endmodule

// Prediction pipeline P1 to P3 with the micro BTB, main BTB, TAGE, global history and RAS.
`include "dmi_defs.vh"

module dmi_bpu #(
    parameter FTQ_ENTRIES  = 64,
    parameter FTQ_IDX_W    = 6,
    parameter UBTB_ENTRIES = 64
) (
    input wire clk,
    input wire rst,

    input wire [`DMI_VA_W-1:0] csr_boot_addr,

    // FTQ ALLOCATION
    input wire               ftq_alloc_ready,
    input wire [FTQ_IDX_W:0] ftq_alloc_ptr,

    // PREDICTION WRITES
    output wire                     bp_p1_valid,
    output wire [    `DMI_VA_W-1:0] bp_p1_start,
    output wire                     bp_p1_taken,
    output wire [`DMI_HW_IDX_W-1:0] bp_p1_offset,
    output wire [   `DMI_CFI_W-1:0] bp_p1_cfi,
    output wire [    `DMI_VA_W-1:0] bp_p1_target,
    output wire                     bp_p1_sweep,
    output wire                     bp_p2_valid,
    output wire [      FTQ_IDX_W:0] bp_p2_ptr,
    output wire                     bp_p2_taken,
    output wire [`DMI_HW_IDX_W-1:0] bp_p2_offset,
    output wire [   `DMI_CFI_W-1:0] bp_p2_cfi,
    output wire [    `DMI_VA_W-1:0] bp_p2_target,
    output wire                     bp_p3_valid,
    output wire [      FTQ_IDX_W:0] bp_p3_ptr,
    output wire                     bp_p3_taken,
    output wire [`DMI_HW_IDX_W-1:0] bp_p3_offset,
    output wire [   `DMI_CFI_W-1:0] bp_p3_cfi,
    output wire [    `DMI_VA_W-1:0] bp_p3_target,

    // RECOVERY
    input wire                     ftq_rec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `DMI_SRC_W-1:0] ftq_rec_src,     // every source repairs the same way
    input wire [      FTQ_IDX_W:0] ftq_rec_ptr,     // wrap bit not needed to index
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`DMI_HW_IDX_W-1:0] ftq_rec_offset,
    input wire [  `DMI_KIND_W-1:0] ftq_rec_kind,
    input wire [    `DMI_VA_W-1:0] ftq_rec_target,
    input wire [    `DMI_VA_W-1:0] ftq_rec_start,

    // COMMIT TRAINING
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

    // EVENTS
    output wire bp_ras_drop
);

  // BTB ENTRY FIELDS
  localparam BTB_ENTRY_W = 128;
  localparam BTB_WAYS = 4;
  localparam TAG_W = 20;
  localparam LOW_W = 20;
  localparam UPPER_W = `DMI_VA_W - LOW_W - 1;

  // TABLE SIZES
  localparam BTB_SET_W = 10;
  localparam BIM_INDEX_W = 12;
  localparam BIM_ROW_W = 8;
  localparam SWEEP_W = 10;  // 512 cycles and a done state
  localparam RAS_STATE_W = 18;
  localparam TABLES = 6;
  localparam HIST_W = 305;
  localparam HIST_SPLIT = 22;  // pointer and leaving bits below, folds above
  localparam SLOTS_W = 10;
  localparam TAGE_SNAP_W = TABLES * 58;
  localparam META_W = BTB_ENTRY_W + 25 + TAGE_SNAP_W + 10;

  // ITTAGE SIZES
  localparam ITT_TABLES = 5;
  localparam ITT_INDEX_W = 9;
  localparam ITT_TAG_W = 9;
  localparam ITT_ENTRY_W = 64;
  localparam ITT_META_W = 160;
  localparam ITT_FOLD_W = 26;

  // SWEEP
  reg  [SWEEP_W-1:0] sweep_count_reg;
  wire               sweeping = !sweep_count_reg[SWEEP_W-1];

  always @(posedge clk) begin
    if (rst) begin
      sweep_count_reg <= {SWEEP_W{1'b0}};
    end else if (sweeping) begin
      sweep_count_reg <= sweep_count_reg + 1'b1;
    end
  end

  // P1 BLOCK
  wire [`DMI_VA_W-1:0] p1_start;
  wire p1_taken;
  wire [`DMI_HW_IDX_W-1:0] p1_offset;
  wire [`DMI_CFI_W-1:0] p1_cfi;
  wire [`DMI_VA_W-1:0] p1_next;
  wire [1:0] p1_count;
  wire p1_last;
  wire ubtb_upd_valid;
  wire [`DMI_VA_W-1:0] ubtb_upd_start;
  wire ubtb_upd_taken;
  wire [`DMI_HW_IDX_W-1:0] ubtb_upd_offset;
  wire [`DMI_CFI_W-1:0] ubtb_upd_cfi;
  wire [`DMI_VA_W-1:0] ubtb_upd_target;
  wire [1:0] ubtb_upd_count;
  wire ubtb_upd_keep;

  // P1 HANDSHAKE
  wire p2_fire;
  wire p3_fire;
  wire [`DMI_VA_W-1:0] p2_next;
  wire [`DMI_VA_W-1:0] p3_next;

  // Reset gates no output, because it arrives late in the cycle. The FTQ and
  // every stage register clear at the same edge, so nothing written in a
  // reset cycle survives it. The P1 block is offered in an override cycle as
  // well, because the override must not reach the FTQ's F0 bypass. The FTQ
  // drops the write, which lands past its new predict pointer.
  wire p1_live = !p2_fire && !p3_fire;

  assign bp_p1_valid = 1'b1;
  assign bp_p1_start = p1_start;
  assign bp_p1_taken = p1_taken;
  assign bp_p1_offset = p1_offset;
  assign bp_p1_cfi = p1_cfi;
  assign bp_p1_target = p1_next;
  assign bp_p1_sweep = sweeping;

  wire p1_fire = p1_live && ftq_alloc_ready;

  dmi_bpu_p1 #(
      .UBTB_ENTRIES(UBTB_ENTRIES)
  ) u_p1 (
      .clk            (clk),
      .rst            (rst),
      .csr_boot_addr  (csr_boot_addr),
      .sweeping       (sweeping),
      .ftq_rec_valid  (ftq_rec_valid),
      .ftq_rec_target (ftq_rec_target),
      .p3_fire        (p3_fire),
      .p3_next        (p3_next),
      .p2_fire        (p2_fire),
      .p2_next        (p2_next),
      .p1_fire        (p1_fire),
      .p1_start       (p1_start),
      .p1_taken       (p1_taken),
      .p1_offset      (p1_offset),
      .p1_cfi         (p1_cfi),
      .p1_next        (p1_next),
      .p1_count       (p1_count),
      .p1_last        (p1_last),
      .ubtb_upd_valid (ubtb_upd_valid),
      .ubtb_upd_start (ubtb_upd_start),
      .ubtb_upd_taken (ubtb_upd_taken),
      .ubtb_upd_offset(ubtb_upd_offset),
      .ubtb_upd_cfi   (ubtb_upd_cfi),
      .ubtb_upd_target(ubtb_upd_target),
      .ubtb_upd_count (ubtb_upd_count),
      .ubtb_upd_keep  (ubtb_upd_keep)
  );

  // TABLE LOOKUP
  wire [BTB_WAYS*BTB_ENTRY_W-1:0] btb_ways;
  wire [BIM_ROW_W-1:0] bim_row;
  wire [1:0] tage_direction;
  wire [5:0] tage_provider;
  wire [1:0] tage_alt_pred;
  wire [TAGE_SNAP_W-1:0] tage_snapshot;
  wire table_sweep = sweeping && !sweep_count_reg[SWEEP_W-2];

  // RESTORED STATE
  wire rec_pending_reg;
  wire [HIST_W-1:0] rec_state;
  wire [1:0] rec_count;
  wire rec_last;

  // GLOBAL HISTORY
  wire [HIST_W-1:0] p1_hist;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] hist_p1_pointer;  // read by the reference model and checkers
  /* verilator lint_on UNUSEDSIGNAL */
  wire [197:0] hist_tage_folds;
  wire [129:0] hist_ittage_folds;
  reg [HIST_W-1:0] p2_hist_reg;
  wire [HIST_W-1:0] p3_hist_reg;
  wire [1:0] p2_count;
  wire p2_last;
  wire [1:0] p3_count_reg;
  wire p3_last_reg;

  dmi_bpu_hist #(
      .STATE_W(HIST_W)
  ) u_hist (
      .clk          (clk),
      .rst          (rst),
      .hold         (ftq_rec_valid),
      .restore      (rec_pending_reg),
      .correct      (p2_fire || p3_fire),
      .advance      (p1_fire),
      .restore_state(rec_state),
      .restore_count(rec_count),
      .restore_last (rec_last),
      .correct_state(p3_fire ? p3_hist_reg : p2_hist_reg),
      .correct_count(p3_fire ? p3_count_reg : p2_count),
      .correct_last (p3_fire ? p3_last_reg : p2_last),
      .p1_count     (p1_count),
      .p1_last      (p1_last),
      .p1_state     (p1_hist),
      .p1_pointer   (hist_p1_pointer),
      .tage_folds   (hist_tage_folds),
      .ittage_folds (hist_ittage_folds)
  );

  // P1 CANDIDATE TARGETS
  wire [    UPPER_W-1:0] upper_same = p1_start[`DMI_VA_W-1:LOW_W+1];
  wire [    UPPER_W-1:0] upper_plus = upper_same + 1'b1;
  wire [    UPPER_W-1:0] upper_minus = upper_same - 1'b1;
  wire [    UPPER_W-1:0] p1_next_upper = p1_next[`DMI_VA_W-1:LOW_W+1];

  // P1 LOOKUP LAUNCH
  wire [  BTB_SET_W-1:0] p1_btb_set;
  wire [      TAG_W-1:0] p1_btb_tag;
  wire [BIM_INDEX_W-1:0] p1_bim_index;
  wire                   lookup_en = !sweeping && ftq_alloc_ready;

  dmi_bpu_hash u_hash (
      .start    (p1_start),
      .btb_set  (p1_btb_set),
      .btb_tag  (p1_btb_tag),
      .bim_index(p1_bim_index)
  );

  // P2 REGISTERS
  reg                      p2_valid_reg;
  reg  [      FTQ_IDX_W:0] p2_ptr_reg;
  reg  [    `DMI_VA_W-1:0] p2_start_reg;
  reg                      p2_sweep_reg;
  reg  [        TAG_W-1:0] p2_tag_reg;
  reg                      p2_p1_taken_reg;
  reg  [`DMI_HW_IDX_W-1:0] p2_p1_offset_reg;
  reg  [   `DMI_CFI_W-1:0] p2_p1_cfi_reg;
  reg  [    `DMI_VA_W-1:0] p2_p1_target_reg;
  reg  [      UPPER_W-1:0] p2_upper_same_reg;
  reg  [      UPPER_W-1:0] p2_upper_plus_reg;
  reg  [      UPPER_W-1:0] p2_upper_minus_reg;
  reg                      p2_eq_same_reg;
  reg                      p2_eq_plus_reg;
  reg                      p2_eq_minus_reg;
  reg  [              1:0] p2_p1_count_reg;
  reg  [              7:0] p2_btb_count_reg;
  wire [              7:0] btb_write_count;

  always @(posedge clk) begin
    if (rst) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_fire && !ftq_rec_valid;
    end
  end

  always @(posedge clk) begin
    if (p1_fire) begin
      p2_ptr_reg <= ftq_alloc_ptr;
      p2_start_reg <= p1_start;
      p2_sweep_reg <= sweeping;
      p2_tag_reg <= p1_btb_tag;
      p2_p1_taken_reg <= p1_taken;
      p2_p1_offset_reg <= p1_offset;
      p2_p1_cfi_reg <= p1_cfi;
      p2_p1_target_reg <= p1_next;
      p2_upper_same_reg <= upper_same;
      p2_upper_plus_reg <= upper_plus;
      p2_upper_minus_reg <= upper_minus;
      p2_eq_same_reg <= p1_next_upper == upper_same;
      p2_eq_plus_reg <= p1_next_upper == upper_plus;
      p2_eq_minus_reg <= p1_next_upper == upper_minus;
      p2_p1_count_reg <= p1_count;
      p2_btb_count_reg <= btb_write_count;
      p2_hist_reg <= p1_hist;
    end
  end

  // OBSERVATION
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     tage_p2_valid = p2_valid_reg;  // read by the reference model
  wire [              5:0] tage_p2_provider = tage_provider;
  wire [              1:0] tage_p2_direction = tage_direction;
  wire [       TABLES-1:0] tage_wr_fire;
  wire [    TABLES*10-1:0] tage_wr_index;
  wire [     2*TABLES-1:0] tage_wr_slots;
  wire [    TABLES*36-1:0] tage_wr_entries;
  /* verilator lint_on UNUSEDSIGNAL */

  // P2 RESOLUTION
  wire [    `DMI_VA_W-1:0] ras_top;
  wire [     BTB_WAYS-1:0] way_valid;
  wire [              1:0] hit_way;
  wire                     btb_hit;
  wire [  BTB_ENTRY_W-1:0] hit_entry;
  wire                     p2_taken;
  wire [`DMI_HW_IDX_W-1:0] p2_offset;
  wire [   `DMI_CFI_W-1:0] p2_cfi;
  wire [    `DMI_VA_W-1:0] p2_target;
  wire                     p2_differs;
  wire [      SLOTS_W-1:0] p2_slots;
  wire [    `DMI_VA_W-1:0] p2_fall_through;

  dmi_bpu_p2 #(
      .BTB_WAYS   (BTB_WAYS),
      .BTB_ENTRY_W(BTB_ENTRY_W),
      .TAG_W      (TAG_W),
      .UPPER_W    (UPPER_W),
      .SLOTS_W    (SLOTS_W)
  ) u_p2 (
      .p2_start       (p2_start_reg),
      .p2_sweep       (p2_sweep_reg),
      .p2_tag         (p2_tag_reg),
      .p2_p1_taken    (p2_p1_taken_reg),
      .p2_p1_offset   (p2_p1_offset_reg),
      .p2_p1_cfi      (p2_p1_cfi_reg),
      .p2_p1_target   (p2_p1_target_reg),
      .p2_p1_count    (p2_p1_count_reg),
      .p2_upper_same  (p2_upper_same_reg),
      .p2_upper_plus  (p2_upper_plus_reg),
      .p2_upper_minus (p2_upper_minus_reg),
      .p2_eq_same     (p2_eq_same_reg),
      .p2_eq_plus     (p2_eq_plus_reg),
      .p2_eq_minus    (p2_eq_minus_reg),
      .btb_ways       (btb_ways),
      .tage_direction (tage_direction),
      .ras_top        (ras_top),
      .btb_hit        (btb_hit),
      .hit_way        (hit_way),
      .way_valid      (way_valid),
      .hit_entry      (hit_entry),
      .p2_taken       (p2_taken),
      .p2_offset      (p2_offset),
      .p2_cfi         (p2_cfi),
      .p2_target      (p2_target),
      .p2_differs     (p2_differs),
      .p2_count       (p2_count),
      .p2_slots       (p2_slots),
      .p2_fall_through(p2_fall_through)
  );

  assign p2_last = p2_taken && (p2_cfi == `DMI_CFI_BRANCH);

  // P2 OVERRIDE
  // A redirect in the same cycle wins in the FTQ and reloads P1, so the
  // override is not gated by it. The gating would close a loop through the
  // FTQ's redirect arbitration.
  assign p2_fire = p2_valid_reg && p2_differs && !p3_fire;
  assign p2_next = p2_taken ? p2_target : p2_fall_through;
  assign bp_p2_valid = p2_fire;
  assign bp_p2_ptr = p2_ptr_reg;
  assign bp_p2_taken = p2_taken;
  assign bp_p2_offset = p2_offset;
  assign bp_p2_cfi = p2_cfi;
  assign bp_p2_target = p2_next;

  // RETURN STACK AND RECOVERY
  wire [RAS_STATE_W-1:0] ras_state;
  wire p2_live = p2_valid_reg && !ftq_rec_valid && !p3_fire;
  wire ras_cm_valid;
  wire ras_cm_pop;
  wire ras_cm_push;
  wire [`DMI_VA_W-1:0] ras_cm_addr;
  wire ras_cm_free;
  wire [5:0] ras_cm_free_ptr;

  dmi_bpu_recover #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .RAS_STATE_W(RAS_STATE_W),
      .HIST_W     (HIST_W),
      .HIST_SPLIT (HIST_SPLIT),
      .SLOTS_W    (SLOTS_W)
  ) u_recover (
      .clk            (clk),
      .rst            (rst),
      .ftq_rec_valid  (ftq_rec_valid),
      .ftq_rec_ptr    (ftq_rec_ptr),
      .ftq_rec_offset (ftq_rec_offset),
      .ftq_rec_kind   (ftq_rec_kind),
      .ftq_rec_start  (ftq_rec_start),
      .p2_valid       (p2_valid_reg),
      .p2_live        (p2_live),
      .p3_fire        (p3_fire),
      .p2_ptr         (p2_ptr_reg),
      .p2_hist        (p2_hist_reg),
      .p2_slots       (p2_slots),
      .p2_taken       (p2_taken),
      .p2_cfi         (p2_cfi),
      .p2_fall_through(p2_fall_through),
      .ras_top        (ras_top),
      .ras_state      (ras_state),
      .ras_cm_valid   (ras_cm_valid),
      .ras_cm_pop     (ras_cm_pop),
      .ras_cm_push    (ras_cm_push),
      .ras_cm_addr    (ras_cm_addr),
      .ras_cm_free    (ras_cm_free),
      .ras_cm_free_ptr(ras_cm_free_ptr),
      .ras_drop       (bp_ras_drop),
      .rec_pending_reg(rec_pending_reg),
      .rec_state      (rec_state),
      .rec_count      (rec_count),
      .rec_last       (rec_last)
  );

  // P3 AND ITTAGE
  wire                              p3_valid_reg;
  wire [               FTQ_IDX_W:0] p3_ptr_reg;
  wire                              p3_taken_reg;
  wire [         `DMI_HW_IDX_W-1:0] p3_offset_reg;
  wire [            `DMI_CFI_W-1:0] p3_cfi_reg;
  wire [                META_W-1:0] p3_meta_reg;
  wire [            ITT_META_W-1:0] itt_meta;
  wire [            ITT_TABLES-1:0] itt_wr_valid;
  wire [            ITT_TABLES-1:0] itt_wr_ready;
  wire [ITT_TABLES*ITT_INDEX_W-1:0] itt_wr_index;
  wire [ITT_TABLES*ITT_ENTRY_W-1:0] itt_wr_entry;

  dmi_bpu_p3 #(
      .FTQ_IDX_W  (FTQ_IDX_W),
      .HIST_W     (HIST_W),
      .META_W     (META_W),
      .BTB_WAYS   (BTB_WAYS),
      .BTB_ENTRY_W(BTB_ENTRY_W),
      .TAGE_SNAP_W(TAGE_SNAP_W),
      .RAS_STATE_W(RAS_STATE_W),
      .BIM_ROW_W  (BIM_ROW_W),
      .ITT_TABLES (ITT_TABLES),
      .ITT_INDEX_W(ITT_INDEX_W),
      .ITT_TAG_W  (ITT_TAG_W),
      .ITT_ENTRY_W(ITT_ENTRY_W),
      .ITT_META_W (ITT_META_W),
      .ITT_FOLD_W (ITT_FOLD_W)
  ) u_p3 (
      .clk              (clk),
      .rst              (rst),
      .lookup_en        (lookup_en),
      .p1_start         (p1_start),
      .hist_ittage_folds(hist_ittage_folds),
      .p1_fire          (p1_fire),
      .sweeping         (sweeping),
      .p2_valid         (p2_valid_reg),
      .p2_live          (p2_live),
      .p2_ptr           (p2_ptr_reg),
      .p2_taken         (p2_taken),
      .p2_offset        (p2_offset),
      .p2_cfi           (p2_cfi),
      .p2_next          (p2_next),
      .p2_hist          (p2_hist_reg),
      .p2_count         (p2_count),
      .p2_last          (p2_last),
      .tage_direction   (tage_direction),
      .tage_provider    (tage_provider),
      .tage_alt_pred    (tage_alt_pred),
      .tage_snapshot    (tage_snapshot),
      .p2_btb_count     (p2_btb_count_reg),
      .ras_state        (ras_state),
      .bim_row          (bim_row),
      .way_valid        (way_valid),
      .hit_way          (hit_way),
      .btb_hit          (btb_hit),
      .hit_entry        (hit_entry),
      .p3_valid_reg     (p3_valid_reg),
      .p3_ptr_reg       (p3_ptr_reg),
      .p3_taken_reg     (p3_taken_reg),
      .p3_offset_reg    (p3_offset_reg),
      .p3_cfi_reg       (p3_cfi_reg),
      .p3_hist_reg      (p3_hist_reg),
      .p3_count_reg     (p3_count_reg),
      .p3_last_reg      (p3_last_reg),
      .p3_meta_reg      (p3_meta_reg),
      .itt_meta         (itt_meta),
      .p3_fire          (p3_fire),
      .p3_next          (p3_next),
      .itt_wr_valid     (itt_wr_valid),
      .itt_wr_ready     (itt_wr_ready),
      .itt_wr_index     (itt_wr_index),
      .itt_wr_entry     (itt_wr_entry),
      .table_sweep      (table_sweep),
      .sweep_row        (sweep_count_reg[SWEEP_W-3:0])
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ITT_TABLES-1:0] itt_wr_fire = itt_wr_valid & itt_wr_ready;  // read by the reference model
  /* verilator lint_on UNUSEDSIGNAL */

  // P3 OVERRIDE
  assign bp_p3_valid = p3_fire;
  assign bp_p3_ptr = p3_ptr_reg;
  assign bp_p3_taken = p3_taken_reg;
  assign bp_p3_offset = p3_offset_reg;
  assign bp_p3_cfi = p3_cfi_reg;
  assign bp_p3_target = p3_next;

  // TABLES AND TRAINING
  dmi_bpu_tables #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .META_W     (META_W),
      .BTB_WAYS   (BTB_WAYS),
      .BTB_ENTRY_W(BTB_ENTRY_W),
      .BTB_SET_W  (BTB_SET_W),
      .BIM_INDEX_W(BIM_INDEX_W),
      .BIM_ROW_W  (BIM_ROW_W),
      .TABLES     (TABLES),
      .TAGE_SNAP_W(TAGE_SNAP_W),
      .SWEEP_W    (SWEEP_W),
      .ITT_TABLES (ITT_TABLES),
      .ITT_INDEX_W(ITT_INDEX_W),
      .ITT_ENTRY_W(ITT_ENTRY_W),
      .ITT_META_W (ITT_META_W)
  ) u_tables (
      .clk              (clk),
      .rst              (rst),
      .lookup_en        (lookup_en),
      .p1_fire          (p1_fire),
      .p1_start         (p1_start),
      .p1_btb_set       (p1_btb_set),
      .p1_bim_index     (p1_bim_index),
      .hist_tage_folds  (hist_tage_folds),
      .btb_ways         (btb_ways),
      .bim_row          (bim_row),
      .tage_direction   (tage_direction),
      .tage_provider    (tage_provider),
      .tage_alt_pred    (tage_alt_pred),
      .tage_snapshot    (tage_snapshot),
      .btb_write_count  (btb_write_count),
      .meta_wr_valid    (p3_valid_reg),
      .meta_wr_index    (p3_ptr_reg[FTQ_IDX_W-1:0]),
      .meta_wr_data     (p3_meta_reg),
      .itt_meta_wr_data (itt_meta),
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
      .itt_wr_valid     (itt_wr_valid),
      .itt_wr_ready     (itt_wr_ready),
      .itt_wr_index     (itt_wr_index),
      .itt_wr_entry     (itt_wr_entry),
      .ras_cm_valid     (ras_cm_valid),
      .ras_cm_pop       (ras_cm_pop),
      .ras_cm_push      (ras_cm_push),
      .ras_cm_addr      (ras_cm_addr),
      .ras_cm_free      (ras_cm_free),
      .ras_cm_free_ptr  (ras_cm_free_ptr),
      .tage_wr_fire     (tage_wr_fire),
      .tage_wr_index    (tage_wr_index),
      .tage_wr_slots    (tage_wr_slots),
      .tage_wr_entries  (tage_wr_entries),
      .sweeping         (sweeping),
      .table_sweep      (table_sweep),
      .sweep_count      (sweep_count_reg[SWEEP_W-2:0])
  );

endmodule

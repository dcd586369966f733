// Commit training, metadata regfile and the per-table update queues.
`include "dmi_defs.vh"

module dmi_bpu_train #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter META_W = 145,
    parameter BTB_ENTRY_W = 128,
    parameter QUEUE_DEPTH = 4,
    parameter QUEUE_W = 2,
    parameter ITT_META_W = 160
) (
    input wire clk,
    input wire rst,

    // METADATA WRITE AT P3
    input wire                  meta_wr_valid,
    input wire [ FTQ_IDX_W-1:0] meta_wr_index,
    input wire [    META_W-1:0] meta_wr_data,
    input wire [ITT_META_W-1:0] itt_meta_wr_data,

    // COMMIT
    input  wire                       ftq_cm_valid,
    output wire                       bp_cm_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        FTQ_IDX_W:0] ftq_cm_ptr,         // wrap bit not needed to index
    /* verilator lint_on UNUSEDSIGNAL */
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

    // BTB WRITE
    output wire                   btb_wr_valid,
    input  wire                   btb_wr_ready,
    output wire [            9:0] btb_wr_set,
    output wire [            1:0] btb_wr_way,
    output wire [BTB_ENTRY_W-1:0] btb_wr_entry,

    // BIMODAL WRITE
    output wire        bim_wr_valid,
    input  wire        bim_wr_ready,
    output wire [11:0] bim_wr_index,
    output wire [ 7:0] bim_wr_row,

    // ITTAGE WRITES
    output wire [  4:0] itt_wr_valid,
    input  wire [  4:0] itt_wr_ready,
    output wire [ 44:0] itt_wr_index,
    output wire [319:0] itt_wr_entry,

    // COMMITTED RAS
    output wire                 ras_cm_valid,
    output wire                 ras_cm_pop,
    output wire                 ras_cm_push,
    output wire [`DMI_VA_W-1:0] ras_cm_addr,
    output wire                 ras_cm_free,
    output wire [          5:0] ras_cm_free_ptr
);

  // BTB ENTRY FIELDS
  localparam TAG_W = 20;
  localparam SLOT_W = 30;
  localparam SLOT0_LSB = 22;
  localparam SLOT_OFFSET_LSB = 1;
  localparam SLOT_CFI_LSB = 5;
  localparam SLOT_CODE_LSB = 8;
  localparam SLOT_LOW_LSB = 10;
  localparam LOW_W = 20;
  localparam USED_W = SLOT0_LSB + 2 * SLOT_W;
  localparam CODE_SAME = 2'd0;
  localparam CODE_PLUS = 2'd1;
  localparam CODE_MINUS = 2'd2;
  localparam CODE_NONE = 2'd3;
  localparam UPPER_W = `DMI_VA_W - LOW_W - 1;
  localparam [`DMI_VA_W-1:0] HALFWORD = 2;

  // METADATA FIELDS
  localparam META_HIT = BTB_ENTRY_W;
  localparam META_WAY_LSB = BTB_ENTRY_W + 1;
  localparam META_WAY_VALID_LSB = BTB_ENTRY_W + 3;
  localparam META_BIM_LSB = BTB_ENTRY_W + 7;
  localparam META_WPTR_LSB = BTB_ENTRY_W + 11;

  localparam BTB_FIFO_W = 10 + 2 + BTB_ENTRY_W;
  localparam BIM_FIFO_W = 12 + 4;

  // ACCEPT
  reg  [QUEUE_W:0] btb_count_reg;
  reg  [QUEUE_W:0] bim_count_reg;
  reg              stage_valid_reg;
  wire [QUEUE_W:0] stage_extra = {{QUEUE_W{1'b0}}, stage_valid_reg};

  wire             itt_ready;

  assign bp_cm_ready = !rst && itt_ready &&
                       ((btb_count_reg + stage_extra) < QUEUE_DEPTH) &&
                       ((bim_count_reg + stage_extra) < QUEUE_DEPTH);

  wire accept = ftq_cm_valid && bp_cm_ready;

  // METADATA REGFILE
  // The FTQ frees an entry when the backend commits it, so with a full FTQ
  // and a stalled commit the row can be reallocated and rewritten at P3
  // before training takes the commit. The row is therefore read in the first
  // cycle the commit is offered, and the read data is held until acceptance.
  reg  meta_held_reg;

  always @(posedge clk) begin
    if (rst) begin
      meta_held_reg <= 1'b0;
    end else begin
      meta_held_reg <= ftq_cm_valid && !accept;
    end
  end

  wire              meta_rd_en = ftq_cm_valid && !meta_held_reg;
  wire [META_W-1:0] meta;

  dmi_ram_1r1w #(
      .DEPTH (FTQ_ENTRIES),
      .WIDTH (META_W),
      .ADDR_W(FTQ_IDX_W)
  ) u_meta (
      .clk    (clk),
      .rd_en  (meta_rd_en),
      .rd_addr(ftq_cm_ptr[FTQ_IDX_W-1:0]),
      .rd_data(meta),
      .wr_en  (meta_wr_valid),
      .wr_addr(meta_wr_index),
      .wr_data(meta_wr_data)
  );

  // COMMIT STAGE
  reg  [      `DMI_VA_W-1:0] start_reg;
  reg                        taken_reg;
  reg  [  `DMI_HW_IDX_W-1:0] offset_reg;
  reg  [     `DMI_CFI_W-1:0] cfi_reg;
  reg  [      `DMI_VA_W-1:0] target_reg;
  reg                        skip_reg;
  reg                        except_reg;
  reg  [                1:0] br_valid_reg;
  reg  [2*`DMI_HW_IDX_W-1:0] br_offset_reg;
  reg  [   2*`DMI_CFI_W-1:0] br_cfi_reg;
  reg  [    2*`DMI_VA_W-1:0] br_target_reg;
  reg                        br_more_reg;

  wire                       except = ftq_cm_redirected && (ftq_cm_kind == `DMI_KIND_EXCEPT);

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      start_reg <= ftq_cm_start;
      taken_reg <= ftq_cm_taken;
      offset_reg <= ftq_cm_offset;
      cfi_reg <= ftq_cm_cfi;
      target_reg <= ftq_cm_target;
      skip_reg <= ftq_cm_sweep || except;
      except_reg <= except;
      br_valid_reg <= ftq_cm_br_valid;
      br_offset_reg <= ftq_cm_br_offset;
      br_cfi_reg <= ftq_cm_br_cfi;
      br_target_reg <= ftq_cm_br_target;
      br_more_reg <= ftq_cm_br_more;
    end
  end

  wire train = stage_valid_reg && !skip_reg;

  // MICRO BTB
  assign ubtb_upd_valid = train;
  assign ubtb_upd_start = start_reg;
  assign ubtb_upd_taken = taken_reg;
  assign ubtb_upd_offset = offset_reg;
  assign ubtb_upd_cfi = cfi_reg;
  assign ubtb_upd_target = target_reg;

  // COMMITTED RAS
  wire cfi_push = (cfi_reg == `DMI_CFI_CALL) || (cfi_reg == `DMI_CFI_ICALL) ||
                  (cfi_reg == `DMI_CFI_RETCALL);
  wire cfi_pop = (cfi_reg == `DMI_CFI_RET) || (cfi_reg == `DMI_CFI_RETCALL);
  wire [`DMI_VA_W-1:0] fall_through = start_reg +
      {{(`DMI_VA_W - `DMI_HW_IDX_W - 2) {1'b0}}, offset_reg, 1'b0} + HALFWORD;

  assign ras_cm_valid = stage_valid_reg && !except_reg && taken_reg;
  assign ras_cm_pop = cfi_pop;
  assign ras_cm_push = cfi_push;
  assign ras_cm_addr = fall_through;
  assign ras_cm_free = stage_valid_reg;
  assign ras_cm_free_ptr = meta[META_WPTR_LSB+:6];

  // TABLE INDICES
  wire [9:0] btb_set;
  wire [TAG_W-1:0] btb_tag;
  wire [11:0] bim_index;

  dmi_bpu_hash u_hash (
      .start    (start_reg),
      .btb_set  (btb_set),
      .btb_tag  (btb_tag),
      .bim_index(bim_index)
  );

  // SNAPSHOT
  wire    [  BTB_ENTRY_W-1:0] old_entry = meta[BTB_ENTRY_W-1:0];
  wire                        old_hit = meta[META_HIT];
  wire    [              1:0] old_way = meta[META_WAY_LSB+:2];
  wire    [              3:0] old_way_valid = meta[META_WAY_VALID_LSB+:4];
  wire    [              3:0] old_bim = meta[META_BIM_LSB+:4];

  // NEW BTB SLOTS
  wire    [      UPPER_W-1:0] start_upper = start_reg[`DMI_VA_W-1:LOW_W+1];
  reg     [       SLOT_W-1:0] new_slot                                     [0:1];
  reg     [              3:0] new_bim;
  reg                         any_branch;
  reg     [      UPPER_W-1:0] slot_upper;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [    `DMI_VA_W-1:0] slot_target;  // halfword aligned
  /* verilator lint_on UNUSEDSIGNAL */
  reg                         slot_has_target;
  reg     [              1:0] slot_code;
  reg     [`DMI_HW_IDX_W-1:0] slot_offset;
  reg     [   `DMI_CFI_W-1:0] slot_cfi;
  reg                         slot_exit;
  reg     [              1:0] old_ctr;
  reg     [       SLOT_W-1:0] old_slot;
  integer                     slot;

  always @(*) begin
    new_bim = old_bim;
    any_branch = 1'b0;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      slot_offset = br_offset_reg[slot*`DMI_HW_IDX_W+:`DMI_HW_IDX_W];
      slot_cfi = br_cfi_reg[slot*`DMI_CFI_W+:`DMI_CFI_W];
      slot_exit = taken_reg && (offset_reg == slot_offset);
      old_slot = old_entry[SLOT0_LSB+slot*SLOT_W+:SLOT_W];

      // Target source by type
      slot_has_target = 1'b1;
      slot_target = br_target_reg[slot*`DMI_VA_W+:`DMI_VA_W];
      if ((slot_cfi == `DMI_CFI_IJUMP) || (slot_cfi == `DMI_CFI_ICALL)) begin
        slot_target = target_reg;
        slot_has_target = slot_exit;
      end else if ((slot_cfi == `DMI_CFI_RET) || (slot_cfi == `DMI_CFI_RETCALL)) begin
        slot_target = {`DMI_VA_W{1'b0}};
        slot_has_target = 1'b0;
      end

      // Compress to low bits and an upper-bits code
      slot_upper = slot_target[`DMI_VA_W-1:LOW_W+1];
      if (!slot_has_target) begin
        slot_code = CODE_NONE;
      end else if (slot_upper == start_upper) begin
        slot_code = CODE_SAME;
      end else if (slot_upper == start_upper + 1'b1) begin
        slot_code = CODE_PLUS;
      end else if (slot_upper == start_upper - 1'b1) begin
        slot_code = CODE_MINUS;
      end else begin
        slot_code = CODE_NONE;
      end

      new_slot[slot] = {SLOT_W{1'b0}};
      if (br_valid_reg[slot]) begin
        new_slot[slot][0] = 1'b1;
        new_slot[slot][SLOT_OFFSET_LSB+:`DMI_HW_IDX_W] = slot_offset;
        new_slot[slot][SLOT_CFI_LSB+:`DMI_CFI_W] = slot_cfi;
        new_slot[slot][SLOT_CODE_LSB+:2] = slot_code;
        if (slot_code != CODE_NONE) begin
          new_slot[slot][SLOT_LOW_LSB+:LOW_W] = slot_target[LOW_W:1];
        end
      end

      // An indirect slot that is not the exit keeps its old target
      if (br_valid_reg[slot] && !slot_has_target && old_hit && old_slot[0] &&
          ((slot_cfi == `DMI_CFI_IJUMP) || (slot_cfi == `DMI_CFI_ICALL)) &&
          (old_slot[SLOT_OFFSET_LSB+:`DMI_HW_IDX_W] == slot_offset) &&
          (old_slot[SLOT_CFI_LSB+:`DMI_CFI_W] == slot_cfi)) begin
        new_slot[slot][SLOT_CODE_LSB+:2] = old_slot[SLOT_CODE_LSB+:2];
        new_slot[slot][SLOT_LOW_LSB+:LOW_W] = old_slot[SLOT_LOW_LSB+:LOW_W];
      end

      // Bimodal counter of the slot
      old_ctr = old_bim[slot*2+:2];
      if (br_valid_reg[slot] && (slot_cfi == `DMI_CFI_BRANCH)) begin
        any_branch = 1'b1;
        if (slot_exit && (old_ctr != 2'd3)) begin
          new_bim[slot*2+:2] = old_ctr + 1'b1;
        end else if (!slot_exit && (old_ctr != 2'd0)) begin
          new_bim[slot*2+:2] = old_ctr - 1'b1;
        end
      end
    end
  end

  // NEW BTB ENTRY
  wire new_valid = |br_valid_reg;
  wire [BTB_ENTRY_W-1:0] new_entry = new_valid ?
      {{(BTB_ENTRY_W - USED_W) {1'b0}}, new_slot[1], new_slot[0], br_more_reg, btb_tag, 1'b1} :
      {BTB_ENTRY_W{1'b0}};

  // VICTIM WAY
  reg [1:0] victim_reg;  // round-robin when every way is valid
  reg [1:0] free_way;
  reg free_found;
  integer way;

  always @(*) begin
    free_way   = 2'd0;
    free_found = 1'b0;
    for (way = 3; way >= 0; way = way - 1) begin
      if (!old_way_valid[way]) begin
        free_way   = way[1:0];
        free_found = 1'b1;
      end
    end
  end

  wire btb_push = train && (new_valid || old_hit) && !(old_hit && (new_entry == old_entry));
  wire use_victim = btb_push && !old_hit && !free_found;
  wire [1:0] write_way = old_hit ? old_way : (free_found ? free_way : victim_reg);
  wire bim_push = train && any_branch && (new_bim != old_bim);

  always @(posedge clk) begin
    if (rst) begin
      victim_reg <= 2'd0;
    end else if (use_victim) begin
      victim_reg <= victim_reg + 1'b1;
    end
  end

  // ITTAGE
  dmi_ittage_train #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .META_W     (ITT_META_W),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .QUEUE_W    (QUEUE_W)
  ) u_ittage_train (
      .clk              (clk),
      .rst              (rst),
      .meta_wr_valid    (meta_wr_valid),
      .meta_wr_index    (meta_wr_index),
      .meta_wr_data     (itt_meta_wr_data),
      .meta_rd_en       (meta_rd_en),
      .meta_rd_index    (ftq_cm_ptr[FTQ_IDX_W-1:0]),
      .accept           (accept),
      .ftq_cm_redirected(ftq_cm_redirected),
      .ftq_cm_kind      (ftq_cm_kind),
      .stage_valid      (stage_valid_reg),
      .train            (train),
      .taken            (taken_reg),
      .cfi              (cfi_reg),
      .target           (target_reg),
      .start            (start_reg),
      .ready            (itt_ready),
      .wr_valid         (itt_wr_valid),
      .wr_ready         (itt_wr_ready),
      .wr_index         (itt_wr_index),
      .wr_entry         (itt_wr_entry)
  );

  // BTB QUEUE
  reg [BTB_FIFO_W-1:0] btb_fifo[0:QUEUE_DEPTH-1];
  reg [QUEUE_W-1:0] btb_head_reg;
  reg [QUEUE_W-1:0] btb_tail_reg;
  wire btb_pop = btb_wr_valid && btb_wr_ready;

  assign btb_wr_valid = btb_count_reg != {(QUEUE_W + 1) {1'b0}};
  assign {btb_wr_set, btb_wr_way, btb_wr_entry} = btb_fifo[btb_head_reg];

  always @(posedge clk) begin
    if (rst) begin
      btb_head_reg  <= {QUEUE_W{1'b0}};
      btb_tail_reg  <= {QUEUE_W{1'b0}};
      btb_count_reg <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      if (btb_push) begin
        btb_tail_reg <= btb_tail_reg + 1'b1;
      end
      if (btb_pop) begin
        btb_head_reg <= btb_head_reg + 1'b1;
      end
      btb_count_reg <= btb_count_reg + {{QUEUE_W{1'b0}}, btb_push} - {{QUEUE_W{1'b0}}, btb_pop};
    end
  end

  always @(posedge clk) begin
    if (btb_push) begin
      btb_fifo[btb_tail_reg] <= {btb_set, write_way, new_entry};
    end
  end

  // BIMODAL QUEUE
  reg [BIM_FIFO_W-1:0] bim_fifo[0:QUEUE_DEPTH-1];
  reg [QUEUE_W-1:0] bim_head_reg;
  reg [QUEUE_W-1:0] bim_tail_reg;
  wire bim_pop = bim_wr_valid && bim_wr_ready;
  wire [3:0] bim_head_row;

  assign bim_wr_valid = bim_count_reg != {(QUEUE_W + 1) {1'b0}};
  assign {bim_wr_index, bim_head_row} = bim_fifo[bim_head_reg];
  assign bim_wr_row = {4'd0, bim_head_row};

  always @(posedge clk) begin
    if (rst) begin
      bim_head_reg  <= {QUEUE_W{1'b0}};
      bim_tail_reg  <= {QUEUE_W{1'b0}};
      bim_count_reg <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      if (bim_push) begin
        bim_tail_reg <= bim_tail_reg + 1'b1;
      end
      if (bim_pop) begin
        bim_head_reg <= bim_head_reg + 1'b1;
      end
      bim_count_reg <= bim_count_reg + {{QUEUE_W{1'b0}}, bim_push} - {{QUEUE_W{1'b0}}, bim_pop};
    end
  end

  always @(posedge clk) begin
    if (bim_push) begin
      bim_fifo[bim_tail_reg] <= {bim_index, new_bim};
    end
  end

endmodule

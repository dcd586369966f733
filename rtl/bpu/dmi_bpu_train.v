// Commit training, metadata regfile and the per-table update queues.
`include "dmi_defs.vh"

module dmi_bpu_train #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter META_W = 511,
    parameter BTB_ENTRY_W = 128,
    parameter TABLES = 6,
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
    output wire [              1:0] ubtb_upd_count,
    output wire                     ubtb_upd_keep,

    // BTB WRITE
    output wire                   btb_wr_valid,
    input  wire                   btb_wr_ready,
    output wire [            9:0] btb_wr_set,
    output wire [            1:0] btb_wr_way,
    output wire [BTB_ENTRY_W-1:0] btb_wr_entry,
    input  wire                   btb_sweep,
    output wire [            7:0] btb_write_count,

    // BIMODAL WRITE
    output wire        bim_wr_valid,
    input  wire        bim_wr_ready,
    output wire [11:0] bim_wr_index,
    output wire [ 7:0] bim_wr_row,

    // TAGGED TABLE WRITES
    output wire [   TABLES-1:0] tage_wr_valid,
    input  wire [   TABLES-1:0] tage_wr_ready,
    output wire [TABLES*10-1:0] tage_wr_index,
    output wire [ 2*TABLES-1:0] tage_wr_slots,
    output wire [TABLES*36-1:0] tage_wr_entries,
    output wire                 use_alt,          // counter at 8 or more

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
  localparam META_COUNT_LSB = BTB_ENTRY_W + 17;
  localparam META_TAGE_LSB = BTB_ENTRY_W + 25;
  localparam TAGE_SNAP_W = 58;
  localparam META_SLOT_LSB = META_TAGE_LSB + TABLES * TAGE_SNAP_W;
  localparam TAGE_FIFO_W = 10 + 2 + 36;
  localparam LOG_DEPTH = 8;

  localparam BTB_FIFO_W = 10 + 2 + BTB_ENTRY_W;
  localparam BIM_FIFO_W = 12 + 4;

  // ACCEPT
  reg  [ QUEUE_W:0] btb_count_reg;
  reg  [ QUEUE_W:0] bim_count_reg;
  reg               stage_valid_reg;
  wire [ QUEUE_W:0] stage_extra = {{QUEUE_W{1'b0}}, stage_valid_reg};

  wire [TABLES-1:0] tage_room;

  wire              itt_ready;

  assign bp_cm_ready = itt_ready &&
                       ((btb_count_reg + stage_extra) < QUEUE_DEPTH) &&
                       ((bim_count_reg + stage_extra) < QUEUE_DEPTH) && (&tage_room);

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

  // CUT AT THE SECOND BRANCH
  // A block cut at its second branch ends there, so its records show no
  // further branch. The not-taken exit at that branch keeps the cut in the
  // BTB and the exit in the micro BTB.
  wire [`DMI_HW_IDX_W-1:0] second_offset = br_offset_reg[`DMI_HW_IDX_W+:`DMI_HW_IDX_W];
  wire ended_at_second = !taken_reg && br_valid_reg[1] && (offset_reg == second_offset) &&
                         (offset_reg != {`DMI_HW_IDX_W{1'b1}});

  // MICRO BTB
  reg [1:0] branch_count;
  integer record;

  always @(*) begin
    branch_count = 2'd0;
    for (record = 0; record < 2; record = record + 1) begin
      if (br_valid_reg[record] && (br_cfi_reg[record*`DMI_CFI_W+:`DMI_CFI_W] == `DMI_CFI_BRANCH) &&
          (br_offset_reg[record*`DMI_HW_IDX_W+:`DMI_HW_IDX_W] <= offset_reg)) begin
        branch_count = branch_count + 2'd1;
      end
    end
  end

  assign ubtb_upd_valid = train;
  assign ubtb_upd_start = start_reg;
  assign ubtb_upd_taken = taken_reg;
  assign ubtb_upd_offset = offset_reg;
  assign ubtb_upd_cfi = cfi_reg;
  assign ubtb_upd_target = taken_reg ? target_reg : fall_through;
  assign ubtb_upd_count = branch_count;
  assign ubtb_upd_keep   = taken_reg || ended_at_second ||
                           ((offset_reg == {`DMI_HW_IDX_W{1'b1}}) && (branch_count != 2'd0));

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
  reg                         slot_indirect;
  reg                         slot_return;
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
      // A return takes its target from the return stack, so its slot stores
      // no target and always carries the code of an unknown one.
      slot_indirect = (slot_cfi == `DMI_CFI_IJUMP) || (slot_cfi == `DMI_CFI_ICALL);
      slot_return = (slot_cfi == `DMI_CFI_RET) || (slot_cfi == `DMI_CFI_RETCALL);
      slot_target = slot_indirect ? target_reg : br_target_reg[slot*`DMI_VA_W+:`DMI_VA_W];
      slot_has_target = !slot_return && (!slot_indirect || slot_exit);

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
  wire new_cut = br_more_reg || ended_at_second;
  wire new_valid = |br_valid_reg;
  wire [BTB_ENTRY_W-1:0] new_entry = new_valid ?
      {{(BTB_ENTRY_W - USED_W) {1'b0}}, new_slot[1], new_slot[0], new_cut, btb_tag, 1'b1} :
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

  // PENDING AND WRITTEN INSTALLS
  // The snapshot can predate a queued or written update of the same block,
  // so the way comes from the newest of those first. A block that missed
  // with a snapshot older than the write log is dropped, because it may
  // have been installed since.
  reg [BTB_FIFO_W-1:0] btb_fifo[0:QUEUE_DEPTH-1];
  reg [QUEUE_W-1:0] btb_head_reg;
  reg [LOG_DEPTH-1:0] log_valid_reg;
  reg [9:0] log_set_reg[0:LOG_DEPTH-1];
  reg [1:0] log_way_reg[0:LOG_DEPTH-1];
  reg [TAG_W:0] log_key_reg[0:LOG_DEPTH-1];  // entry bits 20:0
  reg [7:0] write_count_reg;
  reg pending_found;
  reg [1:0] pending_way;
  reg logged_found;
  reg [1:0] logged_way;
  reg [QUEUE_W-1:0] fifo_index;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [BTB_FIFO_W-1:0] fifo_entry;  // set, way, valid and tag are compared
  /* verilator lint_on UNUSEDSIGNAL */
  integer age;
  integer log_index;

  wire [TAG_W:0] block_key = {btb_tag, 1'b1};

  always @(*) begin
    pending_found = 1'b0;
    pending_way = 2'd0;
    fifo_index = btb_head_reg;
    fifo_entry = btb_fifo[btb_head_reg];
    for (age = 0; age < QUEUE_DEPTH; age = age + 1) begin
      fifo_index = btb_head_reg + age[QUEUE_W-1:0];
      fifo_entry = btb_fifo[fifo_index];
      if ((age < btb_count_reg) && (fifo_entry[BTB_FIFO_W-1-:10] == btb_set) &&
          (fifo_entry[TAG_W:0] == block_key)) begin
        pending_found = 1'b1;
        pending_way   = fifo_entry[BTB_ENTRY_W+:2];
      end
    end
    logged_found = 1'b0;
    logged_way   = 2'd0;
    for (log_index = LOG_DEPTH - 1; log_index >= 0; log_index = log_index - 1) begin
      if (log_valid_reg[log_index] && (log_set_reg[log_index] == btb_set) &&
          (log_key_reg[log_index] == block_key)) begin
        logged_found = 1'b1;
        logged_way   = log_way_reg[log_index];
      end
    end
  end

  wire [7:0] snapshot_age = write_count_reg - meta[META_COUNT_LSB+:8];
  wire install_stale = !old_hit && !pending_found && !logged_found && (snapshot_age > LOG_DEPTH);
  wire btb_push = train && (new_valid || old_hit) && !(old_hit && (new_entry == old_entry)) &&
                  !install_stale;
  wire use_victim = btb_push && !pending_found && !logged_found && !old_hit && !free_found;
  wire [1:0] write_way = pending_found ? pending_way :
                         logged_found ? logged_way :
                         old_hit ? old_way :
                         free_found ? free_way : victim_reg;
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

  // BTB WRITE LOG
  integer shift_index;
  wire btb_written = btb_pop && !btb_sweep;

  assign btb_write_count = write_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      log_valid_reg   <= {LOG_DEPTH{1'b0}};
      write_count_reg <= 8'd0;
    end else if (btb_written) begin
      log_valid_reg   <= {log_valid_reg[LOG_DEPTH-2:0], 1'b1};
      write_count_reg <= write_count_reg + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (btb_written) begin
      log_set_reg[0] <= btb_wr_set;
      log_way_reg[0] <= btb_wr_way;
      log_key_reg[0] <= btb_wr_entry[TAG_W:0];
      for (shift_index = 1; shift_index < LOG_DEPTH; shift_index = shift_index + 1) begin
        log_set_reg[shift_index] <= log_set_reg[shift_index-1];
        log_way_reg[shift_index] <= log_way_reg[shift_index-1];
        log_key_reg[shift_index] <= log_key_reg[shift_index-1];
      end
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

  // TAGGED TABLES
  reg  [          3:0] use_alt_reg;
  wire [          3:0] use_alt_next;
  wire [          1:0] slot_train;
  wire [          1:0] slot_outcome;
  wire [   TABLES-1:0] tage_push;
  wire [TABLES*10-1:0] tage_push_index;
  wire [ 2*TABLES-1:0] tage_push_slots;
  wire [TABLES*36-1:0] tage_push_entries;

  genvar train_slot;
  generate
    for (train_slot = 0; train_slot < 2; train_slot = train_slot + 1) begin : g_slot_train
      assign slot_train[train_slot] = train && br_valid_reg[train_slot] &&
          (br_cfi_reg[train_slot*`DMI_CFI_W+:`DMI_CFI_W] == `DMI_CFI_BRANCH);
      assign slot_outcome[train_slot] = taken_reg &&
          (br_offset_reg[train_slot*`DMI_HW_IDX_W+:`DMI_HW_IDX_W] == offset_reg);
    end
  endgenerate

  dmi_bpu_tage_train #(
      .TABLES(TABLES)
  ) u_tage_train (
      .slot_train  (slot_train),
      .slot_outcome(slot_outcome),
      .snapshot    (meta[META_TAGE_LSB+:TABLES*TAGE_SNAP_W]),
      .provider    ({meta[META_SLOT_LSB+5+:3], meta[META_SLOT_LSB+:3]}),
      .alt_pred    ({meta[META_SLOT_LSB+8], meta[META_SLOT_LSB+3]}),
      .direction   ({meta[META_SLOT_LSB+9], meta[META_SLOT_LSB+4]}),
      .use_alt     (use_alt_reg),
      .use_alt_next(use_alt_next),
      .push        (tage_push),
      .push_index  (tage_push_index),
      .push_slots  (tage_push_slots),
      .push_entries(tage_push_entries)
  );

  assign use_alt = use_alt_reg[3];

  always @(posedge clk) begin
    if (rst) begin
      use_alt_reg <= 4'd8;
    end else begin
      use_alt_reg <= use_alt_next;
    end
  end

  genvar queue_table;
  generate
    for (queue_table = 0; queue_table < TABLES; queue_table = queue_table + 1) begin : g_tage_queue
      wire [QUEUE_W:0] count;

      dmi_bpu_queue #(
          .WIDTH  (TAGE_FIFO_W),
          .DEPTH  (QUEUE_DEPTH),
          .DEPTH_W(QUEUE_W)
      ) u_queue (
          .clk(clk),
          .rst(rst),
          .push(tage_push[queue_table]),
          .push_data({
            tage_push_entries[queue_table*36+:36],
            tage_push_slots[2*queue_table+:2],
            tage_push_index[queue_table*10+:10]
          }),
          .head_valid(tage_wr_valid[queue_table]),
          .head_ready(tage_wr_ready[queue_table]),
          .head_kept(!btb_sweep),
          .head_data({
            tage_wr_entries[queue_table*36+:36],
            tage_wr_slots[2*queue_table+:2],
            tage_wr_index[queue_table*10+:10]
          }),
          .count(count)
      );

      assign tage_room[queue_table] = (count + stage_extra) < QUEUE_DEPTH;
    end
  endgenerate

endmodule

// D2 exit check, early correction, stage control and lane control.
`include "dmi_defs.vh"

module dmi_d2_exit #(
    parameter FTQ_IDX_W = 6
) (
    input wire clk,
    input wire rst,

    // FROM D1
    input wire                        d1_keep,
    input wire [         FTQ_IDX_W:0] d1_ptr,
    input wire [       `DMI_VA_W-1:0] d1_start,
    input wire                        d1_succ,
    input wire [                15:0] d1_tail_parcel,
    input wire [   17*`DMI_CFI_W-1:0] d1_rec_cfi,
    input wire [    17*`DMI_VA_W-1:0] d1_rec_target,
    input wire [17*`DMI_HW_IDX_W-1:0] d1_rec_end,
    input wire                        d1_fault_valid,
    input wire [    `DMI_FAULT_W-1:0] d1_fault_code,
    input wire [   `DMI_HW_IDX_W-1:0] d1_fault_offset,
    input wire [                16:0] d1_items_n,
    input wire [                16:0] d1_items_p,
    input wire [                16:0] d1_fault_slot_n,
    input wire [                16:0] d1_fault_slot_p,
    input wire [            16*5-1:0] d1_item_slot_n,
    input wire [            16*5-1:0] d1_item_slot_p,
    input wire [16*`DMI_HW_IDX_W-1:0] d1_item_end_n,
    input wire [16*`DMI_HW_IDX_W-1:0] d1_item_end_p,
    input wire [                 4:0] d1_item_count_n,
    input wire [                 4:0] d1_item_count_p,
    input wire                        d1_fault_upper_n,
    input wire                        d1_fault_upper_p,
    input wire                        d1_tail32_n,
    input wire                        d1_tail32_p,
    input wire                        d1_short,

    // TO D1
    output wire                 d2_ready,
    output wire                 d2_correct,
    output wire                 d2_hold,
    output wire                 straddle_valid,
    output wire [  FTQ_IDX_W:0] straddle_ptr,
    output wire [`DMI_VA_W-1:0] straddle_end,
    output wire [         15:0] straddle_parcel,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_partial_flush,
    input wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,

    // EXIT RECORD READS
    output wire                     dl_d2_load,
    input  wire                     ftq_d1_taken,
    input  wire [`DMI_HW_IDX_W-1:0] ftq_d1_offset,
    input  wire [    `DMI_VA_W-1:0] ftq_d1_target,
    input  wire [    `DMI_VA_W-1:0] ftq_d2_target,

    // PREDECODE BRANCH RECORDS
    output wire                       dl_pd_valid,
    output wire [        FTQ_IDX_W:0] dl_pd_ptr,
    output wire [                1:0] dl_pd_br_valid,
    output wire [2*`DMI_HW_IDX_W-1:0] dl_pd_br_offset,
    output wire [   2*`DMI_CFI_W-1:0] dl_pd_br_cfi,
    output wire [    2*`DMI_VA_W-1:0] dl_pd_br_target,
    output wire                       dl_pd_br_more,

    // PREDECODE REDIRECT
    output wire                     dl_pdr_valid,
    input  wire                     ftq_pdr_ready,
    output wire [      FTQ_IDX_W:0] dl_pdr_ptr,
    output wire                     dl_pdr_taken,
    output wire [`DMI_HW_IDX_W-1:0] dl_pdr_offset,
    output wire [   `DMI_CFI_W-1:0] dl_pdr_cfi,
    output wire [    `DMI_VA_W-1:0] dl_pdr_target,

    // LANES TO THE BUFFER
    input  wire                                space_ok,
    output wire                                lane_write,
    output wire [                         3:0] lane_count,
    output wire [    `DMI_LANES*FTQ_IDX_W-1:0] lane_ftq_idx,
    output reg  [`DMI_LANES*`DMI_HW_IDX_W-1:0] lane_offset,
    output reg  [   `DMI_LANES*`DMI_CFI_W-1:0] lane_cfi,
    output reg  [              `DMI_LANES-1:0] lane_pred_taken,
    output reg  [    `DMI_LANES*`DMI_VA_W-1:0] lane_pred_target,
    output reg  [ `DMI_LANES*`DMI_FAULT_W-1:0] lane_fault,
    output reg  [              `DMI_LANES-1:0] lane_fault_upper,

    // TO THE INSTRUCTION REGISTERS
    output wire                    block_load,
    output reg  [`DMI_LANES*5-1:0] lane_slot,
    output reg  [  `DMI_LANES-1:0] lane_is_fault
);

  localparam SLOTS = 17;
  localparam ITEMS = 16;
  localparam LANES = `DMI_LANES;
  localparam HW_W = `DMI_HW_IDX_W;
  localparam VA_W = `DMI_VA_W;
  localparam CFI_W = `DMI_CFI_W;
  localparam [HW_W-1:0] LAST_OFFSET = 4'd15;
  localparam [VA_W-1:0] BLOCK_BYTES = `DMI_BLOCK_BYTES;
  localparam LINE_OFF = `DMI_LINE_OFF_W;
  localparam FTQ_ENTRIES = 1 << FTQ_IDX_W;
  localparam PTR_W = FTQ_IDX_W + 1;

  // POINTER AGE
  function automatic younger;
    input [FTQ_IDX_W:0] a;
    input [FTQ_IDX_W:0] b;
    reg [FTQ_IDX_W:0] diff;
    begin
      diff = a - b;
      younger = (diff != 0) && (!diff[FTQ_IDX_W] || (diff[FTQ_IDX_W-1:0] == 0));
    end
  endfunction

  `include "dmi_ftq_age.vh"

  // BLOCK REGISTER
  reg                        valid_reg;
  reg                        second_reg;
  reg     [     FTQ_IDX_W:0] ptr_reg;
  reg                        succ_reg;
  reg     [            15:0] tail_parcel_reg;
  reg     [ SLOTS*CFI_W-1:0] rec_cfi_reg;
  reg     [  SLOTS*VA_W-1:0] rec_target_reg;
  reg     [  SLOTS*HW_W-1:0] rec_end_reg;
  reg                        fault_valid_reg;
  reg     [`DMI_FAULT_W-1:0] fault_code_reg;
  reg     [        HW_W-1:0] fault_offset_reg;
  reg     [       SLOTS-1:0] items_n_reg;
  reg     [       SLOTS-1:0] items_p_reg;
  reg     [       SLOTS-1:0] fault_slot_n_reg;
  reg     [       SLOTS-1:0] fault_slot_p_reg;
  reg     [     ITEMS*5-1:0] item_slot_n_reg;
  reg     [     ITEMS*5-1:0] item_slot_p_reg;
  reg     [  ITEMS*HW_W-1:0] item_end_n_reg;
  reg     [  ITEMS*HW_W-1:0] item_end_p_reg;
  reg     [             4:0] item_count_n_reg;
  reg     [             4:0] item_count_p_reg;
  reg                        fault_upper_n_reg;
  reg                        fault_upper_p_reg;
  reg                        tail32_n_reg;
  reg                        tail32_p_reg;

  // EXIT RECORD
  // The predicted exit read at D1's pointer, replaced by the checked exit in
  // the block's first cycle, so that a second cycle delivers up to the
  // corrected exit. The target is the one the check compares. The target
  // that the buffer takes comes from the FTQ's own register.
  reg                        path_p_reg;
  reg     [        HW_W-1:0] exit_offset_reg;
  reg                        exit_taken_reg;
  reg     [        VA_W-1:0] exit_target_reg;

  // PENDING HALF
  reg                        pend_valid_reg;
  reg     [     FTQ_IDX_W:0] pend_ptr_reg;
  reg     [        VA_W-1:0] pend_end_reg;
  reg     [            15:0] pend_parcel_reg;

  // OUTPUT REGISTERS
  reg                        pdr_valid_reg;
  reg     [     FTQ_IDX_W:0] pdr_ptr_reg;
  reg                        pdr_taken_reg;
  reg     [        HW_W-1:0] pdr_offset_reg;
  reg     [       CFI_W-1:0] pdr_cfi_reg;
  reg     [        VA_W-1:0] pdr_target_reg;
  reg                        pd_valid_reg;
  reg     [     FTQ_IDX_W:0] pd_ptr_reg;
  reg     [             1:0] pd_br_valid_reg;
  reg     [      2*HW_W-1:0] pd_br_offset_reg;
  reg     [     2*CFI_W-1:0] pd_br_cfi_reg;
  reg     [      2*VA_W-1:0] pd_br_target_reg;
  reg                        pd_br_more_reg;

  // The end of a full block is registered with the block, so that the
  // successor compare in D1 starts from registers. A short packet's block
  // ends at its first line's end, and its last offset is that line's last
  // halfword.
  reg     [        VA_W-1:0] end_full_reg;
  reg     [        HW_W-1:0] last_reg;

  // PATH SELECT
  wire                       path_p = second_reg ? path_p_reg : (pend_valid_reg && succ_reg);
  wire    [       SLOTS-1:0] items = path_p ? items_p_reg : items_n_reg;
  wire    [       SLOTS-1:0] fault_slot = path_p ? fault_slot_p_reg : fault_slot_n_reg;
  wire    [     ITEMS*5-1:0] item_slot = path_p ? item_slot_p_reg : item_slot_n_reg;
  wire    [  ITEMS*HW_W-1:0] item_end = path_p ? item_end_p_reg : item_end_n_reg;
  wire    [             4:0] item_count = path_p ? item_count_p_reg : item_count_n_reg;
  wire                       fault_upper = path_p ? fault_upper_p_reg : fault_upper_n_reg;
  wire                       tail32 = path_p ? tail32_p_reg : tail32_n_reg;
  wire    [       SLOTS-1:0] inst_slots = items & ~fault_slot;

  // SLOT CLASSES
  reg     [       SLOTS-1:0] slot_cfi;
  reg     [       SLOTS-1:0] slot_direct;
  reg     [       SLOTS-1:0] slot_jump;
  reg     [       SLOTS-1:0] slot_before_exit;
  reg     [       SLOTS-1:0] slot_at_exit;
  reg     [       SLOTS-1:0] slot_target_differs;
  reg     [       CFI_W-1:0] cfi;
  integer                    class_slot;

  always @* begin
    for (class_slot = 0; class_slot < SLOTS; class_slot = class_slot + 1) begin
      cfi = rec_cfi_reg[CFI_W*class_slot+:CFI_W];
      slot_cfi[class_slot] = (cfi != `DMI_CFI_NONE);
      slot_jump[class_slot] = (cfi == `DMI_CFI_JUMP) || (cfi == `DMI_CFI_CALL);
      slot_direct[class_slot] = slot_jump[class_slot] || (cfi == `DMI_CFI_BRANCH);
      slot_before_exit[class_slot] = (rec_end_reg[HW_W*class_slot+:HW_W] < exit_offset_reg);
      slot_at_exit[class_slot] = (rec_end_reg[HW_W*class_slot+:HW_W] == exit_offset_reg);
      slot_target_differs[class_slot] = (rec_target_reg[VA_W*class_slot+:VA_W] != exit_target_reg);
    end
  end

  // FIRST DIRECT JUMP
  wire [SLOTS-1:0] jumps = inst_slots & slot_jump;
  wire [SLOTS-1:0] first_jump = jumps & ~(jumps - 1'b1);
  wire jump_found = |jumps;

  // EXIT CHECK
  wire [SLOTS-1:0] at_exit = inst_slots & slot_at_exit;
  wire [SLOTS-1:0] jump_early = jumps & (slot_before_exit | (exit_taken_reg ? {SLOTS{1'b0}} : slot_at_exit));
  wire exit_before_cut = !fault_valid_reg || (exit_offset_reg < fault_offset_reg);
  wire exit_is_cfi = |(at_exit & slot_cfi);
  wire exit_ends_inst = |at_exit;

  wire case_missed_jump = |jump_early;
  wire case_bad_exit = exit_before_cut &&
      (exit_taken_reg ? !exit_is_cfi : ((exit_offset_reg != last_reg) && !exit_ends_inst));
  wire case_bad_target = exit_taken_reg && |(at_exit & slot_direct & slot_target_differs);
  wire needs_fix = case_missed_jump || case_bad_exit || case_bad_target;
  wire exit_at_jump = case_missed_jump || (case_bad_exit && jump_found);

  // NEW EXIT
  reg [HW_W-1:0] jump_end;
  reg [VA_W-1:0] jump_target;
  reg [CFI_W-1:0] jump_cfi;
  reg [VA_W-1:0] exit_slot_target;
  reg [CFI_W-1:0] exit_slot_cfi;

  integer exit_slot;

  always @* begin
    jump_end = {HW_W{1'b0}};
    jump_target = {VA_W{1'b0}};
    jump_cfi = {CFI_W{1'b0}};
    exit_slot_target = {VA_W{1'b0}};
    exit_slot_cfi = {CFI_W{1'b0}};
    for (exit_slot = 0; exit_slot < SLOTS; exit_slot = exit_slot + 1) begin
      if (first_jump[exit_slot]) begin
        jump_end = jump_end | rec_end_reg[HW_W*exit_slot+:HW_W];
        jump_target = jump_target | rec_target_reg[VA_W*exit_slot+:VA_W];
        jump_cfi = jump_cfi | rec_cfi_reg[CFI_W*exit_slot+:CFI_W];
      end
      if (at_exit[exit_slot]) begin
        exit_slot_target = exit_slot_target | rec_target_reg[VA_W*exit_slot+:VA_W];
        exit_slot_cfi = exit_slot_cfi | rec_cfi_reg[CFI_W*exit_slot+:CFI_W];
      end
    end
  end

  reg [HW_W-1:0] check_offset;
  reg check_taken;
  reg [VA_W-1:0] check_target;
  reg [CFI_W-1:0] check_cfi;

  always @* begin
    if (exit_at_jump) begin
      check_offset = jump_end;
      check_taken = 1'b1;
      check_target = jump_target;
      check_cfi = jump_cfi;
    end else if (case_bad_exit) begin
      check_offset = last_reg;
      check_taken = 1'b0;
      check_target = end_full_reg;
      check_cfi = `DMI_CFI_NONE;
    end else if (case_bad_target) begin
      check_offset = exit_offset_reg;
      check_taken = 1'b1;
      check_target = exit_slot_target;
      check_cfi = exit_slot_cfi;
    end else begin
      check_offset = exit_offset_reg;
      check_taken = exit_taken_reg;
      check_target = ftq_d2_target;
      check_cfi = exit_slot_cfi;
    end
  end

  wire [HW_W-1:0] exit_offset = second_reg ? exit_offset_reg : check_offset;
  wire exit_taken = second_reg ? exit_taken_reg : check_taken;
  wire [VA_W-1:0] exit_target = second_reg ? exit_target_reg : check_target;

  // STAGE CONTROL
  wire flushed = flushed_by(
      below(ptr_reg[FTQ_IDX_W-1:0]), ptr_reg[FTQ_IDX_W], ftq_partial_flush, ftq_partial_flush_ptr
  );
  wire fire = valid_reg && space_ok && !flushed && !ftq_flush_all;
  wire first_fire = fire && !second_reg;
  wire has_ninth = (item_count > 5'd8);
  wire [HW_W-1:0] ninth_end = item_end[HW_W*8+:HW_W];
  wire need_second = has_ninth && (ninth_end <= exit_offset);
  wire need_second_predicted = has_ninth && (ninth_end <= exit_offset_reg);
  wire last = second_reg || !need_second;
  wire done = fire && last;
  wire correct_now = first_fire && needs_fix;
  wire load = d1_keep && d2_ready && !d2_correct;

  // The ready leaves registers. It uses the predicted exit, and a correction
  // drops D1, so a different real exit never lets D1 move early.
  assign d2_ready = !pdr_valid_reg && space_ok &&
      (!valid_reg || second_reg || !need_second_predicted);
  // D1 and the skid entry hold younger blocks, so every flush that drops D2
  // drops them as well. The correction into D1 therefore leaves out the
  // flush terms, which keeps the FTQ's partial flush off D1's keep.
  assign d2_correct = valid_reg && !second_reg && space_ok && needs_fix;
  assign d2_hold = pdr_valid_reg;

  always @(posedge clk) begin
    if (rst || ftq_flush_all) begin
      valid_reg  <= 1'b0;
      second_reg <= 1'b0;
    end else if (load) begin
      valid_reg  <= 1'b1;
      second_reg <= 1'b0;
    end else if (valid_reg && (flushed || done)) begin
      valid_reg  <= 1'b0;
      second_reg <= 1'b0;
    end else if (fire) begin
      second_reg <= 1'b1;
    end
  end

  wire [VA_W-1:0] end_sum = d1_start + BLOCK_BYTES;

  always @(posedge clk) begin
    if (load) begin
      ptr_reg <= d1_ptr;
      end_full_reg <= d1_short ? {end_sum[VA_W-1:LINE_OFF], {LINE_OFF{1'b0}}} : end_sum;
      last_reg <= d1_short ? ~d1_start[HW_W:1] : LAST_OFFSET;
      succ_reg <= d1_succ;
      tail_parcel_reg <= d1_tail_parcel;
      rec_cfi_reg <= d1_rec_cfi;
      rec_target_reg <= d1_rec_target;
      rec_end_reg <= d1_rec_end;
      fault_valid_reg <= d1_fault_valid;
      fault_code_reg <= d1_fault_code;
      fault_offset_reg <= d1_fault_offset;
      items_n_reg <= d1_items_n;
      items_p_reg <= d1_items_p;
      fault_slot_n_reg <= d1_fault_slot_n;
      fault_slot_p_reg <= d1_fault_slot_p;
      item_slot_n_reg <= d1_item_slot_n;
      item_slot_p_reg <= d1_item_slot_p;
      item_end_n_reg <= d1_item_end_n;
      item_end_p_reg <= d1_item_end_p;
      item_count_n_reg <= d1_item_count_n;
      item_count_p_reg <= d1_item_count_p;
      fault_upper_n_reg <= d1_fault_upper_n;
      fault_upper_p_reg <= d1_fault_upper_p;
      tail32_n_reg <= d1_tail32_n;
      tail32_p_reg <= d1_tail32_p;
    end
    if (first_fire) begin
      path_p_reg <= path_p;
    end
    if (load) begin
      exit_offset_reg <= ftq_d1_offset;
      exit_taken_reg  <= ftq_d1_taken;
      exit_target_reg <= ftq_d1_target;
    end else if (first_fire) begin
      exit_offset_reg <= check_offset;
      exit_taken_reg  <= check_taken;
      exit_target_reg <= check_target;
    end
  end

  // The FTQ's target register follows D2's ready, a superset of the load.
  assign dl_d2_load = d2_ready;
  assign block_load = load;

  // PENDING HALF UPDATE
  wire pend_ends = (exit_offset == last_reg) && tail32 && !fault_valid_reg;

  always @(posedge clk) begin
    if (rst || ftq_flush_all) pend_valid_reg <= 1'b0;
    else if (done) pend_valid_reg <= pend_ends;
    else if (ftq_partial_flush && younger(pend_ptr_reg, ftq_partial_flush_ptr))
      pend_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (done) begin
      pend_ptr_reg <= ptr_reg;
      pend_end_reg <= end_full_reg;
      pend_parcel_reg <= tail_parcel_reg;
    end
  end

  // The block ahead of D1 is the one in D2, or the one that left a pending half.
  assign straddle_valid = valid_reg || pend_valid_reg;
  assign straddle_ptr = valid_reg ? ptr_reg : pend_ptr_reg;
  assign straddle_end = valid_reg ? end_full_reg : pend_end_reg;
  assign straddle_parcel = valid_reg ? tail_parcel_reg : pend_parcel_reg;

  // LANE SELECT
  wire [3:0] item_base = second_reg ? 4'd8 : 4'd0;
  reg [LANES-1:0] lane_valid;
  reg [3:0] item;
  reg [4:0] slot;
  reg [HW_W-1:0] lane_end;
  integer lane_index;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      item = item_base + lane_index[3:0];
      slot = item_slot[5*item+:5];
      lane_end = item_end[HW_W*item+:HW_W];
      lane_slot[5*lane_index+:5] = slot;
      lane_is_fault[lane_index] = fault_slot[slot];
      lane_valid[lane_index] = ({1'b0, item} < item_count) && (lane_end <= exit_offset);
      lane_offset[HW_W*lane_index+:HW_W] = lane_end;
      lane_cfi[CFI_W*lane_index+:CFI_W] = lane_is_fault[lane_index] ? `DMI_CFI_NONE :
          rec_cfi_reg[CFI_W*slot+:CFI_W];
      lane_pred_taken[lane_index] = exit_taken && !lane_is_fault[lane_index] &&
          (lane_end == exit_offset);
      lane_pred_target[VA_W*lane_index+:VA_W] = lane_pred_taken[lane_index] ? exit_target : {VA_W{1'b0}};
      lane_fault[`DMI_FAULT_W*lane_index+:`DMI_FAULT_W] = lane_is_fault[lane_index] ? fault_code_reg :
          `DMI_FAULT_NONE;
      lane_fault_upper[lane_index] = lane_is_fault[lane_index] && fault_upper;
    end
  end

  // Valid lanes form a prefix, so the count is the position of the first gap.
  reg [3:0] valid_count;
  integer count_lane;

  always @* begin
    valid_count = 4'd0;
    for (count_lane = 0; count_lane < LANES; count_lane = count_lane + 1) begin
      if (lane_valid[count_lane]) valid_count = count_lane[3:0] + 4'd1;
    end
  end

  assign lane_write   = valid_reg && space_ok;
  assign lane_count   = fire ? valid_count : 4'd0;
  assign lane_ftq_idx = {LANES{ptr_reg[FTQ_IDX_W-1:0]}};

  // CORRECTION REQUEST
  wire pdr_flushed = ftq_partial_flush && younger(pdr_ptr_reg, ftq_partial_flush_ptr);

  always @(posedge clk) begin
    if (rst || ftq_flush_all) pdr_valid_reg <= 1'b0;
    else if (correct_now) pdr_valid_reg <= 1'b1;
    else if (pdr_valid_reg && (ftq_pdr_ready || pdr_flushed)) pdr_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (correct_now) begin
      pdr_ptr_reg <= ptr_reg;
      pdr_taken_reg <= check_taken;
      pdr_offset_reg <= check_offset;
      pdr_cfi_reg <= check_cfi;
      pdr_target_reg <= check_target;
    end
  end

  assign dl_pdr_valid = pdr_valid_reg;
  assign dl_pdr_ptr = pdr_ptr_reg;
  assign dl_pdr_taken = pdr_taken_reg;
  assign dl_pdr_offset = pdr_offset_reg;
  assign dl_pdr_cfi = pdr_cfi_reg;
  assign dl_pdr_target = pdr_target_reg;

  // BRANCH RECORDS
  reg [SLOTS-1:0] record_slots;
  reg [1:0] record_found;
  reg [2*HW_W-1:0] record_offset;
  reg [2*CFI_W-1:0] record_cfi;
  reg [2*VA_W-1:0] record_target;
  reg record_more;
  integer record_slot;

  always @* begin
    record_found = 2'b00;
    record_offset = {2 * HW_W{1'b0}};
    record_cfi = {2 * CFI_W{1'b0}};
    record_target = {2 * VA_W{1'b0}};
    record_more = 1'b0;
    for (record_slot = 0; record_slot < SLOTS; record_slot = record_slot + 1) begin
      record_slots[record_slot] = inst_slots[record_slot] && slot_cfi[record_slot] && (rec_end_reg[HW_W*record_slot+:HW_W] <= check_offset);
    end
    for (record_slot = 0; record_slot < SLOTS; record_slot = record_slot + 1) begin
      if (record_slots[record_slot]) begin
        if (record_found == 2'b11) begin
          record_more = 1'b1;
        end else begin
          record_offset = {rec_end_reg[HW_W*record_slot+:HW_W], record_offset[2*HW_W-1:HW_W]};
          record_cfi = {rec_cfi_reg[CFI_W*record_slot+:CFI_W], record_cfi[2*CFI_W-1:CFI_W]};
          record_target = {
            slot_direct[record_slot] ? rec_target_reg[VA_W*record_slot+:VA_W] : {VA_W{1'b0}},
            record_target[2*VA_W-1:VA_W]
          };
          record_found = {record_found[0], 1'b1};
        end
      end
    end

    // A single record was shifted into the upper half.
    if (record_found == 2'b01) begin
      record_offset = {{HW_W{1'b0}}, record_offset[2*HW_W-1:HW_W]};
      record_cfi = {{CFI_W{1'b0}}, record_cfi[2*CFI_W-1:CFI_W]};
      record_target = {{VA_W{1'b0}}, record_target[2*VA_W-1:VA_W]};
    end
  end

  always @(posedge clk) begin
    if (rst) pd_valid_reg <= 1'b0;
    else pd_valid_reg <= first_fire;
  end

  always @(posedge clk) begin
    if (first_fire) begin
      pd_ptr_reg <= ptr_reg;
      pd_br_valid_reg <= record_found;
      pd_br_offset_reg <= record_offset;
      pd_br_cfi_reg <= record_cfi;
      pd_br_target_reg <= record_target;
      pd_br_more_reg <= record_more;
    end
  end

  assign dl_pd_valid = pd_valid_reg;
  assign dl_pd_ptr = pd_ptr_reg;
  assign dl_pd_br_valid = pd_br_valid_reg;
  assign dl_pd_br_offset = pd_br_offset_reg;
  assign dl_pd_br_cfi = pd_br_cfi_reg;
  assign dl_pd_br_target = pd_br_target_reg;
  assign dl_pd_br_more = pd_br_more_reg;

endmodule

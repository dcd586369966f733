// D2 stage: exit check and early correction beside the lane data select.
`include "dmi_defs.vh"

module dmi_d2 #(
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
    input wire [  17*`DMI_INST_W-1:0] d1_rec_inst,
    input wire [                16:0] d1_rec_rvc,
    input wire [           17*16-1:0] d1_rec_raw,
    input wire [   17*`DMI_CFI_W-1:0] d1_rec_cfi,
    input wire [    17*`DMI_VA_W-1:0] d1_rec_target,
    input wire [    17*`DMI_VA_W-1:0] d1_rec_pc,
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
    output wire [  `DMI_LANES*`DMI_INST_W-1:0] lane_inst,
    output wire [              `DMI_LANES-1:0] lane_rvc,
    output wire [           `DMI_LANES*16-1:0] lane_raw,
    output wire [    `DMI_LANES*`DMI_VA_W-1:0] lane_pc,
    output wire [    `DMI_LANES*FTQ_IDX_W-1:0] lane_ftq_idx,
    output wire [`DMI_LANES*`DMI_HW_IDX_W-1:0] lane_offset,
    output wire [   `DMI_LANES*`DMI_CFI_W-1:0] lane_cfi,
    output wire [              `DMI_LANES-1:0] lane_pred_taken,
    output wire [    `DMI_LANES*`DMI_VA_W-1:0] lane_pred_target,
    output wire [ `DMI_LANES*`DMI_FAULT_W-1:0] lane_fault,
    output wire [              `DMI_LANES-1:0] lane_fault_upper
);

  localparam LANES = `DMI_LANES;

  // EXIT CHECK AND STAGE CONTROL
  wire               block_load;
  wire [LANES*5-1:0] lane_slot;
  wire [  LANES-1:0] lane_is_fault;

  dmi_d2_exit #(
      .FTQ_IDX_W(FTQ_IDX_W)
  ) u_exit (
      .clk                  (clk),
      .rst                  (rst),
      .d1_keep              (d1_keep),
      .d1_ptr               (d1_ptr),
      .d1_start             (d1_start),
      .d1_succ              (d1_succ),
      .d1_tail_parcel       (d1_tail_parcel),
      .d1_rec_cfi           (d1_rec_cfi),
      .d1_rec_target        (d1_rec_target),
      .d1_rec_end           (d1_rec_end),
      .d1_fault_valid       (d1_fault_valid),
      .d1_fault_code        (d1_fault_code),
      .d1_fault_offset      (d1_fault_offset),
      .d1_items_n           (d1_items_n),
      .d1_items_p           (d1_items_p),
      .d1_fault_slot_n      (d1_fault_slot_n),
      .d1_fault_slot_p      (d1_fault_slot_p),
      .d1_item_slot_n       (d1_item_slot_n),
      .d1_item_slot_p       (d1_item_slot_p),
      .d1_item_end_n        (d1_item_end_n),
      .d1_item_end_p        (d1_item_end_p),
      .d1_item_count_n      (d1_item_count_n),
      .d1_item_count_p      (d1_item_count_p),
      .d1_fault_upper_n     (d1_fault_upper_n),
      .d1_fault_upper_p     (d1_fault_upper_p),
      .d1_tail32_n          (d1_tail32_n),
      .d1_tail32_p          (d1_tail32_p),
      .d1_short             (d1_short),
      .d2_ready             (d2_ready),
      .d2_correct           (d2_correct),
      .d2_hold              (d2_hold),
      .straddle_valid       (straddle_valid),
      .straddle_ptr         (straddle_ptr),
      .straddle_end         (straddle_end),
      .straddle_parcel      (straddle_parcel),
      .ftq_flush_all        (ftq_flush_all),
      .ftq_partial_flush    (ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .dl_d2_load           (dl_d2_load),
      .ftq_d1_taken         (ftq_d1_taken),
      .ftq_d1_offset        (ftq_d1_offset),
      .ftq_d1_target        (ftq_d1_target),
      .ftq_d2_target        (ftq_d2_target),
      .dl_pd_valid          (dl_pd_valid),
      .dl_pd_ptr            (dl_pd_ptr),
      .dl_pd_br_valid       (dl_pd_br_valid),
      .dl_pd_br_offset      (dl_pd_br_offset),
      .dl_pd_br_cfi         (dl_pd_br_cfi),
      .dl_pd_br_target      (dl_pd_br_target),
      .dl_pd_br_more        (dl_pd_br_more),
      .dl_pdr_valid         (dl_pdr_valid),
      .ftq_pdr_ready        (ftq_pdr_ready),
      .dl_pdr_ptr           (dl_pdr_ptr),
      .dl_pdr_taken         (dl_pdr_taken),
      .dl_pdr_offset        (dl_pdr_offset),
      .dl_pdr_cfi           (dl_pdr_cfi),
      .dl_pdr_target        (dl_pdr_target),
      .space_ok             (space_ok),
      .lane_write           (lane_write),
      .lane_count           (lane_count),
      .lane_ftq_idx         (lane_ftq_idx),
      .lane_offset          (lane_offset),
      .lane_cfi             (lane_cfi),
      .lane_pred_taken      (lane_pred_taken),
      .lane_pred_target     (lane_pred_target),
      .lane_fault           (lane_fault),
      .lane_fault_upper     (lane_fault_upper),
      .block_load           (block_load),
      .lane_slot            (lane_slot),
      .lane_is_fault        (lane_is_fault)
  );

  // INSTRUCTION REGISTERS AND LANE DATA
  dmi_d2_lanes u_lanes (
      .clk          (clk),
      .block_load   (block_load),
      .d1_rec_inst  (d1_rec_inst),
      .d1_rec_rvc   (d1_rec_rvc),
      .d1_rec_raw   (d1_rec_raw),
      .d1_rec_pc    (d1_rec_pc),
      .lane_slot    (lane_slot),
      .lane_is_fault(lane_is_fault),
      .lane_inst    (lane_inst),
      .lane_rvc     (lane_rvc),
      .lane_raw     (lane_raw),
      .lane_pc      (lane_pc)
  );

endmodule

// Predecode, early correction, instruction buffer and the decode port.
`include "dmi_defs.vh"

module dmi_deliver #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W   = 6,
    parameter IBUF_DEPTH  = 48
) (
    input wire clk,
    input wire rst,

    // FETCH PACKET
    input  wire                         ic_pkt_valid,
    output wire                         dl_pkt_ready,
    input  wire [          FTQ_IDX_W:0] ic_pkt_ptr,
    input  wire [        `DMI_VA_W-1:0] ic_pkt_start,
    input  wire [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input  wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    input  wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    input  wire                         ic_pkt_whole,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_partial_flush,
    input wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,

    // EXIT RECORD READS
    output wire [      FTQ_IDX_W:0] dl_d1_ptr,
    output wire                     dl_d2_load,
    input  wire [    `DMI_VA_W-1:0] ftq_d1_start,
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

    output wire dl_ibuf_empty,

    // DECODE PORT
    output wire                                m_dec_valid,
    input  wire                                m_dec_ready,
    output wire [              `DMI_LANES-1:0] m_dec_lane_valid,
    output wire [  `DMI_LANES*`DMI_INST_W-1:0] m_dec_inst,
    output wire [              `DMI_LANES-1:0] m_dec_rvc,
    output wire [           `DMI_LANES*16-1:0] m_dec_raw,
    output wire [    `DMI_LANES*`DMI_VA_W-1:0] m_dec_pc,
    output wire [    `DMI_LANES*FTQ_IDX_W-1:0] m_dec_ftq_idx,
    output wire [`DMI_LANES*`DMI_HW_IDX_W-1:0] m_dec_offset,
    output wire [   `DMI_LANES*`DMI_CFI_W-1:0] m_dec_cfi,
    output wire [              `DMI_LANES-1:0] m_dec_pred_taken,
    output wire [    `DMI_LANES*`DMI_VA_W-1:0] m_dec_pred_target,
    output wire [ `DMI_LANES*`DMI_FAULT_W-1:0] m_dec_fault,
    output wire [              `DMI_LANES-1:0] m_dec_fault_upper
);

  localparam LANES = `DMI_LANES;
  localparam VA_W = `DMI_VA_W;
  localparam HW_W = `DMI_HW_IDX_W;

  // FLUSH OF EVERY BLOCK
  // The flush of a backend redirect arrives late in its cycle, so it is
  // registered and empties the stages one cycle later. In that cycle the
  // decode port, the correction and the predecode record are held low, which
  // keeps the old path off the ports as before. A packet that the L1I hands
  // over in the redirect's own cycle is dropped from D1 with the rest.
  reg flush_all_reg;

  always @(posedge clk) begin
    if (rst) flush_all_reg <= 1'b0;
    else flush_all_reg <= ftq_flush_all;
  end

  // D1
  wire                      d2_ready;
  wire                      d2_correct;
  wire                      d2_hold;
  wire                      straddle_valid;
  wire [       FTQ_IDX_W:0] straddle_ptr;
  wire [          VA_W-1:0] straddle_end;
  wire [              15:0] straddle_parcel;
  wire                      d1_keep;
  wire [       FTQ_IDX_W:0] d1_ptr;
  wire [          VA_W-1:0] d1_start;
  wire                      d1_succ;
  wire [              15:0] d1_tail_parcel;
  wire [17*`DMI_INST_W-1:0] d1_rec_inst;
  wire [              16:0] d1_rec_rvc;
  wire [         17*16-1:0] d1_rec_raw;
  wire [ 17*`DMI_CFI_W-1:0] d1_rec_cfi;
  wire [       17*VA_W-1:0] d1_rec_target;
  wire [       17*VA_W-1:0] d1_rec_pc;
  wire [       17*HW_W-1:0] d1_rec_end;
  wire                      d1_fault_valid;
  wire [  `DMI_FAULT_W-1:0] d1_fault_code;
  wire [          HW_W-1:0] d1_fault_offset;
  wire [              16:0] d1_items_n;
  wire [              16:0] d1_items_p;
  wire [              16:0] d1_fault_slot_n;
  wire [              16:0] d1_fault_slot_p;
  wire [          16*5-1:0] d1_item_slot_n;
  wire [          16*5-1:0] d1_item_slot_p;
  wire [       16*HW_W-1:0] d1_item_end_n;
  wire [       16*HW_W-1:0] d1_item_end_p;
  wire [               4:0] d1_item_count_n;
  wire [               4:0] d1_item_count_p;
  wire                      d1_fault_upper_n;
  wire                      d1_fault_upper_p;
  wire                      d1_tail32_n;
  wire                      d1_tail32_p;
  wire                      d1_short;

  dmi_d1 #(
      .FTQ_IDX_W(FTQ_IDX_W)
  ) u_d1 (
      .clk                  (clk),
      .rst                  (rst),
      .ic_pkt_valid         (ic_pkt_valid),
      .dl_pkt_ready         (dl_pkt_ready),
      .ic_pkt_ptr           (ic_pkt_ptr),
      .ic_pkt_start         (ic_pkt_start),
      .ic_pkt_data          (ic_pkt_data),
      .ic_pkt_fault_lo      (ic_pkt_fault_lo),
      .ic_pkt_fault_hi      (ic_pkt_fault_hi),
      .ic_pkt_whole         (ic_pkt_whole),
      .ftq_flush_all        (flush_all_reg),
      .ftq_partial_flush    (ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .d2_ready             (d2_ready),
      .d2_correct           (d2_correct),
      .d2_hold              (d2_hold),
      .straddle_valid       (straddle_valid),
      .straddle_ptr         (straddle_ptr),
      .straddle_end         (straddle_end),
      .straddle_parcel      (straddle_parcel),
      .d1_keep              (d1_keep),
      .d1_ptr               (d1_ptr),
      .d1_start             (d1_start),
      .d1_succ              (d1_succ),
      .d1_tail_parcel       (d1_tail_parcel),
      .d1_rec_inst          (d1_rec_inst),
      .d1_rec_rvc           (d1_rec_rvc),
      .d1_rec_raw           (d1_rec_raw),
      .d1_rec_cfi           (d1_rec_cfi),
      .d1_rec_target        (d1_rec_target),
      .d1_rec_pc            (d1_rec_pc),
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
      .d1_short             (d1_short)
  );

  // D2
  wire                          d2_pd_valid;
  wire                          d2_pdr_valid;
  wire                          space_ok;
  wire                          lane_write;
  wire [                   3:0] lane_count;
  wire [ LANES*`DMI_INST_W-1:0] lane_inst;
  wire [             LANES-1:0] lane_rvc;
  wire [          LANES*16-1:0] lane_raw;
  wire [        LANES*VA_W-1:0] lane_pc;
  wire [   LANES*FTQ_IDX_W-1:0] lane_ftq_idx;
  wire [        LANES*HW_W-1:0] lane_offset;
  wire [  LANES*`DMI_CFI_W-1:0] lane_cfi;
  wire [             LANES-1:0] lane_pred_taken;
  wire [        LANES*VA_W-1:0] lane_pred_target;
  wire [LANES*`DMI_FAULT_W-1:0] lane_fault;
  wire [             LANES-1:0] lane_fault_upper;

  dmi_d2 #(
      .FTQ_IDX_W(FTQ_IDX_W)
  ) u_d2 (
      .clk                  (clk),
      .rst                  (rst),
      .d1_keep              (d1_keep),
      .d1_ptr               (d1_ptr),
      .d1_start             (d1_start),
      .d1_succ              (d1_succ),
      .d1_tail_parcel       (d1_tail_parcel),
      .d1_rec_inst          (d1_rec_inst),
      .d1_rec_rvc           (d1_rec_rvc),
      .d1_rec_raw           (d1_rec_raw),
      .d1_rec_cfi           (d1_rec_cfi),
      .d1_rec_target        (d1_rec_target),
      .d1_rec_pc            (d1_rec_pc),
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
      .ftq_flush_all        (flush_all_reg),
      .ftq_partial_flush    (ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .dl_d2_load           (dl_d2_load),
      .ftq_d1_taken         (ftq_d1_taken),
      .ftq_d1_offset        (ftq_d1_offset),
      .ftq_d1_target        (ftq_d1_target),
      .ftq_d2_target        (ftq_d2_target),
      .dl_pd_valid          (d2_pd_valid),
      .dl_pd_ptr            (dl_pd_ptr),
      .dl_pd_br_valid       (dl_pd_br_valid),
      .dl_pd_br_offset      (dl_pd_br_offset),
      .dl_pd_br_cfi         (dl_pd_br_cfi),
      .dl_pd_br_target      (dl_pd_br_target),
      .dl_pd_br_more        (dl_pd_br_more),
      .dl_pdr_valid         (d2_pdr_valid),
      .ftq_pdr_ready        (ftq_pdr_ready),
      .dl_pdr_ptr           (dl_pdr_ptr),
      .dl_pdr_taken         (dl_pdr_taken),
      .dl_pdr_offset        (dl_pdr_offset),
      .dl_pdr_cfi           (dl_pdr_cfi),
      .dl_pdr_target        (dl_pdr_target),
      .space_ok             (space_ok),
      .lane_write           (lane_write),
      .lane_count           (lane_count),
      .lane_inst            (lane_inst),
      .lane_rvc             (lane_rvc),
      .lane_raw             (lane_raw),
      .lane_pc              (lane_pc),
      .lane_ftq_idx         (lane_ftq_idx),
      .lane_offset          (lane_offset),
      .lane_cfi             (lane_cfi),
      .lane_pred_taken      (lane_pred_taken),
      .lane_pred_target     (lane_pred_target),
      .lane_fault           (lane_fault),
      .lane_fault_upper     (lane_fault_upper)
  );

  // BUFFER AND DECODE PORT
  wire             ibuf_empty;
  wire             ibuf_dec_valid;
  wire [LANES-1:0] ibuf_lane_valid;

  dmi_ibuf #(
      .FTQ_IDX_W(FTQ_IDX_W),
      .DEPTH    (IBUF_DEPTH)
  ) u_ibuf (
      .clk              (clk),
      .rst              (rst),
      .flush            (flush_all_reg),
      .in_write         (lane_write),
      .in_count         (lane_count),
      .in_inst          (lane_inst),
      .in_rvc           (lane_rvc),
      .in_raw           (lane_raw),
      .in_pc            (lane_pc),
      .in_ftq_idx       (lane_ftq_idx),
      .in_offset        (lane_offset),
      .in_cfi           (lane_cfi),
      .in_pred_taken    (lane_pred_taken),
      .in_pred_target   (lane_pred_target),
      .in_fault         (lane_fault),
      .in_fault_upper   (lane_fault_upper),
      .space_ok         (space_ok),
      .empty            (ibuf_empty),
      .m_dec_valid      (ibuf_dec_valid),
      .m_dec_ready      (m_dec_ready),
      .m_dec_lane_valid (ibuf_lane_valid),
      .m_dec_inst       (m_dec_inst),
      .m_dec_rvc        (m_dec_rvc),
      .m_dec_raw        (m_dec_raw),
      .m_dec_pc         (m_dec_pc),
      .m_dec_ftq_idx    (m_dec_ftq_idx),
      .m_dec_offset     (m_dec_offset),
      .m_dec_cfi        (m_dec_cfi),
      .m_dec_pred_taken (m_dec_pred_taken),
      .m_dec_pred_target(m_dec_pred_target),
      .m_dec_fault      (m_dec_fault),
      .m_dec_fault_upper(m_dec_fault_upper)
  );

  // OUTPUTS HELD IN THE LATE FLUSH
  assign dl_pd_valid = d2_pd_valid && !flush_all_reg;
  assign dl_pdr_valid = d2_pdr_valid && !flush_all_reg;
  assign dl_ibuf_empty = ibuf_empty || flush_all_reg;
  assign m_dec_valid = ibuf_dec_valid && !flush_all_reg;
  assign m_dec_lane_valid = ibuf_lane_valid & {LANES{!flush_all_reg}};

  // The start is known locally and only the checker compares it.
  wire unused_d1_fields = &{1'b0, ftq_d1_start, FTQ_ENTRIES[0]};

  assign dl_d1_ptr = d1_ptr;

endmodule

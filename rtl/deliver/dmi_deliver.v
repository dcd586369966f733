// Predecode, early correction, instruction buffer and the decode port.
`include "dmi_defs.vh"

module dmi_deliver #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6
) (
    input wire clk,
    input wire rst,

    // FETCH PACKET
    input  wire                         ic_pkt_valid,
    output wire                         dl_pkt_ready,
    input  wire [FTQ_IDX_W:0]           ic_pkt_ptr,
    input  wire [`DMI_VA_W-1:0]         ic_pkt_start,
    input  wire [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input  wire [`DMI_FAULT_W-1:0]      ic_pkt_fault_lo,
    input  wire [`DMI_FAULT_W-1:0]      ic_pkt_fault_hi,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_flush_valid,
    input wire [FTQ_IDX_W:0] ftq_flush_ptr,

    // D2 EXIT READ
    output wire [FTQ_IDX_W:0]       dl_d2_ptr,
    input  wire [`DMI_VA_W-1:0]     ftq_d2_start,
    input  wire                     ftq_d2_taken,
    input  wire [`DMI_HW_IDX_W-1:0] ftq_d2_offset,
    input  wire [`DMI_CFI_W-1:0]    ftq_d2_cfi,
    input  wire [`DMI_VA_W-1:0]     ftq_d2_target,

    // PREDECODE BRANCH RECORDS
    output wire                       dl_pd_valid,
    output wire [FTQ_IDX_W:0]         dl_pd_ptr,
    output wire [1:0]                 dl_pd_br_valid,
    output wire [2*`DMI_HW_IDX_W-1:0] dl_pd_br_offset,
    output wire [2*`DMI_CFI_W-1:0]    dl_pd_br_cfi,
    output wire [2*`DMI_VA_W-1:0]     dl_pd_br_target,
    output wire                       dl_pd_br_more,

    // PREDECODE REDIRECT
    output wire                     dl_pdr_valid,
    input  wire                     ftq_pdr_ready,
    output wire [FTQ_IDX_W:0]       dl_pdr_ptr,
    output wire                     dl_pdr_taken,
    output wire [`DMI_HW_IDX_W-1:0] dl_pdr_offset,
    output wire [`DMI_CFI_W-1:0]    dl_pdr_cfi,
    output wire [`DMI_VA_W-1:0]     dl_pdr_target,

    output wire dl_ibuf_empty,

    // DECODE PORT
    output wire                                 m_dec_valid,
    input  wire                                 m_dec_ready,
    output wire [`DMI_LANES-1:0]                m_dec_lane_valid,
    output wire [`DMI_LANES*`DMI_INST_W-1:0]    m_dec_inst,
    output wire [`DMI_LANES-1:0]                m_dec_rvc,
    output wire [`DMI_LANES*16-1:0]             m_dec_raw,
    output wire [`DMI_LANES*`DMI_VA_W-1:0]      m_dec_pc,
    output wire [`DMI_LANES*FTQ_IDX_W-1:0]      m_dec_ftq_idx,
    output wire [`DMI_LANES*`DMI_HW_IDX_W-1:0]  m_dec_offset,
    output wire [`DMI_LANES*`DMI_CFI_W-1:0]     m_dec_cfi,
    output wire [`DMI_LANES-1:0]                m_dec_pred_taken,
    output wire [`DMI_LANES*`DMI_VA_W-1:0]      m_dec_pred_target,
    output wire [`DMI_LANES*`DMI_FAULT_W-1:0]   m_dec_fault,
    output wire [`DMI_LANES-1:0]                m_dec_fault_upper
);

endmodule

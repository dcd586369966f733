// L1 instruction cache with the F0 to F2 fetch pipeline and the miss unit.
`include "dmi_defs.vh"

module dmi_icache #(
    parameter VARIANT = 0,
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12
) (
    input wire clk,
    input wire rst,

    // FETCH REQUESTS
    input  wire                 ftq_f0_valid,
    output wire                 ic_f0_ready,
    input  wire [FTQ_IDX_W:0]   ftq_f0_ptr,
    input  wire [`DMI_VA_W-1:0] ftq_f0_start,
    input  wire                 ftq_f0_redirect,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_flush_valid,
    input wire [FTQ_IDX_W:0] ftq_flush_ptr,

    // ITLB FETCH LOOKUPS
    output wire [1:0]               ic_tlb_valid,
    output wire [2*`DMI_VA_W-1:0]   ic_tlb_vaddr,
    input  wire [1:0]               tlb_hit,
    input  wire [2*`DMI_PPN_W-1:0]  tlb_ppn,
    input  wire [2*`DMI_FAULT_W-1:0] tlb_fault,
    input  wire                     tlb_walk_done,

    // PROTECTION CONFIGURATION
    input wire [`DMI_PRIV_W-1:0]                        csr_priv,
    input wire [`DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0]     csr_pmpcfg,
    input wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0]    csr_pmpaddr,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0]    csr_pma_base,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0]    csr_pma_limit,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0]    csr_pma_attr,

    // FETCH PACKET TO PREDECODE
    output wire                        ic_pkt_valid,
    input  wire                        dl_pkt_ready,
    output wire [FTQ_IDX_W:0]          ic_pkt_ptr,
    output wire [`DMI_VA_W-1:0]        ic_pkt_start,
    output wire [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    output wire [`DMI_FAULT_W-1:0]     ic_pkt_fault_lo,
    output wire [`DMI_FAULT_W-1:0]     ic_pkt_fault_hi,

    // FENCE
    input wire fn_fencei,

    // AXI4 READ
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [`DMI_AXI_ID_W-1:0]   m_axi_arid,
    output wire [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0]                 m_axi_arlen,
    output wire [2:0]                 m_axi_arsize,
    output wire [1:0]                 m_axi_arburst,
    output wire [3:0]                 m_axi_arcache,
    output wire [2:0]                 m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [`DMI_AXI_ID_W-1:0]   m_axi_rid,
    input  wire [`DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [1:0]                 m_axi_rresp,
    input  wire                       m_axi_rlast,

    // EVENTS
    output wire ic_demand_miss,
    output wire ic_miss_parked
);

endmodule

// Fully associative ITLB with three lookup ports and the L2 TLB request port.
`include "dmi_defs.vh"

module dmi_itlb #(
    parameter ITLB_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    input wire [`DMI_PRIV_W-1:0] csr_priv,
    input wire [`DMI_SATP_W-1:0] csr_satp,

    // FETCH LOOKUPS
    input  wire [1:0]                ic_tlb_valid,
    input  wire [2*`DMI_VA_W-1:0]    ic_tlb_vaddr,
    output wire [1:0]                tlb_hit,
    output wire [2*`DMI_PPN_W-1:0]   tlb_ppn,
    output wire [2*`DMI_FAULT_W-1:0] tlb_fault,
    output wire                      tlb_walk_done,

    // PREFETCH LOOKUP
    input  wire                    pf_tlb_valid,
    input  wire [`DMI_VA_W-1:0]    pf_tlb_vaddr,
    output wire                    pf_tlb_hit,
    output wire [`DMI_PPN_W-1:0]   pf_tlb_ppn,
    output wire [`DMI_FAULT_W-1:0] pf_tlb_fault,

    // FLUSHES
    input wire                    fn_sfence_valid,
    input wire [`DMI_VA_W-1:0]    fn_sfence_vaddr,
    input wire [`DMI_ASID_W-1:0]  fn_sfence_asid,
    input wire                    fn_sfence_vaddr_valid,
    input wire                    fn_sfence_asid_valid,
    input wire                    fn_satp_change,

    // L2 TLB PORT
    output wire                     m_tlb_req_valid,
    input  wire                     m_tlb_req_ready,
    output wire [`DMI_VPN_W-1:0]    m_tlb_req_vpn,
    output wire [`DMI_ASID_W-1:0]   m_tlb_req_asid,
    output wire [`DMI_SATP_W-1:0]   m_tlb_req_satp,
    input  wire                     m_tlb_resp_valid,
    input  wire [`DMI_VPN_W-1:0]    m_tlb_resp_vpn,
    input  wire [`DMI_ASID_W-1:0]   m_tlb_resp_asid,
    input  wire [63:0]              m_tlb_resp_pte,
    input  wire [`DMI_LEVEL_W-1:0]  m_tlb_resp_level,
    input  wire [`DMI_FAULT_W-1:0]  m_tlb_resp_fault
);

endmodule

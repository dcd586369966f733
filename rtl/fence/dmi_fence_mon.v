// Fence handling, control registers and event counters.
`include "dmi_defs.vh"

module dmi_fence_mon #(
    parameter VARIANT = 0
) (
    input wire clk,
    input wire rst,

    // FENCE PORT
    input  wire                   s_fence_valid,
    output wire                   s_fence_ready,
    input  wire [`DMI_FENCE_W-1:0] s_fence_kind,
    input  wire [`DMI_VA_W-1:0]   s_fence_vaddr,
    input  wire [`DMI_ASID_W-1:0] s_fence_asid,
    input  wire                   s_fence_vaddr_valid,
    input  wire                   s_fence_asid_valid,

    input wire [`DMI_SATP_W-1:0] csr_satp,

    // FENCE ACTIONS
    output wire                   fn_fencei,
    output wire                   fn_sfence_valid,
    output wire [`DMI_VA_W-1:0]   fn_sfence_vaddr,
    output wire [`DMI_ASID_W-1:0] fn_sfence_asid,
    output wire                   fn_sfence_vaddr_valid,
    output wire                   fn_sfence_asid_valid,
    output wire                   fn_satp_change,
    output wire                   fn_flush,

    // REGISTER PORT
    input  wire                       s_reg_req_valid,
    output wire                       s_reg_req_ready,
    input  wire                       s_reg_req_write,
    input  wire [`DMI_REG_ADDR_W-1:0] s_reg_req_addr,
    input  wire [`DMI_REG_DATA_W-1:0] s_reg_req_wdata,
    output wire                       s_reg_resp_valid,
    output wire [`DMI_REG_DATA_W-1:0] s_reg_resp_rdata,
    output wire                       s_reg_resp_error,

    // EVENTS
    input wire ic_demand_miss,
    input wire ic_miss_parked,
    input wire dl_ibuf_empty,
    input wire bp_ras_drop,
    input wire pf_issued,
    input wire pf_used,
    input wire pf_late,
    input wire pf_unused,
    input wire [`DMI_LEAD_W-1:0] pf_lead,

    // CONTROL
    output wire                   ctrl_pf_enable,
    output wire                   ctrl_hint_enable,
    output wire [`DMI_LEAD_W-1:0] ctrl_lead_init,
    output wire [`DMI_LEAD_W-1:0] ctrl_lead_min,
    output wire [`DMI_LEAD_W-1:0] ctrl_lead_max
);

endmodule

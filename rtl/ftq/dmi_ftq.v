// Fetch target queue with redirect arbitration, fetch requests and commit.
`include "dmi_defs.vh"

module dmi_ftq #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6
) (
    input wire clk,
    input wire rst,

    // BACKEND REDIRECT
    input  wire                   s_redirect_valid,
    output wire                   s_redirect_ready,
    input  wire [FTQ_IDX_W-1:0]   s_redirect_idx,
    input  wire [`DMI_HW_IDX_W-1:0] s_redirect_offset,
    input  wire [`DMI_KIND_W-1:0] s_redirect_kind,
    input  wire [`DMI_VA_W-1:0]   s_redirect_target,

    // COMMIT
    input  wire                 s_commit_valid,
    output wire                 s_commit_ready,
    input  wire [FTQ_IDX_W-1:0] s_commit_idx,

    // PREDICTION WRITES
    output wire                     ftq_alloc_ready,
    output wire [FTQ_IDX_W:0]       ftq_alloc_ptr,
    input  wire                     bp_p1_valid,
    input  wire [`DMI_VA_W-1:0]     bp_p1_start,
    input  wire                     bp_p1_taken,
    input  wire [`DMI_HW_IDX_W-1:0] bp_p1_offset,
    input  wire [`DMI_CFI_W-1:0]    bp_p1_cfi,
    input  wire [`DMI_VA_W-1:0]     bp_p1_target,
    input  wire                     bp_p1_sweep,
    input  wire                     bp_p2_valid,
    input  wire [FTQ_IDX_W:0]       bp_p2_ptr,
    input  wire                     bp_p2_taken,
    input  wire [`DMI_HW_IDX_W-1:0] bp_p2_offset,
    input  wire [`DMI_CFI_W-1:0]    bp_p2_cfi,
    input  wire [`DMI_VA_W-1:0]     bp_p2_target,
    input  wire                     bp_p3_valid,
    input  wire [FTQ_IDX_W:0]       bp_p3_ptr,
    input  wire                     bp_p3_taken,
    input  wire [`DMI_HW_IDX_W-1:0] bp_p3_offset,
    input  wire [`DMI_CFI_W-1:0]    bp_p3_cfi,
    input  wire [`DMI_VA_W-1:0]     bp_p3_target,

    // RECOVERY TO PREDICTION
    output wire                     ftq_rec_valid,
    output wire [`DMI_SRC_W-1:0]    ftq_rec_src,
    output wire [FTQ_IDX_W:0]       ftq_rec_ptr,
    output wire [`DMI_HW_IDX_W-1:0] ftq_rec_offset,
    output wire [`DMI_KIND_W-1:0]   ftq_rec_kind,
    output wire [`DMI_VA_W-1:0]     ftq_rec_target,
    output wire [`DMI_VA_W-1:0]     ftq_rec_start,

    // COMMIT TO TRAINING
    output wire                       ftq_cm_valid,
    input  wire                       bp_cm_ready,
    output wire [FTQ_IDX_W:0]         ftq_cm_ptr,
    output wire [`DMI_VA_W-1:0]       ftq_cm_start,
    output wire                       ftq_cm_taken,
    output wire [`DMI_HW_IDX_W-1:0]   ftq_cm_offset,
    output wire [`DMI_CFI_W-1:0]      ftq_cm_cfi,
    output wire [`DMI_VA_W-1:0]       ftq_cm_target,
    output wire                       ftq_cm_redirected,
    output wire [`DMI_KIND_W-1:0]     ftq_cm_kind,
    output wire                       ftq_cm_sweep,
    output wire [1:0]                 ftq_cm_br_valid,
    output wire [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset,
    output wire [2*`DMI_CFI_W-1:0]    ftq_cm_br_cfi,
    output wire [2*`DMI_VA_W-1:0]     ftq_cm_br_target,
    output wire                       ftq_cm_br_more,

    // FETCH REQUESTS
    output wire                 ftq_f0_valid,
    input  wire                 ic_f0_ready,
    output wire [FTQ_IDX_W:0]   ftq_f0_ptr,
    output wire [`DMI_VA_W-1:0] ftq_f0_start,
    output wire                 ftq_f0_redirect,

    // FLUSHES
    output wire               ftq_flush_all,
    output wire               ftq_flush_valid,
    output wire [FTQ_IDX_W:0] ftq_flush_ptr,

    // D2 EXIT READ
    input  wire [FTQ_IDX_W:0]       dl_d2_ptr,
    output wire [`DMI_VA_W-1:0]     ftq_d2_start,
    output wire                     ftq_d2_taken,
    output wire [`DMI_HW_IDX_W-1:0] ftq_d2_offset,
    output wire [`DMI_CFI_W-1:0]    ftq_d2_cfi,
    output wire [`DMI_VA_W-1:0]     ftq_d2_target,

    // PREDECODE BRANCH RECORDS
    input wire                       dl_pd_valid,
    input wire [FTQ_IDX_W:0]         dl_pd_ptr,
    input wire [1:0]                 dl_pd_br_valid,
    input wire [2*`DMI_HW_IDX_W-1:0] dl_pd_br_offset,
    input wire [2*`DMI_CFI_W-1:0]    dl_pd_br_cfi,
    input wire [2*`DMI_VA_W-1:0]     dl_pd_br_target,
    input wire                       dl_pd_br_more,

    // PREDECODE REDIRECT
    input  wire                     dl_pdr_valid,
    output wire                     ftq_pdr_ready,
    input  wire [FTQ_IDX_W:0]       dl_pdr_ptr,
    input  wire                     dl_pdr_taken,
    input  wire [`DMI_HW_IDX_W-1:0] dl_pdr_offset,
    input  wire [`DMI_CFI_W-1:0]    dl_pdr_cfi,
    input  wire [`DMI_VA_W-1:0]     dl_pdr_target,

    // FENCE
    input wire fn_flush
);

endmodule

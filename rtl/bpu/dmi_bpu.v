// Prediction pipeline P1 to P3 with the micro BTB, main BTB, bimodal base and RAS.
`include "dmi_defs.vh"

module dmi_bpu #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6
) (
    input wire clk,
    input wire rst,

    input wire [`DMI_VA_W-1:0] csr_boot_addr,

    // FTQ ALLOCATION
    input wire               ftq_alloc_ready,
    input wire [FTQ_IDX_W:0] ftq_alloc_ptr,

    // PREDICTION WRITES
    output wire                     bp_p1_valid,
    output wire [`DMI_VA_W-1:0]     bp_p1_start,
    output wire                     bp_p1_taken,
    output wire [`DMI_HW_IDX_W-1:0] bp_p1_offset,
    output wire [`DMI_CFI_W-1:0]    bp_p1_cfi,
    output wire [`DMI_VA_W-1:0]     bp_p1_target,
    output wire                     bp_p1_sweep,
    output wire                     bp_p2_valid,
    output wire [FTQ_IDX_W:0]       bp_p2_ptr,
    output wire                     bp_p2_taken,
    output wire [`DMI_HW_IDX_W-1:0] bp_p2_offset,
    output wire [`DMI_CFI_W-1:0]    bp_p2_cfi,
    output wire [`DMI_VA_W-1:0]     bp_p2_target,
    output wire                     bp_p3_valid,
    output wire [FTQ_IDX_W:0]       bp_p3_ptr,
    output wire                     bp_p3_taken,
    output wire [`DMI_HW_IDX_W-1:0] bp_p3_offset,
    output wire [`DMI_CFI_W-1:0]    bp_p3_cfi,
    output wire [`DMI_VA_W-1:0]     bp_p3_target,

    // RECOVERY
    input wire                     ftq_rec_valid,
    input wire [`DMI_SRC_W-1:0]    ftq_rec_src,
    input wire [FTQ_IDX_W:0]       ftq_rec_ptr,
    input wire [`DMI_HW_IDX_W-1:0] ftq_rec_offset,
    input wire [`DMI_KIND_W-1:0]   ftq_rec_kind,
    input wire [`DMI_VA_W-1:0]     ftq_rec_target,
    input wire [`DMI_VA_W-1:0]     ftq_rec_start,

    // COMMIT TRAINING
    input  wire                       ftq_cm_valid,
    output wire                       bp_cm_ready,
    input  wire [FTQ_IDX_W:0]         ftq_cm_ptr,
    input  wire [`DMI_VA_W-1:0]       ftq_cm_start,
    input  wire                       ftq_cm_taken,
    input  wire [`DMI_HW_IDX_W-1:0]   ftq_cm_offset,
    input  wire [`DMI_CFI_W-1:0]      ftq_cm_cfi,
    input  wire [`DMI_VA_W-1:0]       ftq_cm_target,
    input  wire                       ftq_cm_redirected,
    input  wire [`DMI_KIND_W-1:0]     ftq_cm_kind,
    input  wire                       ftq_cm_sweep,
    input  wire [1:0]                 ftq_cm_br_valid,
    input  wire [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset,
    input  wire [2*`DMI_CFI_W-1:0]    ftq_cm_br_cfi,
    input  wire [2*`DMI_VA_W-1:0]     ftq_cm_br_target,
    input  wire                       ftq_cm_br_more,

    // EVENTS
    output wire bp_ras_drop
);

endmodule

// Proof harness for the fetch target queue at eight entries.
`include "dmi_defs.vh"

module ftq_formal (
    input logic clk,
    input logic rst,

    // FREE INPUTS
    input logic                       s_redirect_valid,
    input logic [                2:0] s_redirect_idx,
    input logic [  `DMI_HW_IDX_W-1:0] s_redirect_offset,
    input logic [    `DMI_KIND_W-1:0] s_redirect_kind,
    input logic [      `DMI_VA_W-1:0] s_redirect_target,
    input logic                       s_commit_valid,
    input logic [                2:0] s_commit_idx,
    input logic                       bp_p1_valid,
    input logic [      `DMI_VA_W-1:0] bp_p1_start,
    input logic                       bp_p1_taken,
    input logic [  `DMI_HW_IDX_W-1:0] bp_p1_offset,
    input logic [     `DMI_CFI_W-1:0] bp_p1_cfi,
    input logic [      `DMI_VA_W-1:0] bp_p1_target,
    input logic                       bp_p1_sweep,
    input logic                       bp_p2_valid,
    input logic [                3:0] bp_p2_ptr,
    input logic                       bp_p2_taken,
    input logic [  `DMI_HW_IDX_W-1:0] bp_p2_offset,
    input logic [     `DMI_CFI_W-1:0] bp_p2_cfi,
    input logic [      `DMI_VA_W-1:0] bp_p2_target,
    input logic                       bp_p3_valid,
    input logic [                3:0] bp_p3_ptr,
    input logic                       bp_p3_taken,
    input logic [  `DMI_HW_IDX_W-1:0] bp_p3_offset,
    input logic [     `DMI_CFI_W-1:0] bp_p3_cfi,
    input logic [      `DMI_VA_W-1:0] bp_p3_target,
    input logic                       bp_cm_ready,
    input logic                       ic_f0_ready,
    input logic                       ic_whole_valid,
    input logic [                3:0] ic_whole_ptr,
    input logic [                3:0] dl_d1_ptr,
    input logic                       dl_d2_load,
    input logic                       dl_pd_valid,
    input logic [                3:0] dl_pd_ptr,
    input logic [                1:0] dl_pd_br_valid,
    input logic [2*`DMI_HW_IDX_W-1:0] dl_pd_br_offset,
    input logic [   2*`DMI_CFI_W-1:0] dl_pd_br_cfi,
    input logic [    2*`DMI_VA_W-1:0] dl_pd_br_target,
    input logic                       dl_pd_br_more,
    input logic                       dl_pdr_valid,
    input logic [                3:0] dl_pdr_ptr,
    input logic                       dl_pdr_taken,
    input logic [  `DMI_HW_IDX_W-1:0] dl_pdr_offset,
    input logic [     `DMI_CFI_W-1:0] dl_pdr_cfi,
    input logic [      `DMI_VA_W-1:0] dl_pdr_target,
    input logic                       fn_flush,
    input logic [                3:0] pf_rd_ptr,
    input logic                       pf_advance,
    input logic                       pf_stop_valid,
    input logic [                3:0] pf_stop_ptr
);

  // OUTPUTS
  logic                       s_redirect_ready;
  logic                       s_commit_ready;
  logic                       ftq_alloc_ready;
  logic [                3:0] ftq_alloc_ptr;
  logic                       ftq_rec_valid;
  logic [     `DMI_SRC_W-1:0] ftq_rec_src;
  logic [                3:0] ftq_rec_ptr;
  logic [  `DMI_HW_IDX_W-1:0] ftq_rec_offset;
  logic [    `DMI_KIND_W-1:0] ftq_rec_kind;
  logic [      `DMI_VA_W-1:0] ftq_rec_target;
  logic [      `DMI_VA_W-1:0] ftq_rec_start;
  logic                       ftq_cm_valid;
  logic [                3:0] ftq_cm_ptr;
  logic [      `DMI_VA_W-1:0] ftq_cm_start;
  logic                       ftq_cm_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_cm_offset;
  logic [     `DMI_CFI_W-1:0] ftq_cm_cfi;
  logic [      `DMI_VA_W-1:0] ftq_cm_target;
  logic                       ftq_cm_redirected;
  logic [    `DMI_KIND_W-1:0] ftq_cm_kind;
  logic                       ftq_cm_sweep;
  logic [                1:0] ftq_cm_br_valid;
  logic [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset;
  logic [   2*`DMI_CFI_W-1:0] ftq_cm_br_cfi;
  logic [    2*`DMI_VA_W-1:0] ftq_cm_br_target;
  logic                       ftq_cm_br_more;
  logic                       ftq_f0_valid;
  logic [                3:0] ftq_f0_ptr;
  logic [      `DMI_VA_W-1:0] ftq_f0_start;
  logic                       ftq_f0_redirect;
  logic                       ftq_f0_pdr;
  logic [      `DMI_VA_W-1:0] ftq_f0_read_start;
  logic [  `DMI_HW_IDX_W-1:0] ftq_f0_offset;
  logic                       ftq_target_exit_valid;
  logic [  `DMI_HW_IDX_W-1:0] ftq_target_offset;
  logic                       ftq_flush_all;
  logic                       ftq_partial_flush;
  logic [                3:0] ftq_partial_flush_ptr;
  logic                       ftq_ovr_valid;
  logic [                3:0] ftq_ovr_ptr;
  logic [                3:0] ftq_ovr_offset;
  logic [      `DMI_VA_W-1:0] ftq_d1_start;
  logic                       ftq_d1_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_d1_offset;
  logic [      `DMI_VA_W-1:0] ftq_d1_target;
  logic [      `DMI_VA_W-1:0] ftq_d2_target;
  logic                       ftq_pdr_ready;
  logic [                3:0] ftq_pf_ptr;
  logic [                3:0] ftq_fetch_ptr;
  logic [                3:0] ftq_predict_ptr;
  logic                       ftq_pf_flush;
  logic [      `DMI_VA_W-1:0] ftq_pf_start;
  logic                       ftq_pf_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_pf_offset;

  dmi_ftq #(
      .FTQ_ENTRIES(8),
      .FTQ_IDX_W  (3)
  ) u_ftq (
      .*
  );

  // Start in reset, after which reset may come in any cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (rst);

endmodule

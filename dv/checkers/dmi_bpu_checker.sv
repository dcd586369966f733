// Handshake, override and recovery properties of the prediction pipeline.
`include "dmi_defs.vh"

module dmi_bpu_checker #(
    parameter FTQ_IDX_W = 6
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     ftq_alloc_ready,
    input logic [      FTQ_IDX_W:0] ftq_alloc_ptr,
    input logic                     bp_p1_valid,
    input logic [             63:0] bp_p1_start,
    input logic                     bp_p2_valid,
    input logic                     bp_p2_taken,
    input logic [`DMI_HW_IDX_W-1:0] bp_p2_offset,
    input logic [   `DMI_CFI_W-1:0] bp_p2_cfi,
    input logic [    `DMI_VA_W-1:0] bp_p2_target,
    input logic                     bp_p3_valid,
    input logic                     bp_cm_ready,
    input logic                     bp_ras_drop,
    input logic                     ftq_rec_valid,
    input logic [      FTQ_IDX_W:0] ftq_rec_ptr,
    input logic [             63:0] ftq_rec_target,
    input logic                     p2_valid_reg,
    input logic [      FTQ_IDX_W:0] p2_ptr_reg,
    input logic                     p2_p1_taken_reg,
    input logic [`DMI_HW_IDX_W-1:0] p2_p1_offset_reg,
    input logic [   `DMI_CFI_W-1:0] p2_p1_cfi_reg,
    input logic [    `DMI_VA_W-1:0] p2_p1_target_reg,
    input logic [              1:0] p2_p1_count_reg,
    input logic [              1:0] p2_count,
    input logic                     p3_valid_reg,
    input logic [      FTQ_IDX_W:0] p3_ptr_reg,
    input logic                     sweeping,
    input logic                     lookup_en,
    input logic                     p1_live
);

  // RESET
  // The stages clear at the end of the first reset cycle, and reset gates no output. The
  // previous reset is kept here from a known value, because $past in the first cycle reads the
  // random initial value of its sampling register.
  logic rst_before = 1'b0;
  always @(posedge clk) rst_before <= rst;

  assert property (@(posedge clk) rst && rst_before |-> !bp_p2_valid && !bp_p3_valid && !bp_ras_drop);

  // P1 HANDSHAKE
  // P1 offers its block in every cycle, and an override of the same cycle
  // squashes it, because the override must not reach the FTQ's F0 bypass.
  // A P3 override squashes a waiting P1 block, because the block in P3 was
  // written before the queue filled.
  assert property (@(posedge clk) disable iff (rst) bp_p1_valid);
  assert property (@(posedge clk) disable iff (rst) p1_live == (!bp_p2_valid && !bp_p3_valid));
  assert property (@(posedge clk) disable iff (rst)
                   p1_live && !ftq_alloc_ready && !ftq_rec_valid |=>
                   bp_p3_valid || (p1_live && $stable(
      bp_p1_start
  )));
  assert property (@(posedge clk) disable iff (rst)
                   p1_live && ftq_alloc_ready && !ftq_rec_valid |=>
                   p2_valid_reg && (p2_ptr_reg == $past(
      ftq_alloc_ptr
  )));

  // OVERRIDES
  assert property (@(posedge clk) disable iff (rst) bp_p2_valid |-> p2_valid_reg && !p1_live);
  // Without an override the FTQ keeps the P1 exit, which must then be the P2 exit
  assert property (@(posedge clk) disable iff (rst)
                   p2_valid_reg && !bp_p2_valid && !bp_p3_valid |->
                   (p2_p1_taken_reg == bp_p2_taken) && (p2_p1_offset_reg == bp_p2_offset) &&
                   (p2_p1_cfi_reg == bp_p2_cfi) && (p2_p1_target_reg == bp_p2_target) &&
                   (p2_p1_count_reg == p2_count));

  // RECOVERY
  assert property (@(posedge clk) disable iff (rst) ftq_rec_valid |=> (bp_p1_start == $past(
      ftq_rec_target
  )) && !p2_valid_reg);
  // The redirected entry has left P2, so its checkpoint row is not being written
  assert property (@(posedge clk) disable iff (rst)
                   ftq_rec_valid && p2_valid_reg |-> ftq_rec_ptr != p2_ptr_reg);
  assert property (@(posedge clk) disable iff (rst)
                   ftq_rec_valid && p3_valid_reg |-> ftq_rec_ptr != p3_ptr_reg);

  // INIT SWEEP
  assert property (@(posedge clk) disable iff (rst) sweeping |-> !lookup_en);

endmodule

bind dmi_bpu dmi_bpu_checker #(
    .FTQ_IDX_W(FTQ_IDX_W)
) u_bpu_checker (
    .clk             (clk),
    .rst             (rst),
    .ftq_alloc_ready (ftq_alloc_ready),
    .ftq_alloc_ptr   (ftq_alloc_ptr),
    .bp_p1_valid     (bp_p1_valid),
    .bp_p1_start     (bp_p1_start),
    .bp_p2_valid     (bp_p2_valid),
    .bp_p2_taken     (bp_p2_taken),
    .bp_p2_offset    (bp_p2_offset),
    .bp_p2_cfi       (bp_p2_cfi),
    .bp_p2_target    (bp_p2_target),
    .bp_p3_valid     (bp_p3_valid),
    .bp_cm_ready     (bp_cm_ready),
    .bp_ras_drop     (bp_ras_drop),
    .ftq_rec_valid   (ftq_rec_valid),
    .ftq_rec_ptr     (ftq_rec_ptr),
    .ftq_rec_target  (ftq_rec_target),
    .p2_valid_reg    (p2_valid_reg),
    .p2_ptr_reg      (p2_ptr_reg),
    .p2_p1_taken_reg (p2_p1_taken_reg),
    .p2_p1_offset_reg(p2_p1_offset_reg),
    .p2_p1_cfi_reg   (p2_p1_cfi_reg),
    .p2_p1_target_reg(p2_p1_target_reg),
    .p2_p1_count_reg (p2_p1_count_reg),
    .p2_count        (p2_count),
    .p3_valid_reg    (p3_valid_reg),
    .p3_ptr_reg      (p3_ptr_reg),
    .sweeping        (sweeping),
    .lookup_en       (lookup_en),
    .p1_live         (p1_live)
);

// Commit handshake and update queue properties of the training unit.
module dmi_bpu_train_checker #(
    parameter FTQ_IDX_W = 6,
    parameter QUEUE_DEPTH = 4,
    parameter QUEUE_W = 2
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 ftq_cm_valid,
    input logic                 bp_cm_ready,
    input logic [  FTQ_IDX_W:0] ftq_cm_ptr,
    input logic                 meta_rd_en,
    input logic                 meta_held_reg,
    input logic                 meta_wr_valid,
    input logic [FTQ_IDX_W-1:0] meta_wr_index,
    input logic [    QUEUE_W:0] btb_count_reg,
    input logic [    QUEUE_W:0] bim_count_reg,
    input logic                 btb_push,
    input logic                 btb_pop,
    input logic                 bim_push,
    input logic                 bim_pop,
    input logic                 btb_wr_valid,
    input logic                 btb_wr_ready,
    input logic                 bim_wr_valid,
    input logic                 bim_wr_ready,
    input logic                 stage_valid_reg,
    input logic [  QUEUE_W-1:0] btb_head_reg,
    input logic [  QUEUE_W-1:0] btb_tail_reg,
    input logic [  QUEUE_W-1:0] bim_head_reg,
    input logic [  QUEUE_W-1:0] bim_tail_reg
);

  wire [QUEUE_W:0] stage = {{QUEUE_W{1'b0}}, stage_valid_reg};

  // COMMIT HANDSHAKE
  // The metadata row is read when the commit is first offered, long after the
  // block left P3 and before the FTQ can hand the slot to a new block
  assert property (@(posedge clk) disable iff (rst)
                   meta_rd_en && meta_wr_valid |-> ftq_cm_ptr[FTQ_IDX_W-1:0] != meta_wr_index);
  assert property (@(posedge clk) disable iff (rst) ftq_cm_valid && !meta_held_reg |-> meta_rd_en);
  assert property (@(posedge clk) disable iff (rst)
                   ftq_cm_valid && !bp_cm_ready |=> meta_held_reg && !meta_rd_en);
  assert property (@(posedge clk) disable iff (rst)
                   ftq_cm_valid && bp_cm_ready |=> (btb_count_reg <= QUEUE_DEPTH) &&
                   (bim_count_reg <= QUEUE_DEPTH));

  // UPDATE QUEUES
  assert property (@(posedge clk) disable iff (rst) btb_count_reg + stage <= QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (rst) bim_count_reg + stage <= QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (rst)
                   btb_tail_reg == btb_head_reg + btb_count_reg[QUEUE_W-1:0]);
  assert property (@(posedge clk) disable iff (rst)
                   bim_tail_reg == bim_head_reg + bim_count_reg[QUEUE_W-1:0]);
  assert property (@(posedge clk) disable iff (rst) btb_count_reg <= QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (rst) bim_count_reg <= QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (rst)
                   btb_push && !btb_pop |-> btb_count_reg < QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (rst)
                   bim_push && !bim_pop |-> bim_count_reg < QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (rst) btb_wr_valid && !btb_wr_ready |=> btb_wr_valid);
  assert property (@(posedge clk) disable iff (rst) bim_wr_valid && !bim_wr_ready |=> bim_wr_valid);
  assert property (@(posedge clk) disable iff (rst)
                   (btb_count_reg == QUEUE_DEPTH) || (bim_count_reg == QUEUE_DEPTH) |->
                   !bp_cm_ready);

endmodule

bind dmi_bpu_train dmi_bpu_train_checker #(
    .FTQ_IDX_W  (FTQ_IDX_W),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QUEUE_W    (QUEUE_W)
) u_train_checker (
    .clk            (clk),
    .rst            (rst),
    .ftq_cm_valid   (ftq_cm_valid),
    .bp_cm_ready    (bp_cm_ready),
    .ftq_cm_ptr     (ftq_cm_ptr),
    .meta_rd_en     (meta_rd_en),
    .meta_held_reg  (meta_held_reg),
    .meta_wr_valid  (meta_wr_valid),
    .meta_wr_index  (meta_wr_index),
    .btb_count_reg  (btb_count_reg),
    .bim_count_reg  (bim_count_reg),
    .btb_push       (btb_push),
    .btb_pop        (btb_pop),
    .bim_push       (bim_push),
    .bim_pop        (bim_pop),
    .btb_wr_valid   (btb_wr_valid),
    .btb_wr_ready   (btb_wr_ready),
    .bim_wr_valid   (bim_wr_valid),
    .bim_wr_ready   (bim_wr_ready),
    .stage_valid_reg(stage_valid_reg),
    .btb_head_reg   (btb_head_reg),
    .btb_tail_reg   (btb_tail_reg),
    .bim_head_reg   (bim_head_reg),
    .bim_tail_reg   (bim_tail_reg)
);

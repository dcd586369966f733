// Proof harness of the training queues at an 8-entry FTQ.
module bpu_queue_harness (
    input logic         clk,
    input logic         rst,
    input logic         meta_wr_valid,
    input logic [  2:0] meta_wr_index,
    input logic [510:0] meta_wr_data,
    input logic [159:0] itt_meta_wr_data,
    input logic         ftq_cm_valid,
    input logic [  3:0] ftq_cm_ptr,
    input logic [ 63:0] ftq_cm_start,
    input logic         ftq_cm_taken,
    input logic [  3:0] ftq_cm_offset,
    input logic [  2:0] ftq_cm_cfi,
    input logic [ 63:0] ftq_cm_target,
    input logic         ftq_cm_redirected,
    input logic [  3:0] ftq_cm_kind,
    input logic         ftq_cm_sweep,
    input logic [  1:0] ftq_cm_br_valid,
    input logic [  7:0] ftq_cm_br_offset,
    input logic [  5:0] ftq_cm_br_cfi,
    input logic [127:0] ftq_cm_br_target,
    input logic         ftq_cm_br_more,
    input logic         btb_wr_ready,
    input logic         bim_wr_ready,
    input logic         btb_sweep,
    input logic [  5:0] tage_wr_ready,
    input logic [  4:0] itt_wr_ready
);

  logic bp_cm_ready;
  logic btb_wr_valid;
  logic bim_wr_valid;
  logic [5:0] tage_wr_valid;
  logic [4:0] itt_wr_valid;
  logic started = 1'b0;

  dmi_bpu_train #(
      .FTQ_ENTRIES(8),
      .FTQ_IDX_W  (3)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .meta_wr_valid    (meta_wr_valid),
      .meta_wr_index    (meta_wr_index),
      .meta_wr_data     (meta_wr_data),
      .itt_meta_wr_data (itt_meta_wr_data),
      .ftq_cm_valid     (ftq_cm_valid),
      .bp_cm_ready      (bp_cm_ready),
      .ftq_cm_ptr       (ftq_cm_ptr),
      .ftq_cm_start     (ftq_cm_start),
      .ftq_cm_taken     (ftq_cm_taken),
      .ftq_cm_offset    (ftq_cm_offset),
      .ftq_cm_cfi       (ftq_cm_cfi),
      .ftq_cm_target    (ftq_cm_target),
      .ftq_cm_redirected(ftq_cm_redirected),
      .ftq_cm_kind      (ftq_cm_kind),
      .ftq_cm_sweep     (ftq_cm_sweep),
      .ftq_cm_br_valid  (ftq_cm_br_valid),
      .ftq_cm_br_offset (ftq_cm_br_offset),
      .ftq_cm_br_cfi    (ftq_cm_br_cfi),
      .ftq_cm_br_target (ftq_cm_br_target),
      .ftq_cm_br_more   (ftq_cm_br_more),
      .ubtb_upd_valid   (),
      .ubtb_upd_start   (),
      .ubtb_upd_taken   (),
      .ubtb_upd_offset  (),
      .ubtb_upd_cfi     (),
      .ubtb_upd_target  (),
      .ubtb_upd_count   (),
      .ubtb_upd_keep    (),
      .btb_wr_valid     (btb_wr_valid),
      .btb_wr_ready     (btb_wr_ready),
      .btb_wr_set       (),
      .btb_wr_way       (),
      .btb_wr_entry     (),
      .btb_sweep        (btb_sweep),
      .btb_write_count  (),
      .bim_wr_valid     (bim_wr_valid),
      .bim_wr_ready     (bim_wr_ready),
      .bim_wr_index     (),
      .bim_wr_row       (),
      .tage_wr_valid    (tage_wr_valid),
      .tage_wr_ready    (tage_wr_ready),
      .tage_wr_index    (),
      .tage_wr_slots    (),
      .tage_wr_entries  (),
      .use_alt          (),
      .itt_wr_valid     (itt_wr_valid),
      .itt_wr_ready     (itt_wr_ready),
      .itt_wr_index     (),
      .itt_wr_entry     (),
      .ras_cm_valid     (),
      .ras_cm_pop       (),
      .ras_cm_push      (),
      .ras_cm_addr      (),
      .ras_cm_free      (),
      .ras_cm_free_ptr  ()
  );

  // RESET FIRST
  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (rst);
    end
  end

  // QUEUE BOUNDS
  wire [2:0] stage = {2'd0, dut.stage_valid_reg};

  always @(posedge clk) begin
    if (started && !rst) begin
      assert (dut.btb_count_reg + stage <= 3'd4);
      assert (dut.bim_count_reg + stage <= 3'd4);
      assert (!(bp_cm_ready && (dut.btb_count_reg == 3'd4)));
      assert (btb_wr_valid == (dut.btb_count_reg != 3'd0));
      assert (bim_wr_valid == (dut.bim_count_reg != 3'd0));
      assert (dut.btb_tail_reg == dut.btb_head_reg + dut.btb_count_reg[1:0]);
      assert (dut.bim_tail_reg == dut.bim_head_reg + dut.bim_count_reg[1:0]);
    end
  end

  // TAGGED TABLE QUEUES
  genvar queue_table;
  generate
    for (queue_table = 0; queue_table < 6; queue_table = queue_table + 1) begin : g_tage
      always @(posedge clk) begin
        if (started && !rst) begin
          assert (dut.g_tage_queue[queue_table].count + stage <= 3'd4);
          assert (tage_wr_valid[queue_table] == (dut.g_tage_queue[queue_table].count != 3'd0));
          assert (dut.g_tage_queue[queue_table].u_queue.tail_reg ==
                  dut.g_tage_queue[queue_table].u_queue.head_reg +
                  dut.g_tage_queue[queue_table].count[1:0]);
        end
      end
    end
  endgenerate

  // ITTAGE QUEUES
  genvar queue;
  generate
    for (queue = 0; queue < 5; queue = queue + 1) begin : g_itt
      wire [2:0] count = dut.u_ittage_train.g_queue[queue].count_reg;
      wire [1:0] head = dut.u_ittage_train.g_queue[queue].head_reg;
      wire [1:0] tail = dut.u_ittage_train.g_queue[queue].tail_reg;

      always @(posedge clk) begin
        if (started && !rst) begin
          assert (count + stage <= 3'd4);
          assert (!(bp_cm_ready && (count == 3'd4)));
          assert (itt_wr_valid[queue] == (count != 3'd0));
          assert (tail == head + count[1:0]);
        end
      end
    end
  endgenerate

endmodule

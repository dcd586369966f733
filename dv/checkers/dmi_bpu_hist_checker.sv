// History repair and BTB uniqueness properties of the prediction pipeline.
`include "dmi_defs.vh"

module dmi_bpu_hist_checker #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter HIST_W = 305,
    parameter SLOTS_W = 10
) (
    input logic               clk,
    input logic               rst,
    input logic               ftq_rec_valid,
    input logic [FTQ_IDX_W:0] ftq_rec_ptr,
    input logic [        3:0] ftq_rec_offset,
    input logic [        3:0] ftq_rec_kind,
    input logic               p2_valid_reg,
    input logic [FTQ_IDX_W:0] p2_ptr_reg,
    input logic [ HIST_W-1:0] p2_hist_reg,
    input logic [SLOTS_W-1:0] p2_slots,
    input logic               p2_fire,
    input logic               p3_fire,
    input logic [        1:0] p2_count,
    input logic               p1_fire,
    input logic [        1:0] p1_count,
    input logic [        9:0] hist_p1_pointer,
    input logic               btb_wr_valid,
    input logic               btb_wr_ready,
    input logic [        9:0] btb_wr_set,
    input logic [        1:0] btb_wr_way,
    input logic [      127:0] btb_wr_entry,
    input logic               table_sweep,
    input logic [        9:0] sweep_count_reg
);

  // SHADOW CHECKPOINTS
  // Pointer and conditional slots of every live P2 block, kept apart from
  // the regfile so that the restore is checked against what P2 recorded.
  logic [        9:0] shadow_pointer [FTQ_ENTRIES];
  logic [SLOTS_W-1:0] shadow_slots   [FTQ_ENTRIES];
  logic               shadow_valid   [FTQ_ENTRIES];
  logic               expect_valid;
  logic [        9:0] expect_pointer;

  function automatic logic [1:0] own_bits(input logic [SLOTS_W-1:0] slots, input logic [3:0] offset,
                                          input logic [3:0] kind);
    int bits;
    bits = 0;
    if (slots[0] && (slots[4:1] < offset)) bits++;
    if (slots[5] && (slots[9:6] < offset)) bits++;
    if ((kind == `DMI_KIND_BRANCH_T) || (kind == `DMI_KIND_BRANCH_NT)) bits++;
    return (bits > 2) ? 2'd2 : 2'(bits);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_valid <= 1'b0;
      for (int entry = 0; entry < FTQ_ENTRIES; entry++) shadow_valid[entry] <= 1'b0;
    end else begin
      if (p2_valid_reg && !ftq_rec_valid) begin
        shadow_pointer[p2_ptr_reg[FTQ_IDX_W-1:0]] <= p2_hist_reg[9:0];
        shadow_slots[p2_ptr_reg[FTQ_IDX_W-1:0]]   <= p2_slots;
        shadow_valid[p2_ptr_reg[FTQ_IDX_W-1:0]]   <= 1'b1;
      end
      expect_valid <= ftq_rec_valid && shadow_valid[ftq_rec_ptr[FTQ_IDX_W-1:0]];
      expect_pointer <= shadow_pointer[ftq_rec_ptr[FTQ_IDX_W-1:0]] + 10'(own_bits(
          shadow_slots[ftq_rec_ptr[FTQ_IDX_W-1:0]], ftq_rec_offset, ftq_rec_kind
      ));
    end
  end

  // REDIRECT REPAIR
  assert property (@(posedge clk) disable iff (rst) expect_valid |-> hist_p1_pointer == expect_pointer);
  assert property (@(posedge clk) disable iff (rst)
                   expect_valid && !ftq_rec_valid |=>
                   hist_p1_pointer == $past(
      expect_pointer + (p1_fire ? 10'(p1_count) : 10'd0)
  ));

  // OVERRIDE REPAIR
  assert property (@(posedge clk) disable iff (rst)
                   p2_fire && !p3_fire && !ftq_rec_valid |=>
                   hist_p1_pointer == $past(
      p2_hist_reg[9:0] + 10'(p2_count)
  ));

  // SPECULATIVE UPDATE
  assert property (@(posedge clk) disable iff (rst)
                   p1_fire && !p2_fire && !p3_fire && !ftq_rec_valid && !expect_valid |=>
                   hist_p1_pointer == $past(
      hist_p1_pointer + 10'(p1_count)
  ));

  // BTB UNIQUENESS
  // Shadow of entry bits 20:0 (valid and tag) of every BTB way.
  logic [20:0] shadow_key  [1024] [4];
  logic        shadow_known[1024];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int set = 0; set < 1024; set++) shadow_known[set] <= 1'b0;
    end else if (table_sweep) begin
      for (int bank = 0; bank < 4; bank++) begin
        shadow_known[{sweep_count_reg[7:0], 2'(bank)}] <= 1'b1;
        for (int way = 0; way < 4; way++) shadow_key[{sweep_count_reg[7:0], 2'(bank)}][way] <= '0;
      end
    end else if (btb_wr_valid && btb_wr_ready) begin
      shadow_key[btb_wr_set][btb_wr_way] <= btb_wr_entry[20:0];
    end
  end

  function automatic logic duplicate(input logic [9:0] set, input logic [1:0] way,
                                     input logic [20:0] key);
    logic found;
    found = 1'b0;
    for (int other = 0; other < 4; other++) begin
      if ((2'(other) != way) && (shadow_key[set][other] == key)) found = 1'b1;
    end
    return found;
  endfunction

  assert property (@(posedge clk) disable iff (rst)
                   btb_wr_valid && btb_wr_ready && !table_sweep && btb_wr_entry[0] &&
                   shadow_known[btb_wr_set] |->
                   !duplicate(
      btb_wr_set, btb_wr_way, btb_wr_entry[20:0]
  ));

endmodule

bind dmi_bpu dmi_bpu_hist_checker #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_bpu_hist_checker (
    .clk            (clk),
    .rst            (rst),
    .ftq_rec_valid  (ftq_rec_valid),
    .ftq_rec_ptr    (ftq_rec_ptr),
    .ftq_rec_offset (ftq_rec_offset),
    .ftq_rec_kind   (ftq_rec_kind),
    .p2_valid_reg   (p2_valid_reg),
    .p2_ptr_reg     (p2_ptr_reg),
    .p2_hist_reg    (p2_hist_reg),
    .p2_slots       (p2_slots),
    .p2_fire        (p2_fire),
    .p3_fire        (p3_fire),
    .p2_count       (p2_count),
    .p1_fire        (p1_fire),
    .p1_count       (p1_count),
    .hist_p1_pointer(hist_p1_pointer),
    .btb_wr_valid   (u_tables.btb_wr_valid),
    .btb_wr_ready   (u_tables.btb_wr_ready),
    .btb_wr_set     (u_tables.btb_wr_set),
    .btb_wr_way     (u_tables.btb_wr_way),
    .btb_wr_entry   (u_tables.btb_wr_entry),
    .table_sweep    (table_sweep),
    .sweep_count_reg(sweep_count_reg)
);

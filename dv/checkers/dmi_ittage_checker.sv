// P3 override squash and bubble properties of the prediction pipeline.
module dmi_ittage_checker #(
    parameter FTQ_IDX_W = 6,
    parameter TABLES = 5,
    parameter INDEX_W = 9,
    parameter ENTRY_W = 64
) (
    input logic               clk,
    input logic               rst,
    input logic               ftq_alloc_ready,
    input logic [FTQ_IDX_W:0] ftq_alloc_ptr,
    input logic               ftq_rec_valid,
    input logic               bp_p1_valid,
    input logic [       63:0] bp_p1_start,
    input logic               bp_p2_valid,
    input logic               bp_p3_valid,
    input logic [FTQ_IDX_W:0] bp_p3_ptr,
    input logic               bp_p3_taken,
    input logic [        2:0] bp_p3_cfi,
    input logic [       63:0] bp_p3_target,
    input logic [       63:0] p3_target_reg,
    input logic               p2_live,
    input logic               rec_pending_reg,
    input logic [       17:0] ras_state,
    input logic               p2_valid_reg,
    input logic               p3_valid_reg,

    // TABLE WRITES
    input logic                      lookup_en,
    input logic [TABLES*INDEX_W-1:0] lookup_index,
    input logic                      table_sweep,
    input logic [        TABLES-1:0] itt_wr_fire,
    input logic [TABLES*INDEX_W-1:0] itt_wr_index,
    input logic [TABLES*ENTRY_W-1:0] itt_wr_entry
);

  localparam ROW_W = INDEX_W - 1;

  localparam [2:0] CFI_IJUMP = 3'd4;
  localparam [2:0] CFI_ICALL = 3'd5;

  // OVERRIDE CONDITION
  assert property (@(posedge clk) disable iff (rst)
                   bp_p3_valid |-> p3_valid_reg && bp_p3_taken &&
                   ((bp_p3_cfi == CFI_IJUMP) || (bp_p3_cfi == CFI_ICALL)) &&
                   (bp_p3_target[63:1] != p3_target_reg[63:1]));

  // SQUASH OF P1 AND P2
  assert property (@(posedge clk) disable iff (rst)
                   bp_p3_valid |-> !bp_p2_valid && !p2_live);
  assert property (@(posedge clk) disable iff (rst) bp_p3_valid |=> !p2_valid_reg && !p3_valid_reg);

  // The squashed P2 block leaves the return stack alone. Only the top-live
  // bit can change, when a commit moves the bottom pointer.
  assert property (@(posedge clk) disable iff (rst) bp_p3_valid && !rec_pending_reg |=> $stable(
      ras_state[17:7]
  ) && $stable(
      ras_state[5:0]
  ));

  // EXACTLY TWO BUBBLES
  // The overriding block was written two cycles earlier, and its new next
  // block is offered in the cycle after the override.
  assert property (@(posedge clk) disable iff (rst) bp_p3_valid |-> $past(
      bp_p1_valid && ftq_alloc_ready, 2
  ) && ($past(
      ftq_alloc_ptr, 2
  ) == bp_p3_ptr));
  assert property (@(posedge clk) disable iff (rst)
                   bp_p3_valid && !ftq_rec_valid |=>
                   bp_p1_valid && (bp_p1_start == $past(
      bp_p3_target
  )));

  // TABLE WRITE OBSERVATION
  // A reference model reads these to compare every ITTAGE write as it leaves its queue.
  logic [      TABLES-1:0] itt_obs_fire;
  logic [      TABLES-1:0] itt_obs_written;  // not lost to the init sweep
  logic [      TABLES-1:0] itt_obs_bank;
  logic [TABLES*ROW_W-1:0] itt_obs_row;
  logic [TABLES*ENTRY_W-1:0] itt_obs_entry;

  genvar table_obs;
  generate
    for (table_obs = 0; table_obs < TABLES; table_obs = table_obs + 1) begin : g_obs
      wire [INDEX_W-1:0] index = itt_wr_index[table_obs*INDEX_W+:INDEX_W];
      wire [ENTRY_W-1:0] entry = itt_wr_entry[table_obs*ENTRY_W+:ENTRY_W];
      wire [INDEX_W-1:0] read_index = lookup_index[table_obs*INDEX_W+:INDEX_W];

      assign itt_obs_fire[table_obs] = itt_wr_fire[table_obs];
      assign itt_obs_written[table_obs] = itt_wr_fire[table_obs] && !table_sweep;
      assign itt_obs_bank[table_obs] = index[0];
      assign itt_obs_row[table_obs*ROW_W+:ROW_W] = index[INDEX_W-1:1];
      assign itt_obs_entry[table_obs*ENTRY_W+:ENTRY_W] = entry;

      // Provider updates and allocations both write valid entries
      assert property (@(posedge clk) disable iff (rst) itt_wr_fire[table_obs] |-> entry[0]);
      assert property (@(posedge clk) disable iff (rst)
                       itt_wr_fire[table_obs] && lookup_en |-> read_index[0] != index[0]);
    end
  endgenerate

endmodule

bind dmi_bpu dmi_ittage_checker #(
    .FTQ_IDX_W(FTQ_IDX_W),
    .TABLES   (ITT_TABLES),
    .INDEX_W  (ITT_INDEX_W),
    .ENTRY_W  (ITT_ENTRY_W)
) u_ittage_checker (
    .clk            (clk),
    .rst            (rst),
    .ftq_alloc_ready(ftq_alloc_ready),
    .ftq_alloc_ptr  (ftq_alloc_ptr),
    .ftq_rec_valid  (ftq_rec_valid),
    .bp_p1_valid    (bp_p1_valid),
    .bp_p1_start    (bp_p1_start),
    .bp_p2_valid    (bp_p2_valid),
    .bp_p3_valid    (bp_p3_valid),
    .bp_p3_ptr      (bp_p3_ptr),
    .bp_p3_taken    (bp_p3_taken),
    .bp_p3_cfi      (bp_p3_cfi),
    .bp_p3_target   (bp_p3_target),
    .p3_target_reg  (u_p3.p3_target_reg),
    .p2_live        (p2_live),
    .rec_pending_reg(rec_pending_reg),
    .ras_state      (ras_state),
    .p2_valid_reg   (p2_valid_reg),
    .p3_valid_reg   (p3_valid_reg),
    .lookup_en      (lookup_en),
    .lookup_index   (u_p3.u_ittage.p1_index),
    .table_sweep    (table_sweep),
    .itt_wr_fire    (itt_wr_fire),
    .itt_wr_index   (itt_wr_index),
    .itt_wr_entry   (itt_wr_entry)
);

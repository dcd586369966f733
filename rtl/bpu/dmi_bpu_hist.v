// Global history buffer, pointer and folded histories with speculative update and repair.
module dmi_bpu_hist #(
    parameter STATE_W = 305
) (
    input wire clk,
    input wire rst,

    // NEXT STATE SELECT
    input wire hold,
    input wire restore,
    input wire correct,
    input wire advance,

    // RESTORE FROM A CHECKPOINT
    input wire [STATE_W-1:0] restore_state,
    input wire [        1:0] restore_count,
    input wire               restore_last,

    // P2 OR P3 CORRECTION
    input wire [STATE_W-1:0] correct_state,
    input wire [        1:0] correct_count,
    input wire               correct_last,

    // P1 BITS
    input wire [1:0] p1_count,
    input wire       p1_last,

    // P1 VIEW
    output wire [STATE_W-1:0] p1_state,
    output wire [        9:0] p1_pointer,
    output wire [      197:0] tage_folds,
    output wire [      129:0] ittage_folds
);

  localparam TABLES = 6;
  localparam ITTAGE_TABLES = 5;
  localparam PTR_W = 10;
  localparam LEAVE_LSB = PTR_W;
  localparam TAGE_LSB = LEAVE_LSB + 2 * TABLES;
  localparam TAGE_FOLDS_W = 33;
  localparam ITTAGE_LSB = TAGE_LSB + TABLES * TAGE_FOLDS_W;
  localparam ITTAGE_STATE_W = 17;
  localparam ITTAGE_BUS_W = 26;
  localparam INDEX_W = 10;
  localparam TAG_W = 12;
  localparam ALT_TAG_W = 11;
  localparam ITTAGE_INDEX_W = 9;
  localparam ITTAGE_ALT_TAG_W = 8;

  // HISTORY LENGTHS
  function [PTR_W-1:0] history_length;
    input integer table_index;  // 0 for table 1
    begin
      case (table_index)
        0: history_length = 8;
        1: history_length = 19;
        2: history_length = 46;
        3: history_length = 111;
        4: history_length = 266;
        default: history_length = 640;
      endcase
    end
  endfunction

  // POINTER
  reg [PTR_W-1:0] pointer_reg;
  wire [PTR_W-1:0] restore_pointer = restore_state[PTR_W-1:0];
  wire [PTR_W-1:0] correct_pointer = correct_state[PTR_W-1:0];
  wire [      PTR_W-1:0] view_pointer = restore ?
      restore_pointer + {{(PTR_W - 2) {1'b0}}, restore_count} : pointer_reg;

  always @(posedge clk) begin
    if (rst) begin
      pointer_reg <= {PTR_W{1'b0}};
    end else if (hold) begin
      pointer_reg <= pointer_reg;
    end else if (correct) begin
      pointer_reg <= correct_pointer + {{(PTR_W - 2) {1'b0}}, correct_count};
    end else if (advance) begin
      pointer_reg <= view_pointer + {{(PTR_W - 2) {1'b0}}, p1_count};
    end else begin
      pointer_reg <= view_pointer;
    end
  end

  // BUFFER WRITES
  // A block's bits are zero except the last, so each write is a count and
  // the last bit. The first write restores or corrects, the second adds the
  // P1 block right after it.
  localparam BITS = 1 << PTR_W;

  function [BITS-1:0] block_enable;
    input [PTR_W-1:0] pointer;
    input [1:0] count;
    reg [BITS-1:0] first;
    begin
      first = {{(BITS - 1) {1'b0}}, 1'b1} << pointer;
      block_enable = ((count != 2'd0) ? first : {BITS{1'b0}}) |
                     ((count == 2'd2) ? {first[BITS-2:0], first[BITS-1]} : {BITS{1'b0}});
    end
  endfunction

  function [BITS-1:0] block_value;
    input [PTR_W-1:0] pointer;
    input [1:0] count;
    input last;
    reg [BITS-1:0] first;
    begin
      first = {{(BITS - 1) {1'b0}}, 1'b1} << pointer;
      block_value = !last ? {BITS{1'b0}} :
                    (count == 2'd1) ? first : {first[BITS-2:0], first[BITS-1]};
    end
  endfunction

  // Every source is decoded on its own, and the fire terms only select per
  // bit at the end. The redirect fire (hold) arrives last, after the P2 and
  // P3 overrides (correct) and the P1 fire (advance) that follows them.
  reg  [BITS-1:0] buffer_reg;
  wire [BITS-1:0] correct_enable = block_enable(correct_pointer, correct_count);
  wire [BITS-1:0] correct_value = block_value(correct_pointer, correct_count, correct_last);
  wire [BITS-1:0] restore_enable = {BITS{restore}} & block_enable(restore_pointer, restore_count);
  wire [BITS-1:0] restore_value = block_value(restore_pointer, restore_count, restore_last);
  wire [BITS-1:0] p1_enable = block_enable(view_pointer, p1_count);
  wire [BITS-1:0] p1_value = block_value(view_pointer, p1_count, p1_last);

  // P1 write wins a shared bit
  wire [BITS-1:0] p1_write = {BITS{advance}} & p1_enable;
  wire [BITS-1:0] other_enable = restore_enable | p1_write;
  wire [BITS-1:0] other_value = (p1_write & p1_value) | (~p1_write & restore_value);

  wire [BITS-1:0] write_enable = {BITS{!hold}} & (correct ? correct_enable : other_enable);
  wire [BITS-1:0] write_value = correct ? correct_value : other_value;

  always @(posedge clk) begin
    if (rst) begin
      buffer_reg <= {BITS{1'b0}};
    end else begin
      buffer_reg <= (write_enable & write_value) | (~write_enable & buffer_reg);
    end
  end

  // LEAVING BITS
  wire [2*TABLES-1:0] p1_leave;

  genvar leave_table;
  generate
    for (leave_table = 0; leave_table < TABLES; leave_table = leave_table + 1) begin : g_leave
      localparam [PTR_W-1:0] LENGTH = history_length(leave_table);
      wire [PTR_W-1:0] first_position = view_pointer - LENGTH;
      wire [PTR_W-1:0] second_position = first_position + 1'b1;
      assign p1_leave[2*leave_table]   = buffer_reg[first_position];
      assign p1_leave[2*leave_table+1] = buffer_reg[second_position];
    end
  endgenerate

  // TAGE FOLDS
  wire [TABLES*TAGE_FOLDS_W-1:0] tage_view;

  genvar tage_table;
  generate
    for (tage_table = 0; tage_table < TABLES; tage_table = tage_table + 1) begin : g_tage
      localparam BASE = TAGE_LSB + tage_table * TAGE_FOLDS_W;
      localparam VIEW = tage_table * TAGE_FOLDS_W;

      dmi_bpu_fold #(
          .LENGTH(history_length(tage_table)),
          .WIDTH (INDEX_W)
      ) u_index (
          .clk          (clk),
          .rst          (rst),
          .hold         (hold),
          .restore      (restore),
          .correct      (correct),
          .advance      (advance),
          .restore_fold (restore_state[BASE+:INDEX_W]),
          .restore_count(restore_count),
          .restore_last (restore_last),
          .restore_leave(restore_state[LEAVE_LSB+2*tage_table+:2]),
          .correct_fold (correct_state[BASE+:INDEX_W]),
          .correct_count(correct_count),
          .correct_last (correct_last),
          .correct_leave(correct_state[LEAVE_LSB+2*tage_table+:2]),
          .p1_count     (p1_count),
          .p1_last      (p1_last),
          .p1_leave     (p1_leave[2*tage_table+:2]),
          .p1_fold      (tage_view[VIEW+:INDEX_W])
      );

      dmi_bpu_fold #(
          .LENGTH(history_length(tage_table)),
          .WIDTH (TAG_W)
      ) u_tag (
          .clk          (clk),
          .rst          (rst),
          .hold         (hold),
          .restore      (restore),
          .correct      (correct),
          .advance      (advance),
          .restore_fold (restore_state[BASE+INDEX_W+:TAG_W]),
          .restore_count(restore_count),
          .restore_last (restore_last),
          .restore_leave(restore_state[LEAVE_LSB+2*tage_table+:2]),
          .correct_fold (correct_state[BASE+INDEX_W+:TAG_W]),
          .correct_count(correct_count),
          .correct_last (correct_last),
          .correct_leave(correct_state[LEAVE_LSB+2*tage_table+:2]),
          .p1_count     (p1_count),
          .p1_last      (p1_last),
          .p1_leave     (p1_leave[2*tage_table+:2]),
          .p1_fold      (tage_view[VIEW+INDEX_W+:TAG_W])
      );

      dmi_bpu_fold #(
          .LENGTH(history_length(tage_table)),
          .WIDTH (ALT_TAG_W)
      ) u_alt_tag (
          .clk          (clk),
          .rst          (rst),
          .hold         (hold),
          .restore      (restore),
          .correct      (correct),
          .advance      (advance),
          .restore_fold (restore_state[BASE+INDEX_W+TAG_W+:ALT_TAG_W]),
          .restore_count(restore_count),
          .restore_last (restore_last),
          .restore_leave(restore_state[LEAVE_LSB+2*tage_table+:2]),
          .correct_fold (correct_state[BASE+INDEX_W+TAG_W+:ALT_TAG_W]),
          .correct_count(correct_count),
          .correct_last (correct_last),
          .correct_leave(correct_state[LEAVE_LSB+2*tage_table+:2]),
          .p1_count     (p1_count),
          .p1_last      (p1_last),
          .p1_leave     (p1_leave[2*tage_table+:2]),
          .p1_fold      (tage_view[VIEW+INDEX_W+TAG_W+:ALT_TAG_W])
      );
    end
  endgenerate

  // ITTAGE FOLDS
  // The index fold and the first tag fold have the same length and width,
  // so one register drives both.
  wire [ITTAGE_TABLES*ITTAGE_STATE_W-1:0] ittage_view;

  genvar ittage_table;
  generate
    for (
        ittage_table = 0; ittage_table < ITTAGE_TABLES; ittage_table = ittage_table + 1
    ) begin : g_ittage
      localparam BASE = ITTAGE_LSB + ittage_table * ITTAGE_STATE_W;
      localparam VIEW = ittage_table * ITTAGE_STATE_W;

      dmi_bpu_fold #(
          .LENGTH(history_length(ittage_table)),
          .WIDTH (ITTAGE_INDEX_W)
      ) u_index (
          .clk          (clk),
          .rst          (rst),
          .hold         (hold),
          .restore      (restore),
          .correct      (correct),
          .advance      (advance),
          .restore_fold (restore_state[BASE+:ITTAGE_INDEX_W]),
          .restore_count(restore_count),
          .restore_last (restore_last),
          .restore_leave(restore_state[LEAVE_LSB+2*ittage_table+:2]),
          .correct_fold (correct_state[BASE+:ITTAGE_INDEX_W]),
          .correct_count(correct_count),
          .correct_last (correct_last),
          .correct_leave(correct_state[LEAVE_LSB+2*ittage_table+:2]),
          .p1_count     (p1_count),
          .p1_last      (p1_last),
          .p1_leave     (p1_leave[2*ittage_table+:2]),
          .p1_fold      (ittage_view[VIEW+:ITTAGE_INDEX_W])
      );

      dmi_bpu_fold #(
          .LENGTH(history_length(ittage_table)),
          .WIDTH (ITTAGE_ALT_TAG_W)
      ) u_alt_tag (
          .clk          (clk),
          .rst          (rst),
          .hold         (hold),
          .restore      (restore),
          .correct      (correct),
          .advance      (advance),
          .restore_fold (restore_state[BASE+ITTAGE_INDEX_W+:ITTAGE_ALT_TAG_W]),
          .restore_count(restore_count),
          .restore_last (restore_last),
          .restore_leave(restore_state[LEAVE_LSB+2*ittage_table+:2]),
          .correct_fold (correct_state[BASE+ITTAGE_INDEX_W+:ITTAGE_ALT_TAG_W]),
          .correct_count(correct_count),
          .correct_last (correct_last),
          .correct_leave(correct_state[LEAVE_LSB+2*ittage_table+:2]),
          .p1_count     (p1_count),
          .p1_last      (p1_last),
          .p1_leave     (p1_leave[2*ittage_table+:2]),
          .p1_fold      (ittage_view[VIEW+ITTAGE_INDEX_W+:ITTAGE_ALT_TAG_W])
      );

      wire [ITTAGE_INDEX_W-1:0] index_fold = ittage_view[VIEW+:ITTAGE_INDEX_W];
      wire [ITTAGE_ALT_TAG_W-1:0] alt_tag_fold = ittage_view[VIEW+ITTAGE_INDEX_W+:ITTAGE_ALT_TAG_W];

      assign ittage_folds[ittage_table*ITTAGE_BUS_W+:ITTAGE_BUS_W] = {
        alt_tag_fold, index_fold, index_fold
      };
    end
  endgenerate

  // P1 VIEW
  assign p1_pointer = view_pointer;
  assign tage_folds = tage_view;
  assign p1_state   = {ittage_view, tage_view, p1_leave, view_pointer};

endmodule

// Folded global history of one length into one width.
module dmi_bpu_fold #(
    parameter LENGTH = 8,
    parameter WIDTH  = 10
) (
    input wire clk,
    input wire rst,

    // NEXT STATE SELECT
    input wire hold,
    input wire restore,
    input wire correct,
    input wire advance,

    // RESTORE FROM A CHECKPOINT
    input wire [WIDTH-1:0] restore_fold,
    input wire [      1:0] restore_count,
    input wire             restore_last,
    input wire [      1:0] restore_leave,

    // P2 OR P3 CORRECTION
    input wire [WIDTH-1:0] correct_fold,
    input wire [      1:0] correct_count,
    input wire             correct_last,
    input wire [      1:0] correct_leave,

    // P1 BITS
    input wire [1:0] p1_count,
    input wire       p1_last,
    input wire [1:0] p1_leave,

    output wire [WIDTH-1:0] p1_fold
);

  localparam LEAVE_BIT = LENGTH % WIDTH;

  // ONE BIT
  function [WIDTH-1:0] step;
    input [WIDTH-1:0] fold;
    input new_bit;
    input leave_bit;
    reg [WIDTH-1:0] rotated;
    begin
      rotated = {fold[WIDTH-2:0], fold[WIDTH-1]};
      rotated[0] = rotated[0] ^ new_bit;
      rotated[LEAVE_BIT] = rotated[LEAVE_BIT] ^ leave_bit;
      step = rotated;
    end
  endfunction

  // A BLOCK OF ZERO TO TWO BITS
  // Every bit but the last is zero.
  function [WIDTH-1:0] advance_block;
    input [WIDTH-1:0] fold;
    input [1:0] count;
    input last;
    input [1:0] leave;
    begin
      case (count)
        2'd1: advance_block = step(fold, last, leave[0]);
        2'd2: advance_block = step(step(fold, 1'b0, leave[0]), last, leave[1]);
        default: advance_block = fold;
      endcase
    end
  endfunction

  // REGISTER
  reg [WIDTH-1:0] fold_reg;
  wire [WIDTH-1:0] restored = advance_block(
      restore_fold, restore_count, restore_last, restore_leave
  );
  wire [WIDTH-1:0] corrected = advance_block(
      correct_fold, correct_count, correct_last, correct_leave
  );

  assign p1_fold = restore ? restored : fold_reg;

  wire [WIDTH-1:0] advanced = advance_block(p1_fold, p1_count, p1_last, p1_leave);

  always @(posedge clk) begin
    if (rst) begin
      fold_reg <= {WIDTH{1'b0}};
    end else if (hold) begin
      fold_reg <= fold_reg;
    end else if (correct) begin
      fold_reg <= corrected;
    end else if (advance) begin
      fold_reg <= advanced;
    end else begin
      fold_reg <= p1_fold;
    end
  end

endmodule

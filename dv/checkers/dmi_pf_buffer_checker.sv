`include "dmi_defs.vh"

module dmi_pf_buffer_checker #(
    parameter LINES = 16,
    parameter ENTRY_W = 4,
    parameter LINE_W = 50,
    parameter COUNT_W = 5
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 fencei,
    input logic [    LINES-1:0] valid_reg,
    input logic [    LINES-1:0] used_reg,
    input logic [    LINES-1:0] pend_reg,
    input logic [   LINE_W-1:0] line_reg    [0:LINES-1],
    input logic [    LINES-1:0] held,
    input logic                 room,
    input logic [  ENTRY_W-1:0] victim,
    input logic                 alloc_valid,
    input logic [          1:0] use_valid,
    input logic [2*ENTRY_W-1:0] use_entry,
    input logic                 wr_en,
    input logic                 wr_first,
    input logic [  ENTRY_W-1:0] wr_entry,
    input logic                 move_clear,
    input logic [  ENTRY_W-1:0] move_entry,
    input logic [ 2*LINE_W-1:0] lk_line,
    input logic [ LINE_W-7:0]   lk_next_ppn,
    input logic                 lk_cross_page,
    input logic [          1:0] lk_hit,
    input logic [  2*LINES-1:0] lk_entry,
    input logic [COUNT_W-1:0]   unused_count
);

  // OWNERSHIP
  function automatic bit duplicate_line();
    for (int i = 0; i < LINES; i++)
    for (int j = i + 1; j < LINES; j++)
    if (valid_reg[i] && valid_reg[j] && line_reg[i] == line_reg[j]) return 1'b1;
    return 1'b0;
  endfunction

  assert property (@(posedge clk) disable iff (rst) !duplicate_line())
  else $error("one line valid in two buffer lines");

  assert property (@(posedge clk) disable iff (rst)
                   $onehot0(lk_entry[0+:LINES]) && $onehot0(lk_entry[LINES+:LINES]))
  else $error("buffer lookup hit two lines");

  // The second line's compare takes its index from the first line
  assert property (@(posedge clk) disable iff (rst)
                   lk_line[LINE_W+:6] == 6'(lk_line[0+:6] + 1'b1))
  else $error("second lookup line does not follow the first");

  assert property (@(posedge clk) disable iff (rst)
                   lk_line[LINE_W+6+:LINE_W-6] ==
                   (lk_cross_page ? lk_next_ppn : lk_line[6+:LINE_W-6]))
  else $error("second lookup line is not on the page the buffer compares");

  // VICTIMS AND WRITES
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> room && !held[victim])
  else $error("prefetch refill given a held buffer line");

  assert property (@(posedge clk) disable iff (rst) wr_en |-> held[wr_entry])
  else $error("refill wrote a buffer line that no MSHR holds");

  assert property (@(posedge clk) disable iff (rst) move_clear |-> held[move_entry])
  else $error("move cleared a buffer line it does not hold");

  // PENDING MOVES
  // A used line leaves the buffer only by its move's release or fence.i, so
  // no refill beat writes it and no prefetch takes it as a victim.
  wire [LINES-1:0] use_now = ({{(LINES - 1) {1'b0}}, use_valid[0]} << use_entry[0+:ENTRY_W]) |
      ({{(LINES - 1) {1'b0}}, use_valid[1]} << use_entry[ENTRY_W+:ENTRY_W]);

  assert property (@(posedge clk) disable iff (rst) wr_en |-> !pend_reg[wr_entry] && !use_now[wr_entry])
  else $error("refill beat overwrote a used buffer line before its move");

  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> !pend_reg[victim])
  else $error("prefetch refill given a used buffer line before its move");

  assert property (@(posedge clk) disable iff (rst) (pend_reg & ~valid_reg) == '0)
  else $error("pending move of an invalid buffer line");

  // USES
  for (genvar k = 0; k < 2; k++) begin : g_use
    assert property (@(posedge clk) disable iff (rst)
                     use_valid[k] |-> lk_hit[k] && valid_reg[use_entry[k*ENTRY_W+:ENTRY_W]])
    else $error("use of an invalid buffer line");
  end

  // FENCE.I
  // The buffer is empty after the fence's cycle and stays empty in the
  // cycle after it, in which a refill counts as stale
  assert property (@(posedge clk) disable iff (rst) fencei |=> valid_reg == '0 ##1 valid_reg == '0)
  else $error("buffer line valid after fence.i");

  assert property (@(posedge clk) disable iff (rst) unused_count <= LINES)
  else $error("more unused lines counted than the buffer holds");

endmodule

bind dmi_pf_buffer dmi_pf_buffer_checker #(
    .LINES  (LINES),
    .ENTRY_W(ENTRY_W),
    .LINE_W (LINE_W),
    .COUNT_W(COUNT_W)
) u_pf_buffer_checker (.*);

// Assertions on the prefetched marks and their count.
`include "dmi_defs.vh"

module dmi_ic_mark_checker #(
    parameter COUNT_W = 11
) (
    input logic clk,
    input logic rst,
    input logic fencei,

    input logic [             1:0] use_valid,
    input logic [2*`DMI_SET_W-1:0] use_set,
    input logic [2*`DMI_WAY_W-1:0] use_way,
    input logic                    evict_en,
    input logic [  `DMI_SET_W-1:0] evict_set,
    input logic [  `DMI_WAY_W-1:0] evict_way,
    input logic                    evict_marked,

    input logic [(1<<`DMI_SET_W)*`DMI_WAYS-1:0] mark_reg,
    input logic [(1<<`DMI_SET_W)*`DMI_WAYS-1:0] mark_next,
    input logic [                      1:0] pend_use_valid_reg,
    input logic [  2*(`DMI_SET_W+`DMI_WAY_W)-1:0] pend_use_bit_reg,
    input logic                             pend_evict_valid_reg,
    input logic [    `DMI_SET_W+`DMI_WAY_W-1:0] pend_evict_bit_reg,
    input logic                             pend_mark_valid_reg,
    input logic [    `DMI_SET_W+`DMI_WAY_W-1:0] pend_mark_bit_reg,
    input logic [               COUNT_W-1:0] marked_count
);

  localparam int BIT_W = `DMI_SET_W + `DMI_WAY_W;

  // LINE MARK WITH THE PENDING WRITES
  wire [BIT_W-1:0] evict_bit = {evict_set, evict_way};
  wire [BIT_W-1:0] use_lo = {use_set[0+:`DMI_SET_W], use_way[0+:`DMI_WAY_W]};
  wire [BIT_W-1:0] use_hi = {use_set[`DMI_SET_W+:`DMI_SET_W], use_way[`DMI_WAY_W+:`DMI_WAY_W]};
  logic line_marked;

  always_comb begin
    line_marked = mark_reg[evict_bit];
    if ((pend_use_valid_reg[0] && pend_use_bit_reg[0+:BIT_W] == evict_bit) ||
        (pend_use_valid_reg[1] && pend_use_bit_reg[BIT_W+:BIT_W] == evict_bit) ||
        (pend_evict_valid_reg && pend_evict_bit_reg == evict_bit)) begin
      line_marked = 1'b0;
    end
    if (pend_mark_valid_reg && pend_mark_bit_reg == evict_bit) begin
      line_marked = 1'b1;
    end
  end

  wire used_now = (use_valid[0] && use_lo == evict_bit) || (use_valid[1] && use_hi == evict_bit);

  // The MSHR keeps the victim's mark from allocation, so at the eviction it
  // must equal the line's own mark, less a use in the same cycle
  a_kept_mark :
  assert property (@(posedge clk) disable iff (rst || fencei)
                   evict_en |-> evict_marked == (line_marked && !used_now))
  else $error("kept victim mark differs from the line's mark at the eviction");

  // The count behind PF_UNUSED at fence.i is the number of marked lines
  a_mark_count :
  assert property (@(posedge clk) disable iff (rst || fencei)
                   marked_count == COUNT_W'($countones(mark_next)))
  else $error("prefetched mark count differs from the marked lines");

endmodule

bind dmi_ic_mark dmi_ic_mark_checker #(.COUNT_W(COUNT_W)) u_ic_mark_checker (.*);

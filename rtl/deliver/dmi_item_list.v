// Lists the slots of a block in order, with the offset each one ends at.
`include "dmi_defs.vh"

module dmi_item_list (
    input  wire [                16:0] items,
    input  wire [                16:0] fault_slot,
    input  wire [17*`DMI_HW_IDX_W-1:0] slot_end,
    input  wire [   `DMI_HW_IDX_W-1:0] fault_offset,
    output reg  [            16*5-1:0] item_slot,
    output reg  [16*`DMI_HW_IDX_W-1:0] item_end,
    output wire [                 4:0] item_count
);

  localparam SLOTS = 17;
  localparam ITEMS = 16;
  localparam HW_W = `DMI_HW_IDX_W;

  // PREFIX COUNT
  // Every rank is its own population count, to avoid a ripple through 17 adders.
  reg [4:0] rank[0:SLOTS];
  integer rank_slot;
  integer below;
  integer s;
  integer i;

  always @* begin
    for (rank_slot = 0; rank_slot <= SLOTS; rank_slot = rank_slot + 1) begin
      rank[rank_slot] = 5'd0;
      for (below = 0; below < rank_slot; below = below + 1) begin
        rank[rank_slot] = rank[rank_slot] + {4'd0, items[below]};
      end
    end
  end

  assign item_count = rank[SLOTS];

  // ONE-HOT SELECT
  // The straddler and parcel 0 are never both items, so a block lists at most 16.
  always @* begin
    item_slot = {ITEMS * 5{1'b0}};
    item_end  = {ITEMS * HW_W{1'b0}};
    for (i = 0; i < ITEMS; i = i + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (items[s] && (rank[s] == i[4:0])) begin
          item_slot[5*i+:5] = item_slot[5*i+:5] | s[4:0];
          item_end[HW_W*i+:HW_W] = item_end[HW_W*i+:HW_W] |
              (fault_slot[s] ? fault_offset : slot_end[HW_W*s+:HW_W]);
        end
      end
    end
  end

endmodule

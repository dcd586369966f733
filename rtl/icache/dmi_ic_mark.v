// Prefetched mark of every L1I line, beside the valid bits.
`include "dmi_defs.vh"

module dmi_ic_mark #(
    parameter COUNT_W = 11
) (
    input wire clk,
    input wire rst,
    input wire fencei,

    // F2 READ
    input  wire [`DMI_SET_W-1:0] rd_set_a,
    input  wire [`DMI_SET_W-1:0] rd_set_b,
    output wire [ `DMI_WAYS-1:0] rd_mark_a,
    output wire [ `DMI_WAYS-1:0] rd_mark_b,

    // FIRST DEMAND USE
    input wire [             1:0] use_valid,
    input wire [2*`DMI_SET_W-1:0] use_set,
    input wire [2*`DMI_WAY_W-1:0] use_way,

    // REFILL
    input  wire                  evict_en,
    input  wire [`DMI_SET_W-1:0] evict_set,
    input  wire [`DMI_WAY_W-1:0] evict_way,
    output wire                  evict_marked,
    input  wire                  mark_en,
    input  wire [`DMI_SET_W-1:0] mark_set,
    input  wire [`DMI_WAY_W-1:0] mark_way,

    output wire [COUNT_W-1:0] marked_count
);

  localparam SETS = 1 << `DMI_SET_W;
  localparam BITS = SETS * `DMI_WAYS;
  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;

  reg [   BITS-1:0] mark_reg;
  reg [   BITS-1:0] mark_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  wire [SET_W+WAY_W-1:0] use_lo = {use_set[0+:SET_W], use_way[0+:WAY_W]};
  wire [SET_W+WAY_W-1:0] use_hi = {use_set[SET_W+:SET_W], use_way[WAY_W+:WAY_W]};
  wire [SET_W+WAY_W-1:0] evict_bit = {evict_set, evict_way};
  wire clear_lo = use_valid[0] && mark_reg[use_lo];
  wire clear_hi = use_valid[1] && mark_reg[use_hi];
  wire clear_evict = evict_en && mark_reg[evict_bit];

  assign rd_mark_a = mark_reg[rd_set_a*`DMI_WAYS+:`DMI_WAYS];
  assign rd_mark_b = mark_reg[rd_set_b*`DMI_WAYS+:`DMI_WAYS];
  assign evict_marked = clear_evict;

  // fence.i wins over every other update
  always @(*) begin
    mark_next = mark_reg;
    if (use_valid[0]) begin
      mark_next[use_lo] = 1'b0;
    end
    if (use_valid[1]) begin
      mark_next[use_hi] = 1'b0;
    end
    if (evict_en) begin
      mark_next[evict_bit] = 1'b0;
    end
    if (mark_en) begin
      mark_next[{mark_set, mark_way}] = 1'b1;
    end
    if (fencei) begin
      mark_next = {BITS{1'b0}};
    end

    count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, mark_en} -
        {{(COUNT_W - 1) {1'b0}}, clear_lo} - {{(COUNT_W - 1) {1'b0}}, clear_hi} -
        {{(COUNT_W - 1) {1'b0}}, clear_evict};
    if (fencei) begin
      count_next = {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mark_reg  <= {BITS{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      mark_reg  <= mark_next;
      count_reg <= count_next;
    end
  end

  assign marked_count = count_reg;

endmodule

// Prefetched mark of every L1I line, beside the valid bits.
`include "dmi_defs.vh"

module dmi_ic_mark #(
    parameter COUNT_W = 11
) (
    input wire clk,
    input wire rst,
    input wire fencei,

    // F2 AND PREFETCH ALLOCATION READS
    input  wire [`DMI_SET_W-1:0] rd_set_a,
    input  wire [`DMI_SET_W-1:0] rd_set_b,
    input  wire [`DMI_SET_W-1:0] rd_set_c,
    output wire [ `DMI_WAYS-1:0] rd_mark_a,
    output wire [ `DMI_WAYS-1:0] rd_mark_b,
    output wire [ `DMI_WAYS-1:0] rd_mark_c,

    // FIRST DEMAND USE
    input wire [             1:0] use_valid,
    input wire [2*`DMI_SET_W-1:0] use_set,
    input wire [2*`DMI_WAY_W-1:0] use_way,

    // REFILL
    input wire                  evict_en,
    input wire [`DMI_SET_W-1:0] evict_set,
    input wire [`DMI_WAY_W-1:0] evict_way,
    input wire                  evict_marked,  // mark kept by the MSHR since allocation
    input wire                  mark_en,
    input wire [`DMI_SET_W-1:0] mark_set,
    input wire [`DMI_WAY_W-1:0] mark_way,

    output wire [COUNT_W-1:0] marked_count
);

  localparam SETS = 1 << `DMI_SET_W;
  localparam BITS = SETS * `DMI_WAYS;
  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;

  localparam BIT_W = SET_W + WAY_W;
  localparam READS = 3 * `DMI_WAYS + 2;

  reg     [       BITS-1:0] mark_reg;
  reg     [       BITS-1:0] mark_next;
  reg     [    COUNT_W-1:0] count_reg;
  reg     [    COUNT_W-1:0] count_next;

  // PENDING WRITES
  // The use clears, the eviction clear and the mark are registered and
  // written into the array in the next cycle, so their late enables do not
  // fan out to every bit. Every read applies them first, in the order of the
  // array write, and fence.i drops them.
  reg     [            1:0] pend_use_valid_reg;
  reg     [    2*BIT_W-1:0] pend_use_bit_reg;
  reg                       pend_evict_valid_reg;
  reg     [      BIT_W-1:0] pend_evict_bit_reg;
  reg                       pend_mark_valid_reg;
  reg     [      BIT_W-1:0] pend_mark_bit_reg;

  wire    [      BIT_W-1:0] use_lo = {use_set[0+:SET_W], use_way[0+:WAY_W]};
  wire    [      BIT_W-1:0] use_hi = {use_set[SET_W+:SET_W], use_way[WAY_W+:WAY_W]};
  wire    [      BIT_W-1:0] evict_bit = {evict_set, evict_way};
  wire    [      BIT_W-1:0] mark_bit = {mark_set, mark_way};

  // READS WITH THE PENDING WRITES
  // Reads 0 to 11 are the ways of the two F2 sets and of the prefetch set, then the two used lines
  reg     [READS*BIT_W-1:0] read_bit;
  reg     [      READS-1:0] read_mark;
  integer                   r;
  integer                   w;

  always @(*) begin
    for (w = 0; w < `DMI_WAYS; w = w + 1) begin
      read_bit[w*BIT_W+:BIT_W] = {rd_set_a, w[WAY_W-1:0]};
      read_bit[(`DMI_WAYS+w)*BIT_W+:BIT_W] = {rd_set_b, w[WAY_W-1:0]};
      read_bit[(2*`DMI_WAYS+w)*BIT_W+:BIT_W] = {rd_set_c, w[WAY_W-1:0]};
    end
    read_bit[(3*`DMI_WAYS)*BIT_W+:BIT_W]   = use_lo;
    read_bit[(3*`DMI_WAYS+1)*BIT_W+:BIT_W] = use_hi;
    for (r = 0; r < READS; r = r + 1) begin
      read_mark[r] = mark_reg[read_bit[r*BIT_W+:BIT_W]];
      if ((pend_use_valid_reg[0] && (pend_use_bit_reg[0+:BIT_W] == read_bit[r*BIT_W+:BIT_W])) ||
          (pend_use_valid_reg[1] && (pend_use_bit_reg[BIT_W+:BIT_W] == read_bit[r*BIT_W+:BIT_W])) ||
          (pend_evict_valid_reg && (pend_evict_bit_reg == read_bit[r*BIT_W+:BIT_W]))) begin
        read_mark[r] = 1'b0;
      end
      if (pend_mark_valid_reg && (pend_mark_bit_reg == read_bit[r*BIT_W+:BIT_W])) begin
        read_mark[r] = 1'b1;
      end
    end
  end

  wire clear_lo = use_valid[0] && read_mark[3*`DMI_WAYS];
  wire clear_hi = use_valid[1] && read_mark[3*`DMI_WAYS+1];
  // The MSHR's mark is already clear for a line used in the cycle of its eviction
  wire clear_evict = evict_en && evict_marked;

  assign rd_mark_a = read_mark[0+:`DMI_WAYS];
  assign rd_mark_b = read_mark[`DMI_WAYS+:`DMI_WAYS];
  assign rd_mark_c = read_mark[2*`DMI_WAYS+:`DMI_WAYS];

  // MARK COUNT
  // The count takes the clears and the mark of the previous cycle, because the
  // eviction clear comes behind the refill write decision.
  reg [2:0] pend_clear_reg;

  wire [COUNT_W-1:0] settled_count = count_reg + {{(COUNT_W - 1) {1'b0}}, pend_mark_valid_reg} -
      {{(COUNT_W - 1) {1'b0}}, pend_clear_reg[0]} - {{(COUNT_W - 1) {1'b0}}, pend_clear_reg[1]} -
      {{(COUNT_W - 1) {1'b0}}, pend_clear_reg[2]};

  // ARRAY WRITE
  // fence.i wins over every other update
  always @(*) begin
    mark_next = mark_reg;
    if (pend_use_valid_reg[0]) begin
      mark_next[pend_use_bit_reg[0+:BIT_W]] = 1'b0;
    end
    if (pend_use_valid_reg[1]) begin
      mark_next[pend_use_bit_reg[BIT_W+:BIT_W]] = 1'b0;
    end
    if (pend_evict_valid_reg) begin
      mark_next[pend_evict_bit_reg] = 1'b0;
    end
    if (pend_mark_valid_reg) begin
      mark_next[pend_mark_bit_reg] = 1'b1;
    end
    if (fencei) begin
      mark_next = {BITS{1'b0}};
    end

    count_next = settled_count;
    if (fencei) begin
      count_next = {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mark_reg <= {BITS{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      pend_use_valid_reg <= 2'b00;
      pend_evict_valid_reg <= 1'b0;
      pend_mark_valid_reg <= 1'b0;
      pend_clear_reg <= 3'b000;
    end else begin
      mark_reg <= mark_next;
      count_reg <= count_next;
      pend_use_valid_reg <= use_valid & {2{!fencei}};
      pend_evict_valid_reg <= evict_en && !fencei;
      pend_mark_valid_reg <= mark_en && !fencei;
      pend_clear_reg <= {clear_evict, clear_hi, clear_lo} & {3{!fencei}};
    end
  end

  // The line addresses are read only while their valid bits are set
  always @(posedge clk) begin
    pend_use_bit_reg   <= {use_hi, use_lo};
    pend_evict_bit_reg <= evict_bit;
    pend_mark_bit_reg  <= mark_bit;
  end

  assign marked_count = settled_count;

endmodule

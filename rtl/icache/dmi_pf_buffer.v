// Fully associative prefetch buffer of variant B with its tree PLRU.
`include "dmi_defs.vh"

module dmi_pf_buffer #(
    parameter LINES   = 16,
    parameter ENTRY_W = 4,
    parameter LINE_W  = 50,
    parameter COUNT_W = 5,
    parameter INDEX_W = 6   // line index within a page
) (
    input wire clk,
    input wire rst,
    input wire fencei,

    // F2 LOOKUP OF BOTH LINES
    input  wire [          2*LINE_W-1:0] lk_line,
    input  wire [  LINE_W-INDEX_W-1:0] lk_next_ppn,  // page of a second line on the next page
    input  wire                          lk_cross_page,
    output wire [           2*LINES-1:0] lk_entry,  // one-hot per line
    output wire [                   1:0] lk_hit,
    output wire [4*`DMI_HALF_LINE_W-1:0] lk_data,

    // USES
    input  wire [             1:0] use_valid,
    input  wire [   2*ENTRY_W-1:0] use_entry,
    input  wire [2*`DMI_SET_W-1:0] use_set,
    output wire [             1:0] use_first,

    // PENDING MOVES
    output wire                  pend_valid,
    output wire [   ENTRY_W-1:0] pend_entry,
    output wire [`DMI_SET_W-1:0] pend_set,
    output wire [    LINE_W-1:0] pend_line,

    // PROBE BY PREFETCH ALLOCATION
    input  wire [LINE_W-1:0] probe_line,
    output wire              probe_hit,

    // REFILL WRITE
    input wire                        wr_en,
    input wire                        wr_first,
    input wire                        wr_data_en,
    input wire                        wr_set_valid,
    input wire                        wr_used,
    input wire [         ENTRY_W-1:0] wr_entry,
    input wire                        wr_half,
    input wire [          LINE_W-1:0] wr_line,
    input wire [`DMI_HALF_LINE_W-1:0] wr_data,

    // MOVE READ AND CLEAR
    input  wire [         ENTRY_W-1:0] move_entry,
    input  wire                        move_half,
    output wire [`DMI_HALF_LINE_W-1:0] move_data,
    input  wire                        move_clear,

    // VICTIM
    input  wire [  LINES-1:0] held,
    output wire               room,
    output wire [ENTRY_W-1:0] victim,
    input  wire               alloc_valid,

    // EVENTS
    output wire [COUNT_W-1:0] unused_count
);

  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam TREE_W = LINES - 1;
  localparam SET_W = `DMI_SET_W;

  reg [LINES-1:0] valid_reg;
  reg [LINES-1:0] valid_next;
  reg [LINES-1:0] used_reg;
  reg [LINES-1:0] used_next;
  reg [LINES-1:0] pend_reg;  // used and not yet moved
  reg [LINES-1:0] pend_next;
  reg [SET_W-1:0] pend_set_reg[0:LINES-1];  // L1I set of the latest use
  reg pick_valid_reg;
  reg [ENTRY_W-1:0] pick_entry_reg;
  reg [TREE_W-1:0] tree_reg;
  reg [TREE_W-1:0] tree_next;
  reg [LINE_W-1:0] line_reg[0:LINES-1];
  reg [HALF_W-1:0] data_reg[0:2*LINES-1];  // row is entry and half
  integer e;
  integer level;

  // LOOKUP
  reg [LINES-1:0] match_lo;
  reg [LINES-1:0] match_hi;
  reg [LINES-1:0] match_probe;
  reg [2*HALF_W-1:0] data_lo;
  reg [2*HALF_W-1:0] data_hi;

  // The second line is the first line's successor, so each line compares
  // its own index less one with the first line's index, and its page with
  // both pages of the block. F2's increment and page select then stay off
  // the hit compare.
  wire [INDEX_W-1:0] lk_index = lk_line[0+:INDEX_W];
  wire [LINE_W-INDEX_W-1:0] lk_ppn = lk_line[INDEX_W+:LINE_W-INDEX_W];
  wire unused_hi_line = |lk_line[LINE_W+:LINE_W];
  reg same_page;
  reg next_page;

  always @(*) begin
    data_lo = {2 * HALF_W{1'b0}};
    data_hi = {2 * HALF_W{1'b0}};
    for (e = 0; e < LINES; e = e + 1) begin
      same_page = line_reg[e][LINE_W-1:INDEX_W] == lk_ppn;
      next_page = line_reg[e][LINE_W-1:INDEX_W] == lk_next_ppn;
      match_lo[e] = valid_reg[e] && same_page && (line_reg[e][INDEX_W-1:0] == lk_index);
      match_hi[e] = valid_reg[e] && (lk_cross_page ? next_page : same_page) &&
          (line_reg[e][INDEX_W-1:0] - 1'b1 == lk_index);
      match_probe[e] = valid_reg[e] && (line_reg[e] == probe_line);
      data_lo = data_lo | ({2 * HALF_W{match_lo[e]}} & {data_reg[2*e+1], data_reg[2*e]});
      data_hi = data_hi | ({2 * HALF_W{match_hi[e]}} & {data_reg[2*e+1], data_reg[2*e]});
    end
  end

  assign lk_entry = {match_hi, match_lo};
  assign lk_hit = {|match_hi, |match_lo};
  assign lk_data = {data_hi, data_lo};
  assign probe_hit = |match_probe;
  assign move_data = data_reg[{move_entry, move_half}];
  assign use_first = use_valid & {
    !used_reg[use_entry[ENTRY_W+:ENTRY_W]], !used_reg[use_entry[0+:ENTRY_W]]
  };

  // VICTIM
  // An invalid line is taken first so that unused prefetches are not evicted
  // while the buffer has room. A used line waits for its move and is never
  // a victim.
  reg [2*LINES-1:0] avail;  // node n of the heap, leaves from LINES
  reg [ENTRY_W-1:0] first_invalid;
  reg any_invalid;
  reg [ENTRY_W:0] node;
  reg go_right;

  always @(*) begin
    avail = {2 * LINES{1'b0}};
    for (e = 0; e < LINES; e = e + 1) begin
      avail[LINES+e] = !held[e] && !pend_reg[e];
    end
    for (e = LINES - 1; e >= 1; e = e - 1) begin
      avail[e] = avail[2*e] || avail[2*e+1];
    end

    first_invalid = {ENTRY_W{1'b0}};
    any_invalid   = 1'b0;
    for (e = LINES - 1; e >= 0; e = e - 1) begin
      if (!valid_reg[e] && !held[e]) begin
        first_invalid = e[ENTRY_W-1:0];
        any_invalid   = 1'b1;
      end
    end

    node = {{ENTRY_W{1'b0}}, 1'b1};
    for (level = 0; level < ENTRY_W; level = level + 1) begin
      go_right = tree_reg[node-1] ? avail[2*node+1] : !avail[2*node];
      node = {node[ENTRY_W-1:0], go_right};
    end
  end

  assign room   = avail[1];
  assign victim = any_invalid ? first_invalid : node[ENTRY_W-1:0];

  // PLRU TOUCHES
  // Bit n-1 of the tree belongs to heap node n, and a set bit sends the
  // victim to the upper half below it.
  function [TREE_W-1:0] touch;
    input [TREE_W-1:0] tree;
    input [ENTRY_W-1:0] entry;
    reg [ENTRY_W:0] leaf;
    integer step;
    begin
      touch = tree;
      leaf  = {1'b1, entry};
      for (step = 0; step < ENTRY_W; step = step + 1) begin
        touch[(leaf>>(step+1))-1] = !leaf[step];
      end
    end
  endfunction

  always @(*) begin
    tree_next = tree_reg;
    if (use_valid[0]) begin
      tree_next = touch(tree_next, use_entry[0+:ENTRY_W]);
    end
    if (use_valid[1]) begin
      tree_next = touch(tree_next, use_entry[ENTRY_W+:ENTRY_W]);
    end
    if (alloc_valid) begin
      tree_next = touch(tree_next, victim);
    end
  end

  // VALID AND USED BITS
  reg [COUNT_W-1:0] unused_sum;

  always @(*) begin
    valid_next = valid_reg;
    used_next  = used_reg;
    unused_sum = {COUNT_W{1'b0}};
    for (e = 0; e < 2; e = e + 1) begin
      if (use_valid[e]) begin
        used_next[use_entry[e*ENTRY_W+:ENTRY_W]] = 1'b1;
      end
    end
    if (move_clear) begin
      valid_next[move_entry] = 1'b0;
    end
    if (wr_en && wr_first) begin
      valid_next[wr_entry] = 1'b0;
      used_next[wr_entry]  = 1'b0;
      if (valid_reg[wr_entry] && !used_reg[wr_entry] && !used_now(wr_entry)) begin
        unused_sum = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
    if (wr_en && wr_set_valid) begin
      valid_next[wr_entry] = 1'b1;
      used_next[wr_entry]  = wr_used;
    end
    if (fencei) begin
      valid_next = {LINES{1'b0}};
      unused_sum = {COUNT_W{1'b0}};
      for (e = 0; e < LINES; e = e + 1) begin
        if (valid_reg[e] && !used_reg[e]) begin
          unused_sum = unused_sum + 1'b1;
        end
      end
    end
  end

  assign unused_count = unused_sum;

  // PENDING MOVES
  // Every use marks its line until the line leaves the buffer, which only a
  // move's release or fence.i does while it is marked.
  always @(*) begin
    pend_next = pend_reg;
    for (e = 0; e < 2; e = e + 1) begin
      if (use_valid[e]) begin
        pend_next[use_entry[e*ENTRY_W+:ENTRY_W]] = 1'b1;
      end
    end
    pend_next = pend_next & valid_next;
  end

  // The lowest marked line is picked one cycle ahead, so that the move
  // start sees its set from a register.
  reg               pick_any;
  reg [ENTRY_W-1:0] pick_lowest;

  always @(*) begin
    pick_any    = 1'b0;
    pick_lowest = {ENTRY_W{1'b0}};
    for (e = LINES - 1; e >= 0; e = e - 1) begin
      if (pend_reg[e]) begin
        pick_any    = 1'b1;
        pick_lowest = e[ENTRY_W-1:0];
      end
    end
  end

  assign pend_valid = pick_valid_reg && pend_reg[pick_entry_reg];
  assign pend_entry = pick_entry_reg;
  assign pend_set   = pend_set_reg[pick_entry_reg];
  assign pend_line  = line_reg[pick_entry_reg];

  // A line that the packet of the cycle uses while its first beat retags it
  // counts as used only
  function used_now;
    input [ENTRY_W-1:0] entry;
    begin
      used_now = (use_valid[0] && (use_entry[0+:ENTRY_W] == entry)) ||
          (use_valid[1] && (use_entry[ENTRY_W+:ENTRY_W] == entry));
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      valid_reg      <= {LINES{1'b0}};
      used_reg       <= {LINES{1'b0}};
      pend_reg       <= {LINES{1'b0}};
      pick_valid_reg <= 1'b0;
      pick_entry_reg <= {ENTRY_W{1'b0}};
      tree_reg       <= {TREE_W{1'b0}};
    end else begin
      valid_reg      <= valid_next;
      used_reg       <= used_next;
      pend_reg       <= pend_next;
      pick_valid_reg <= pick_any;
      pick_entry_reg <= pick_lowest;
      tree_reg       <= tree_next;
    end
  end

  // ADDRESSES, SETS AND DATA
  // Each is read only while the line is valid, held or marked, so they need
  // no reset
  always @(posedge clk) begin
    for (e = 0; e < 2; e = e + 1) begin
      if (use_valid[e]) begin
        pend_set_reg[use_entry[e*ENTRY_W+:ENTRY_W]] <= use_set[e*SET_W+:SET_W];
      end
    end
    if (wr_en && wr_first) begin
      line_reg[wr_entry] <= wr_line;
    end
    if (wr_en && wr_data_en) begin
      data_reg[{wr_entry, wr_half}] <= wr_data;
    end
  end

endmodule

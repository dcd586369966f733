// Prefetched marks of the L1I lines and the prefetch event pulses.
`include "dmi_defs.vh"

module dmi_ic_events #(
    parameter VARIANT = 0
) (
    input wire clk,
    input wire rst,
    input wire fn_fencei,

    // HITS IN F2
    input wire [             1:0] touch_valid,
    input wire [2*`DMI_SET_W-1:0] touch_set,
    input wire [2*`DMI_WAY_W-1:0] touch_way,
    input wire [   `DMI_WAYS-1:0] hit_lo,
    input wire [   `DMI_WAYS-1:0] hit_hi,

    // REFILL WRITES
    input wire                  fill_valid_clr,
    input wire                  fill_valid_set,
    input wire                  fill_prefetch,
    input wire                  fill_marked,
    input wire [`DMI_SET_W-1:0] fill_set,
    input wire [`DMI_WAY_W-1:0] fill_way,

    // MARKS OF THE VICTIM SETS
    input  wire [ `DMI_SET_W-1:0] pf_set,
    output wire [2*`DMI_WAYS-1:0] lk_marks,
    output wire [  `DMI_WAYS-1:0] pf_marks,

    // MISS UNIT AND PREFETCH BUFFER
    input wire       lk_fire,
    input wire       lk_drop,  // the previous cycle's lookup was flushed
    input wire       lk_drop_hi,  // its second line was not needed
    input wire [1:0] pf_req_late,
    input wire       pf_req_valid,
    input wire       pf_req_accept,
    input wire       pf_req_done,
    input wire [1:0] pb_first_use,
    input wire [4:0] pb_unused_count,

    // EVENTS
    output wire ic_pf_issued,
    output wire ic_pf_used,
    output wire ic_pf_late,
    output wire ic_pf_unused,
    output wire ic_pf_done
);

  localparam SET_W = `DMI_SET_W;
  localparam WAYS = `DMI_WAYS;

  // PREFETCHED MARKS
  // Only variant F fills prefetches into the L1I, so only it marks lines.
  wire [WAYS-1:0] mark_lo;
  wire [WAYS-1:0] mark_hi;
  wire evict_marked = fill_valid_clr && fill_marked;
  wire [10:0] marked_count;
  wire [1:0] pf_use = touch_valid & {|(mark_hi & hit_hi), |(mark_lo & hit_lo)};
  wire mark_en = (VARIANT == 0) && fill_valid_set && fill_prefetch;

  dmi_ic_mark u_mark (
      .clk         (clk),
      .rst         (rst),
      .fencei      (fn_fencei),
      .rd_set_a    (touch_set[0+:SET_W]),
      .rd_set_b    (touch_set[SET_W+:SET_W]),
      .rd_set_c    (pf_set),
      .rd_mark_a   (mark_lo),
      .rd_mark_b   (mark_hi),
      .rd_mark_c   (pf_marks),
      .use_valid   (pf_use),
      .use_set     (touch_set),
      .use_way     (touch_way),
      .evict_en    (fill_valid_clr),
      .evict_set   (fill_set),
      .evict_way   (fill_way),
      .evict_marked(evict_marked),
      .mark_en     (mark_en),
      .mark_set    (fill_set),
      .mark_way    (fill_way),
      .marked_count(marked_count)
  );

  assign lk_marks = {mark_hi, mark_lo};

  // PREFETCH EVENTS
  // Every event is registered before its backlog adds it, because the hit
  // marks come late from F2 and the eviction from the refill write decision.
  // At fence.i every marked line counts as unused, and an eviction in the
  // same cycle is already among them.
  wire [1:0] late_lines = lk_fire ? pf_req_late : 2'b00;
  wire [1:0] used_lines = pf_use | pb_first_use;
  reg [1:0] used_reg;
  reg [1:0] late_reg;
  reg [10:0] fence_unused_reg;
  reg [1:0] fence_used_reg;
  reg evict_unused_reg;
  reg [4:0] buffer_unused_reg;
  reg pf_issued_reg;
  reg pf_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      used_reg          <= 2'b00;
      late_reg          <= 2'b00;
      fence_unused_reg  <= 11'd0;
      fence_used_reg    <= 2'b00;
      evict_unused_reg  <= 1'b0;
      buffer_unused_reg <= 5'd0;
      pf_issued_reg     <= 1'b0;
      pf_done_reg       <= 1'b0;
    end else begin
      used_reg          <= used_lines;
      late_reg          <= late_lines;
      fence_unused_reg  <= fn_fencei ? marked_count : 11'd0;
      fence_used_reg    <= fn_fencei ? used_lines : 2'b00;
      evict_unused_reg  <= evict_marked && !fn_fencei;
      buffer_unused_reg <= pb_unused_count;
      pf_issued_reg     <= pf_req_valid && pf_req_accept;
      pf_done_reg       <= pf_req_done;
    end
  end

  // A marked or buffered line used in the cycle of a fence.i is still in the
  // fence count, and counts as used only
  wire [10:0] unused_lines = fence_unused_reg - {10'd0, fence_used_reg[0]} -
      {10'd0, fence_used_reg[1]} + {10'd0, evict_unused_reg} + {6'd0, buffer_unused_reg};

  // A merge of a lookup that the registered flush drops is undone
  wire [1:0] late_kept = late_reg & ~{lk_drop || lk_drop_hi, lk_drop};

  // BACKLOGS
  // Each backlog drains one event a cycle and gains at most one prefetched
  // line or engine MSHR a cycle, so it never holds more than the lines or
  // MSHRs that can carry a pending event (1,024 L1I lines, 16 buffer lines,
  // 16 MSHRs) plus the registered events.
  dmi_event_backlog #(
      .IN_W (2),
      .WIDTH(11)
  ) u_used_backlog (
      .clk        (clk),
      .rst        (rst),
      .amount     ({used_reg[1] && used_reg[0], used_reg[1] ^ used_reg[0]}),
      .event_pulse(ic_pf_used)
  );

  dmi_event_backlog #(
      .IN_W (2),
      .WIDTH(5)
  ) u_late_backlog (
      .clk        (clk),
      .rst        (rst),
      .amount     ({late_kept[1] && late_kept[0], late_kept[1] ^ late_kept[0]}),
      .event_pulse(ic_pf_late)
  );

  dmi_event_backlog #(
      .IN_W (11),
      .WIDTH(11)
  ) u_unused_backlog (
      .clk        (clk),
      .rst        (rst),
      .amount     (unused_lines),
      .event_pulse(ic_pf_unused)
  );

  assign ic_pf_issued = pf_issued_reg;
  assign ic_pf_done   = pf_done_reg;

endmodule

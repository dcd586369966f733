// Lookup match, MSHR allocation, victims and the prefetch origin of the miss unit.
`include "dmi_defs.vh"

module dmi_miss_alloc #(
    parameter VARIANT = 0,
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter IDX_W = 4,
    parameter LINE_W = 50,
    parameter PB_LINES = 16,
    parameter PB_ENTRY_W = 4,
    parameter DRAIN_W = 3
) (
    input wire clk,
    input wire rst,
    input wire fencei,
    input wire fencei_reg,

    // DEMAND LOOKUP FROM F2
    input  wire                    lk_fire,
    input  wire [             1:0] lk_need,
    input  wire [    2*LINE_W-1:0] lk_line,
    input  wire [2*`DMI_SET_W-1:0] lk_set,
    output wire [             1:0] lk_match,
    output wire [             1:0] lk_wait_free,
    output wire [             1:0] lk_alloc,
    output wire [             1:0] lk_merge,
    output wire [     2*IDX_W-1:0] lk_idx,
    output wire [             1:0] lk_move,
    input  wire                    lk_drop,
    input  wire                    lk_drop_hi,

    // HIT TOUCHES AND PREFETCHED MARKS
    input wire [             1:0] touch_valid,
    input wire [2*`DMI_SET_W-1:0] touch_set,
    input wire [2*`DMI_WAY_W-1:0] touch_way,
    input wire [ 2*`DMI_WAYS-1:0] lk_marks,
    input wire [   `DMI_WAYS-1:0] pf_marks,

    // PREFETCH ALLOCATION
    input  wire                  pf_valid,
    input  wire [    LINE_W-1:0] pf_line,
    input  wire [`DMI_SET_W-1:0] pf_set,
    input  wire                  pf_yield,
    input  wire                  abandon_reg,
    output wire                  pf_accept,
    output wire                  pf_match,
    output wire                  pf_done,
    output wire [           1:0] pf_late,
    output wire [           1:0] pf_reclaim_unused,
    output wire                  pb_alloc,

    // PREFETCH BUFFER
    input  wire                pb_probe_hit,
    input  wire                pb_room,
    output wire [PB_LINES-1:0] pb_held,
    output reg  [PB_LINES-1:0] held_buffer,

    // MSHRS
    input wire [           MSHR_COUNT-1:0] live,
    input wire [           MSHR_COUNT-1:0] free,
    input wire [           MSHR_COUNT-1:0] check_st,
    input wire [           MSHR_COUNT-1:0] ar_st,
    input wire [           MSHR_COUNT-1:0] data_st,
    input wire [           MSHR_COUNT-1:0] done_st,
    input wire [    MSHR_COUNT*LINE_W-1:0] line_reg,
    input wire [MSHR_COUNT*`DMI_SET_W-1:0] set_reg,
    input wire [MSHR_COUNT*`DMI_WAY_W-1:0] way_reg,
    input wire [           MSHR_COUNT-1:0] demand_reg,
    input wire [           MSHR_COUNT-1:0] stale_reg,
    input wire [           MSHR_COUNT-1:0] uncached_reg,
    input wire [           MSHR_COUNT-1:0] to_buffer_reg,
    input wire [MSHR_COUNT*PB_ENTRY_W-1:0] entry_reg,
    input wire [           MSHR_COUNT-1:0] reclaim_reg,
    input wire [   MSHR_COUNT*DRAIN_W-1:0] drain_reg,
    input wire [           MSHR_COUNT-1:0] gen_wait,
    input wire                             ar_valid,
    input wire [                IDX_W-1:0] ar_sel,

    // MOVE RECORD
    input  wire                  mv_live,
    input  wire [`DMI_SET_W-1:0] mv_set_reg,
    input  wire [`DMI_WAY_W-1:0] mv_way_reg,
    input  wire [PB_ENTRY_W-1:0] mv_entry_reg,
    input  wire                  mv_match_lo,
    input  wire                  mv_match_hi,
    input  wire                  mv_match_pf,
    input  wire                  mv_start_lo,
    input  wire                  mv_start_hi,
    input  wire                  mv_start_pend,
    input  wire [`DMI_SET_W-1:0] pend_set,
    output wire                  pend_unheld,

    // REFILL WRITES
    input  wire             wr_fire,
    input  wire             wr_first,
    input  wire [IDX_W-1:0] head_id,
    output wire             pb_wr_used,
    output wire             fill_prefetch,
    output wire             fill_marked,

    // DROPPED LOOKUP
    output reg  [MSHR_COUNT-1:0] lk_alloc_reg,
    output reg  [MSHR_COUNT-1:0] lk_merged_reg,
    output wire [MSHR_COUNT-1:0] dropping,
    output wire [MSHR_COUNT-1:0] unmerge,

    // HELD WAYS AND VICTIMS
    output wire [ `DMI_WAYS-1:0] held_lo,
    output wire [ `DMI_WAYS-1:0] held_hi,
    output wire [`DMI_WAY_W-1:0] victim_lo,
    output wire [`DMI_WAY_W-1:0] victim_hi,
    output wire [`DMI_WAY_W-1:0] victim_pf,

    // MATCH AND ALLOCATION
    output reg  [MSHR_COUNT-1:0] match_lo,
    output reg  [MSHR_COUNT-1:0] match_hi,
    output reg  [MSHR_COUNT-1:0] rearm_ok,
    output wire [MSHR_COUNT-1:0] presented,
    output wire [MSHR_COUNT-1:0] rec_avail,
    output wire                  want_lo,
    output wire                  want_hi,
    output wire                  alloc_lo,
    output wire                  alloc_hi,
    output wire [     IDX_W-1:0] alloc_lo_idx,
    output wire [     IDX_W-1:0] alloc_hi_idx,
    output wire [MSHR_COUNT-1:0] reclaim_now,
    output wire                  rearm_lo,
    output wire                  rearm_hi,
    output wire                  take_lo,
    output wire                  take_hi,
    output wire [     IDX_W-1:0] take_lo_idx,
    output wire [     IDX_W-1:0] take_hi_idx,
    output reg  [MSHR_COUNT-1:0] lo_slot,
    output wire [MSHR_COUNT-1:0] take_lo_mask,
    output wire [MSHR_COUNT-1:0] take_hi_mask,
    output wire [           1:0] own_now,
    output wire                  pf_take,
    output wire [     IDX_W-1:0] pf_idx,
    output wire [MSHR_COUNT-1:0] rearm_now,
    output wire [MSHR_COUNT-1:0] rearm_pf,
    output wire [MSHR_COUNT-1:0] untouched_reg
);

  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam WAYS = `DMI_WAYS;
  localparam COUNT_W = IDX_W + 1;
  localparam [COUNT_W-1:0] PF_CAP = PF_MSHR_CAP;
  localparam BUFFERED = (VARIANT != 0);
  localparam [DRAIN_W-1:0] DRAIN_ROOM = {DRAIN_W{1'b1}} - 2'd2;  // most beats owed before a reclaim

  integer i;

  // DROPPED LOOKUP
  // An allocation is checked and presents its AR one cycle after the lookup,
  // so the MSHRs of a lookup that the registered flush drops skip the check
  // and free, and a merge of that lookup is undone.
  // An override can undo the second line alone.
  reg [MSHR_COUNT-1:0] lk_untouched_reg;
  reg [MSHR_COUNT-1:0] lk_alloc_hi_reg;
  reg [MSHR_COUNT-1:0] lk_merged_hi_reg;
  assign dropping = ({MSHR_COUNT{lk_drop}} & lk_alloc_reg) |
      ({MSHR_COUNT{lk_drop_hi}} & lk_alloc_hi_reg);
  assign unmerge = ({MSHR_COUNT{lk_drop}} & lk_merged_reg) |
      ({MSHR_COUNT{lk_drop_hi}} & lk_merged_hi_reg);

  // LINE MATCH
  reg [MSHR_COUNT-1:0] match_pf;
  reg [     IDX_W-1:0] match_lo_idx;
  reg [     IDX_W-1:0] match_hi_idx;
  reg [     IDX_W-1:0] match_pf_idx;

  always @(*) begin
    match_lo_idx = {IDX_W{1'b0}};
    match_hi_idx = {IDX_W{1'b0}};
    match_pf_idx = {IDX_W{1'b0}};
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      match_lo[i] = live[i] && (line_reg[i*LINE_W+:LINE_W] == lk_line[0+:LINE_W]);
      match_hi[i] = live[i] && (line_reg[i*LINE_W+:LINE_W] == lk_line[LINE_W+:LINE_W]);
      match_pf[i] = live[i] && (line_reg[i*LINE_W+:LINE_W] == pf_line);
      if (match_lo[i]) begin
        match_lo_idx = match_lo_idx | i[IDX_W-1:0];
      end
      if (match_hi[i]) begin
        match_hi_idx = match_hi_idx | i[IDX_W-1:0];
      end
      if (match_pf[i]) begin
        match_pf_idx = match_pf_idx | i[IDX_W-1:0];
      end
    end
  end

  // STALE MSHRS THAT A LOOKUP CAN RE-ARM
  // A re-arm after the stale AR was accepted steps the beat generation, so
  // it waits while a beat that the step would make current still waits.
  always @(*) begin
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      rearm_ok[i] = stale_reg[i] && (drain_reg[i*DRAIN_W+:DRAIN_W] <= DRAIN_ROOM) &&
          !(gen_wait[i] && (data_st[i] || done_st[i]));
    end
  end

  // HELD WAYS AND VICTIMS
  wire pf_two_unheld;

  // LOWEST AND HIGHEST MSHR OF A MASK
  function [IDX_W-1:0] lowest;
    input [MSHR_COUNT-1:0] mask;
    integer k;
    begin
      lowest = {IDX_W{1'b0}};
      for (k = MSHR_COUNT - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          lowest = k[IDX_W-1:0];
        end
      end
    end
  endfunction

  function [IDX_W-1:0] highest;
    input [MSHR_COUNT-1:0] mask;
    integer k;
    begin
      highest = {IDX_W{1'b0}};
      for (k = 0; k < MSHR_COUNT; k = k + 1) begin
        if (mask[k]) begin
          highest = k[IDX_W-1:0];
        end
      end
    end
  endfunction

  // FREE MSHRS
  wire [IDX_W-1:0] first_free = lowest(free);
  wire [IDX_W-1:0] last_free = highest(free);
  reg [COUNT_W-1:0] pf_count;

  always @(*) begin
    pf_count = {COUNT_W{1'b0}};
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      if (live[i] && !demand_reg[i]) begin
        pf_count = pf_count + 1'b1;
      end
    end
  end

  wire free_any = |free;
  wire free_two = free_any && (first_free != last_free);

  // RECLAIM CANDIDATES
  // The AR on the channel is never reclaimed, because AXI does not let it
  // be withdrawn, and neither is an MSHR that holds a line of the lookup,
  // which the lookup may merge into or wait for. Every term comes from
  // registers and settles while F2 compares its tags. A beat that arrives on
  // a candidate's ID in the lookup cycle is discarded as an owed beat.
  assign presented = {{(MSHR_COUNT - 1) {1'b0}}, ar_valid} << ar_sel;
  assign rec_avail = reclaim_reg & ~presented & ~match_lo & ~match_hi;
  wire [IDX_W-1:0] first_rec = lowest(rec_avail);
  wire [IDX_W-1:0] last_rec = highest(rec_avail);

  wire rec_any = |rec_avail;
  wire rec_two = rec_any && (first_rec != last_rec);

  // Free MSHRs go first, then reclaimable ones in index order
  wire [IDX_W-1:0] cand_a = free_any ? first_free : first_rec;
  wire [IDX_W-1:0] cand_b = free_two ? last_free : free_any ? first_rec : last_rec;
  wire cand_a_ok = free_any || rec_any;
  wire cand_b_ok = free_two || (free_any && rec_any) || rec_two;

  // DEMAND ALLOCATION AND MERGE
  assign want_lo = lk_fire && lk_need[0] && !(|match_lo) && !mv_match_lo;
  assign want_hi = lk_fire && lk_need[1] && !(|match_hi) && !mv_match_hi;
  assign alloc_lo = want_lo && !(&held_lo) && cand_a_ok;
  assign alloc_hi = want_hi && !(&held_hi) && (alloc_lo ? cand_b_ok : cand_a_ok);
  assign alloc_lo_idx = cand_a;
  assign alloc_hi_idx = alloc_lo ? cand_b : cand_a;

  // A stale MSHR of the line is re-armed when the set has a way to give it
  assign rearm_lo = lk_fire && lk_need[0] && (|(match_lo & rearm_ok)) && !(&held_lo);
  assign rearm_hi = lk_fire && lk_need[1] && (|(match_hi & rearm_ok)) && !(&held_hi);
  assign take_lo = alloc_lo || rearm_lo;
  assign take_hi = alloc_hi || rearm_hi;
  assign take_lo_idx = alloc_lo ? alloc_lo_idx : match_lo_idx;
  assign take_hi_idx = alloc_hi ? alloc_hi_idx : match_hi_idx;

  wire [1:0] wait_free_now = {
    mv_match_hi || ((|(match_hi & (stale_reg | done_st))) && !rearm_hi),
    mv_match_lo || ((|(match_lo & (stale_reg | done_st))) && !rearm_lo)
  };
  assign own_now = lk_need & {|match_hi, |match_lo} & ~wait_free_now & ~{rearm_hi, rearm_lo};

  assign lk_match = {mv_match_hi || (|match_hi), mv_match_lo || (|match_lo)};
  assign lk_move = {mv_match_hi, mv_match_lo};
  assign lk_wait_free = wait_free_now;
  assign lk_alloc = {take_hi, take_lo};
  assign lk_merge = {
    own_now[1] && !(|(match_hi & demand_reg)), own_now[0] && !(|(match_lo & demand_reg))
  };
  assign lk_idx = {alloc_hi ? alloc_hi_idx : match_hi_idx, alloc_lo ? alloc_lo_idx : match_lo_idx};

  // TAKES PER MSHR
  // The same decisions as above, with F2's fire and line needs applied last.
  // An MSHR's slot bits name the lookup line it takes if the lookup fires,
  // and they settle on the candidates and matches while F2 still compares.
  wire lo_new = !(|match_lo) && !mv_match_lo && !(&held_lo) && cand_a_ok;
  wire lo_rearm = (|(match_lo & rearm_ok)) && !(&held_lo);
  wire hi_new = !(|match_hi) && !mv_match_hi && !(&held_hi);
  wire hi_rearm = (|(match_hi & rearm_ok)) && !(&held_hi);
  wire lo_first = lk_need[0] && lo_new;
  wire hi_new_ok = hi_new && (lo_first ? cand_b_ok : cand_a_ok);
  reg [MSHR_COUNT-1:0] lo_alloc_slot;
  reg [MSHR_COUNT-1:0] hi_alloc_slot;
  reg [MSHR_COUNT-1:0] hi_slot;

  always @(*) begin
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      lo_alloc_slot[i] = lk_need[0] && lo_new && (cand_a == i[IDX_W-1:0]);
      hi_alloc_slot[i] = lk_need[1] && hi_new && (lo_first ?
          (cand_b_ok && (cand_b == i[IDX_W-1:0])) : (cand_a_ok && (cand_a == i[IDX_W-1:0])));
      lo_slot[i] = lo_alloc_slot[i] ||
          (lk_need[0] && !lo_new && lo_rearm && (match_lo_idx == i[IDX_W-1:0]));
      hi_slot[i] = hi_alloc_slot[i] ||
          (lk_need[1] && !hi_new_ok && hi_rearm && (match_hi_idx == i[IDX_W-1:0]));
    end
  end

  wire [MSHR_COUNT-1:0] alloc_lo_mask = {MSHR_COUNT{lk_fire}} & lo_alloc_slot;
  wire [MSHR_COUNT-1:0] alloc_hi_mask = {MSHR_COUNT{lk_fire}} & hi_alloc_slot;
  assign take_lo_mask = {MSHR_COUNT{lk_fire}} & lo_slot;
  assign take_hi_mask = {MSHR_COUNT{lk_fire}} & hi_slot;
  assign reclaim_now = (alloc_lo_mask | alloc_hi_mask) & ~free;

  // PREFETCH ALLOCATION
  // A prefetch takes the second PLRU port, so it waits for any cycle with a
  // demand lookup or a hit on the second line. In variant B the line goes to
  // a buffer line that no record holds, and it waits for any buffer use.
  // pf_yield gives these from F2's block before its flushes, so a prefetch
  // also waits when a redirect drops that block. It waits in the drop's
  // cycle as well, because the class count it is checked against changes
  // then.
  wire pf_rearm = |(match_pf & rearm_ok);
  wire pf_room = (free_any || pf_rearm) && (pf_count < PF_CAP) &&
      (BUFFERED ? pb_room : pf_two_unheld);
  assign pf_match = (|(match_pf & ~rearm_ok)) || mv_match_pf || (BUFFERED && pb_probe_hit);
  assign pf_take = pf_valid && !pf_yield && !fencei_reg && !abandon_reg && !lk_drop &&
      !lk_drop_hi && !pf_match && pf_room;
  assign pf_idx = pf_rearm ? match_pf_idx : first_free;

  wire [MSHR_COUNT-1:0] rearm_demand = ({{(MSHR_COUNT - 1) {1'b0}}, rearm_lo} << match_lo_idx) |
      ({{(MSHR_COUNT - 1) {1'b0}}, rearm_hi} << match_hi_idx);
  assign rearm_pf = {{(MSHR_COUNT - 1) {1'b0}}, pf_take && pf_rearm} << match_pf_idx;
  assign rearm_now = rearm_demand | rearm_pf;

  assign pf_accept = pf_take && !rst;
  assign pb_alloc  = BUFFERED && pf_take;

  // BUFFER LINES HELD BY RECORDS
  always @(*) begin
    held_buffer = {PB_LINES{1'b0}};
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      if (live[i] && to_buffer_reg[i] && !stale_reg[i]) begin
        held_buffer[entry_reg[i*PB_ENTRY_W+:PB_ENTRY_W]] = 1'b1;
      end
    end
    if (mv_live) begin
      held_buffer[mv_entry_reg] = 1'b1;
    end
  end

  assign pb_held = held_buffer;

  dmi_miss_victim #(
      .VARIANT   (VARIANT),
      .MSHR_COUNT(MSHR_COUNT)
  ) u_victim (
      .clk          (clk),
      .rst          (rst),
      .live         (live),
      .stale_reg    (stale_reg),
      .uncached_reg (uncached_reg),
      .to_buffer_reg(to_buffer_reg),
      .set_reg      (set_reg),
      .way_reg      (way_reg),
      .mv_live      (mv_live),
      .mv_set_reg   (mv_set_reg),
      .mv_way_reg   (mv_way_reg),
      .lk_set       (lk_set),
      .pf_set       (BUFFERED ? pend_set : pf_set),
      .held_lo      (held_lo),
      .held_hi      (held_hi),
      .pf_two_unheld(pf_two_unheld),
      .pf_one_unheld(pend_unheld),
      .victim_lo    (victim_lo),
      .victim_hi    (victim_hi),
      .victim_pf    (victim_pf),
      .alloc_lo     (take_lo),
      .alloc_hi     (take_hi),
      .mv_start_lo  (mv_start_lo),
      .mv_start_hi  (mv_start_hi),
      .mv_start_pend(mv_start_pend),
      .pf_accept    (pf_take),
      .touch_valid  (touch_valid),
      .touch_set    (touch_set),
      .touch_way    (touch_way)
  );

  // PREFETCH ORIGIN
  wire [MSHR_COUNT-1:0] origin_reg;
  wire [MSHR_COUNT-1:0] untouched_next;

  dmi_miss_origin #(
      .MSHR_COUNT(MSHR_COUNT),
      .IDX_W     (IDX_W)
  ) u_origin (
      .clk           (clk),
      .rst           (rst),
      .lk_fire       (lk_fire),
      .own_now       (own_now),
      .match_lo      (match_lo),
      .match_hi      (match_hi),
      .pf_accept     (pf_take),
      .first_free    (pf_idx),
      .alloc_lo      (take_lo),
      .alloc_lo_idx  (take_lo_idx),
      .alloc_hi      (take_hi),
      .alloc_hi_idx  (take_hi_idx),
      .origin_reg    (origin_reg),
      .restore       (unmerge & lk_untouched_reg),
      .untouched_reg (untouched_reg),
      .untouched_next(untouched_next)
  );

  // LOOKUP RECORD FOR THE DROP
  wire [MSHR_COUNT-1:0] merge_mask = ({MSHR_COUNT{lk_fire && lk_merge[0]}} & match_lo) |
      ({MSHR_COUNT{lk_fire && lk_merge[1]}} & match_hi);

  // A dropped re-arm that sends a new AR frees like an allocation. One that
  // kept its stale AR cannot withdraw it, so it is undone like a merge.
  wire [MSHR_COUNT-1:0] rearm_demand_hi = {{(MSHR_COUNT - 1) {1'b0}}, rearm_hi} << match_hi_idx;
  wire [MSHR_COUNT-1:0] merge_hi_mask = {MSHR_COUNT{lk_fire && lk_merge[1]}} & match_hi;

  always @(posedge clk) begin
    if (rst) begin
      lk_alloc_reg <= {MSHR_COUNT{1'b0}};
      lk_merged_reg <= {MSHR_COUNT{1'b0}};
      lk_alloc_hi_reg <= {MSHR_COUNT{1'b0}};
      lk_merged_hi_reg <= {MSHR_COUNT{1'b0}};
    end else begin
      lk_alloc_reg <= alloc_lo_mask | alloc_hi_mask | (rearm_demand & (data_st | done_st));
      lk_merged_reg <= merge_mask | (rearm_demand & (ar_st | check_st));
      lk_alloc_hi_reg <= alloc_hi_mask | (rearm_demand_hi & (data_st | done_st));
      lk_merged_hi_reg <= merge_hi_mask | (rearm_demand_hi & (ar_st | check_st));
    end
  end

  always @(posedge clk) begin
    lk_untouched_reg <= untouched_reg;
  end

  assign pf_done = wr_fire && !wr_first && origin_reg[head_id];

  // A buffer line that a demand merged into was counted late, so it arrives used
  assign pb_wr_used = !untouched_next[head_id];

  // A late prefetch is the first demand merge into an MSHR that the engine allocated
  assign pf_late = lk_merge & {|(match_hi & untouched_reg), |(match_lo & untouched_reg)};
  assign fill_prefetch = untouched_next[head_id];

  // A reclaimed engine prefetch ends unused, unless a fence.i already dropped it
  assign pf_reclaim_unused = {
    alloc_hi && !free[alloc_hi_idx] && untouched_reg[alloc_hi_idx] && !stale_reg[alloc_hi_idx],
    alloc_lo && !free[alloc_lo_idx] && untouched_reg[alloc_lo_idx] && !stale_reg[alloc_lo_idx]
  };

  // VICTIM MARKS
  // The victim's prefetched mark is read at allocation and kept here, so the
  // unused event of the eviction does not wait on the refill write decision.
  // The way is held from allocation on, so no fill can mark it, and a demand
  // use clears the kept mark as it clears the line's own. A demand allocation
  // parks its block, so only a prefetch allocation can meet a use.
  reg [MSHR_COUNT-1:0] marked_reg;
  reg [MSHR_COUNT-1:0] marked_next;
  reg [MSHR_COUNT-1:0] used_now;
  wire [WAYS-1:0] marks_lo = lk_marks[0+:WAYS];
  wire [WAYS-1:0] marks_hi = lk_marks[WAYS+:WAYS];

  wire pf_victim_used =
      (touch_valid[0] && ({pf_set, victim_pf} == {touch_set[0+:SET_W], touch_way[0+:WAY_W]})) ||
      (touch_valid[1] && ({pf_set, victim_pf} == {touch_set[SET_W+:SET_W], touch_way[WAY_W+:WAY_W]}));

  always @(*) begin
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      used_now[i] =
          (touch_valid[0] && ({set_reg[i*SET_W+:SET_W], way_reg[i*WAY_W+:WAY_W]} ==
                              {touch_set[0+:SET_W], touch_way[0+:WAY_W]})) ||
          (touch_valid[1] && ({set_reg[i*SET_W+:SET_W], way_reg[i*WAY_W+:WAY_W]} ==
                              {touch_set[SET_W+:SET_W], touch_way[WAY_W+:WAY_W]}));
      marked_next[i] = marked_reg[i] && !used_now[i];
      if (take_lo_mask[i]) begin
        marked_next[i] = marks_lo[victim_lo];
      end else if (take_hi_mask[i]) begin
        marked_next[i] = marks_hi[victim_hi];
      end else if (pf_take && (pf_idx == i[IDX_W-1:0])) begin
        marked_next[i] = !BUFFERED && pf_marks[victim_pf] && !pf_victim_used;
      end
      if (fencei) begin
        marked_next[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      marked_reg <= {MSHR_COUNT{1'b0}};
    end else begin
      marked_reg <= marked_next;
    end
  end

  // A line used in the cycle of its eviction counts as used only
  assign fill_marked = marked_reg[head_id] && !used_now[head_id];

endmodule

// L1I miss unit: MSHRs, victim choice, AXI4 read master, beat buffer and refill writes.
`include "dmi_defs.vh"

module dmi_miss #(
    parameter VARIANT = 0,
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter IDX_W = 4,
    parameter LINE_W = 50,
    parameter BEAT_DEPTH = 4,
    parameter BEAT_DEPTH_W = 2,
    parameter PB_LINES = 16,
    parameter PB_ENTRY_W = 4,
    parameter DRAIN_W = 3
) (
    input wire clk,
    input wire rst,
    input wire fencei,

    // DEMAND LOOKUP FROM F2
    input  wire                    lk_fire,
    input  wire [             1:0] lk_need,
    input  wire [    2*LINE_W-1:0] lk_line,
    input  wire [2*`DMI_SET_W-1:0] lk_set,
    input  wire [             1:0] lk_crit,
    output wire [             1:0] lk_match,
    output wire [             1:0] lk_wait_free,
    output wire [             1:0] lk_alloc,
    output wire [             1:0] lk_merge,
    output wire [     2*IDX_W-1:0] lk_idx,
    output wire [             1:0] lk_move,
    input  wire                    lk_drop,  // the previous cycle's lookup was flushed

    // PROTECTION OF THE PREVIOUS CYCLE'S LOOKUP LINES
    input wire [1:0] prot_deny,
    input wire [1:0] prot_uncached,

    // HIT TOUCHES
    input wire [             1:0] touch_valid,
    input wire [2*`DMI_SET_W-1:0] touch_set,
    input wire [2*`DMI_WAY_W-1:0] touch_way,

    // PREFETCHED MARKS OF THE LOOKUP AND PREFETCH SETS
    input wire [2*`DMI_WAYS-1:0] lk_marks,
    input wire [  `DMI_WAYS-1:0] pf_marks,

    // PREFETCH ALLOCATION
    input  wire                  pf_valid,
    input  wire [    LINE_W-1:0] pf_line,
    input  wire [`DMI_SET_W-1:0] pf_set,
    input  wire                  pf_crit,
    output wire                  pf_accept,
    output wire                  pf_match,
    output wire                  pf_done,
    output wire [           1:0] pf_late,
    output wire [           1:0] pf_reclaim_unused,

    // ABANDONED DEMAND MISSES
    input wire                  abandon_valid,
    input wire [MSHR_COUNT-1:0] abandon_mask,

    // STATUS
    output wire [MSHR_COUNT-1:0] mshr_live,
    output wire [MSHR_COUNT-1:0] mshr_busy,
    output wire [MSHR_COUNT-1:0] mshr_prefetch,
    output wire [MSHR_COUNT-1:0] mshr_stale,
    output wire [MSHR_COUNT-1:0] done_error,
    output wire                  any_freed,
    output wire                  move_live,

    // REFILL WRITES
    input  wire                       write_block,
    output wire                       fill_busy,
    output wire                       fill_tag_wanted,
    output wire                       fill_data_we,
    output wire                       fill_tag_we,
    output wire [     `DMI_SET_W-1:0] fill_set,
    output wire [     `DMI_WAY_W-1:0] fill_way,
    output wire                       fill_half,
    output wire [`DMI_AXI_DATA_W-1:0] fill_data,
    output wire [     `DMI_TAG_W-1:0] fill_tag,
    output wire                       fill_valid_clr,
    output wire                       fill_valid_set,
    output wire [          IDX_W-1:0] fill_id,
    output wire                       fill_prefetch,
    output wire                       fill_marked,
    output wire                       fill_move,

    // PREFETCH BUFFER
    input  wire                        pb_probe_hit,
    input  wire                        pb_room,
    input  wire [      PB_ENTRY_W-1:0] pb_victim,
    output wire                        pb_alloc,
    output wire [        PB_LINES-1:0] pb_held,
    input  wire [        PB_LINES-1:0] pb_protect,
    input  wire                        pf_yield,
    output wire                        pb_wr_en,
    output wire                        pb_wr_first,
    output wire                        pb_wr_data_en,
    output wire                        pb_wr_set_valid,
    output wire                        pb_wr_used,
    output wire [      PB_ENTRY_W-1:0] pb_wr_entry,
    output wire                        pb_wr_half,
    output wire [          LINE_W-1:0] pb_wr_line,
    output wire [`DMI_HALF_LINE_W-1:0] pb_wr_data,

    // MOVES
    input  wire [                 1:0] mv_req,
    input  wire [    2*PB_ENTRY_W-1:0] mv_req_entry,
    output wire                        mv_start,
    output wire [      PB_ENTRY_W-1:0] mv_entry,
    output wire                        mv_half,
    input  wire [`DMI_HALF_LINE_W-1:0] mv_data,
    output wire                        mv_clear,

    // UNCACHED LINE BUFFERS
    input  wire                          uc_clear,
    input  wire [                   1:0] uc_consume,
    output wire [                   1:0] uc_valid,
    output wire [          2*LINE_W-1:0] uc_line,
    output wire [4*`DMI_HALF_LINE_W-1:0] uc_data,

    // AXI4 READ
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `DMI_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `DMI_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast
);

  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam WAYS = `DMI_WAYS;
  localparam ST_W = 3;
  localparam GEN_W = 2;
  localparam BEAT_W = 1 + IDX_W + GEN_W + 1 + `DMI_AXI_DATA_W;
  localparam COUNT_W = IDX_W + 1;
  localparam [COUNT_W-1:0] PF_CAP = PF_MSHR_CAP;
  localparam BUFFERED = (VARIANT != 0);
  localparam [DRAIN_W-1:0] DRAIN_ROOM = {DRAIN_W{1'b1}} - 2'd2;  // most beats owed before a reclaim
  localparam [DRAIN_W-1:0] OWED_ONE = 1;
  localparam [DRAIN_W-1:0] OWED_TWO = 2;

  // MSHR STATES
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_CHECK = 3'd1;  // protection result due this cycle
  localparam [ST_W-1:0] ST_AR = 3'd2;
  localparam [ST_W-1:0] ST_DATA = 3'd3;
  localparam [ST_W-1:0] ST_DONE = 3'd4;  // written, still visible to lookups

  // MSHR FIELDS
  reg [MSHR_COUNT*ST_W-1:0] state_reg;
  reg [MSHR_COUNT*ST_W-1:0] state_next;
  reg [MSHR_COUNT*LINE_W-1:0] line_reg;
  reg [MSHR_COUNT*LINE_W-1:0] line_next;
  reg [MSHR_COUNT*SET_W-1:0] set_reg;
  reg [MSHR_COUNT*SET_W-1:0] set_next;
  reg [MSHR_COUNT*WAY_W-1:0] way_reg;
  reg [MSHR_COUNT*WAY_W-1:0] way_next;
  reg [MSHR_COUNT-1:0] crit_reg;  // half requested first
  reg [MSHR_COUNT-1:0] crit_next;
  reg [MSHR_COUNT-1:0] demand_reg;
  reg [MSHR_COUNT-1:0] demand_next;
  reg [MSHR_COUNT-1:0] stale_reg;
  reg [MSHR_COUNT-1:0] stale_next;
  reg [MSHR_COUNT-1:0] uncached_reg;
  reg [MSHR_COUNT-1:0] uncached_next;
  reg [MSHR_COUNT-1:0] slot_reg;  // lookup line that allocated it
  reg [MSHR_COUNT-1:0] slot_next;
  reg [MSHR_COUNT-1:0] err_reg;
  reg [MSHR_COUNT-1:0] err_next;
  reg [MSHR_COUNT-1:0] beat_reg;  // first beat written
  reg [MSHR_COUNT-1:0] beat_next;
  reg [MSHR_COUNT-1:0] hold_reg;  // second visibility cycle
  reg [MSHR_COUNT-1:0] hold_next;
  reg [MSHR_COUNT-1:0] to_buffer_reg;  // prefetch refill into the buffer
  reg [MSHR_COUNT-1:0] to_buffer_next;
  reg [MSHR_COUNT*PB_ENTRY_W-1:0] entry_reg;  // buffer line it fills
  reg [MSHR_COUNT*PB_ENTRY_W-1:0] entry_next;
  reg [MSHR_COUNT-1:0] rbeat_reg;  // a beat of its own burst accepted
  reg [MSHR_COUNT-1:0] rbeat_next;
  reg [MSHR_COUNT-1:0] rboth_reg;  // both beats of its own burst accepted
  reg [MSHR_COUNT-1:0] rboth_next;
  reg [MSHR_COUNT*GEN_W-1:0] gen_reg;  // re-arm count, carried by each beat
  reg [MSHR_COUNT*GEN_W-1:0] gen_next;

  // RECLAIM AND DRAIN
  reg [MSHR_COUNT-1:0] reclaim_reg;  // prefetch class, no beat accepted, drain room
  reg [MSHR_COUNT-1:0] reclaim_next;
  reg [MSHR_COUNT*DRAIN_W-1:0] drain_reg;  // beats still to arrive and discard, per ID
  reg [MSHR_COUNT*DRAIN_W-1:0] drain_next;

  // MOVE RECORD
  wire mv_live;
  wire mv_done;
  wire mv_half_reg;
  wire [LINE_W-1:0] mv_line_reg;
  wire [SET_W-1:0] mv_set_reg;
  wire [WAY_W-1:0] mv_way_reg;
  wire [PB_ENTRY_W-1:0] mv_entry_reg;
  wire mv_match_lo;
  wire mv_match_hi;
  wire mv_match_pf;
  wire mv_start_lo;
  wire mv_start_hi;
  wire mv_go;
  wire mv_release;

  // AR LOCK
  reg lock_reg;
  reg lock_next;
  reg [IDX_W-1:0] lock_idx_reg;
  reg [IDX_W-1:0] lock_idx_next;

  // STATE DECODE
  reg [MSHR_COUNT-1:0] live;
  reg [MSHR_COUNT-1:0] busy;
  reg [MSHR_COUNT-1:0] free;
  reg [MSHR_COUNT-1:0] check_st;
  reg [MSHR_COUNT-1:0] ar_st;
  reg [MSHR_COUNT-1:0] data_st;
  reg [MSHR_COUNT-1:0] done_st;
  reg [MSHR_COUNT-1:0] deny;
  reg [MSHR_COUNT-1:0] unc_now;
  integer i;

  // DROPPED LOOKUP
  // An allocation is checked and presents its AR one cycle after the lookup,
  // so the MSHRs of a lookup that the registered flush drops skip the check
  // and free, and a merge of that lookup is undone.
  reg [MSHR_COUNT-1:0] lk_alloc_reg;
  reg [MSHR_COUNT-1:0] lk_merged_reg;
  reg [MSHR_COUNT-1:0] lk_untouched_reg;
  wire [MSHR_COUNT-1:0] dropping = {MSHR_COUNT{lk_drop}} & lk_alloc_reg;
  wire [MSHR_COUNT-1:0] unmerge = {MSHR_COUNT{lk_drop}} & lk_merged_reg;

  always @(*) begin
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      live[i] = state_reg[i*ST_W+:ST_W] != ST_FREE;
      free[i] = state_reg[i*ST_W+:ST_W] == ST_FREE;
      check_st[i] = (state_reg[i*ST_W+:ST_W] == ST_CHECK) && !dropping[i];
      ar_st[i] = state_reg[i*ST_W+:ST_W] == ST_AR;
      data_st[i] = state_reg[i*ST_W+:ST_W] == ST_DATA;
      done_st[i] = state_reg[i*ST_W+:ST_W] == ST_DONE;
      busy[i] = live[i] && !done_st[i];
      deny[i] = check_st[i] && prot_deny[slot_reg[i]];
      unc_now[i] = check_st[i] ? prot_uncached[slot_reg[i]] : uncached_reg[i];
    end
  end

  // LINE MATCH
  reg [MSHR_COUNT-1:0] match_lo;
  reg [MSHR_COUNT-1:0] match_hi;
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
  reg [MSHR_COUNT-1:0] rearm_ok;

  always @(*) begin
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      rearm_ok[i] = stale_reg[i] && (drain_reg[i*DRAIN_W+:DRAIN_W] <= DRAIN_ROOM);
    end
  end

  // HELD WAYS AND VICTIMS
  wire [WAYS-1:0] held_lo;
  wire [WAYS-1:0] held_hi;
  wire pf_two_unheld;
  wire [WAY_W-1:0] victim_lo;
  wire [WAY_W-1:0] victim_hi;
  wire [WAY_W-1:0] victim_pf;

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
  wire ar_valid;
  wire [IDX_W-1:0] ar_sel;
  wire r_fire;
  wire [IDX_W-1:0] r_id;
  wire [MSHR_COUNT-1:0] presented = {{(MSHR_COUNT - 1) {1'b0}}, ar_valid} << ar_sel;
  wire [MSHR_COUNT-1:0] rec_avail = reclaim_reg & ~presented & ~match_lo & ~match_hi;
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
  wire want_lo = lk_fire && lk_need[0] && !(|match_lo) && !mv_match_lo;
  wire want_hi = lk_fire && lk_need[1] && !(|match_hi) && !mv_match_hi;
  wire alloc_lo = want_lo && !(&held_lo) && cand_a_ok;
  wire alloc_hi = want_hi && !(&held_hi) && (alloc_lo ? cand_b_ok : cand_a_ok);
  wire [IDX_W-1:0] alloc_lo_idx = cand_a;
  wire [IDX_W-1:0] alloc_hi_idx = alloc_lo ? cand_b : cand_a;
  wire [MSHR_COUNT-1:0] alloc_lo_mask = {{(MSHR_COUNT - 1) {1'b0}}, alloc_lo} << alloc_lo_idx;
  wire [MSHR_COUNT-1:0] alloc_hi_mask = {{(MSHR_COUNT - 1) {1'b0}}, alloc_hi} << alloc_hi_idx;
  wire [MSHR_COUNT-1:0] reclaim_now = (alloc_lo_mask | alloc_hi_mask) & ~free;

  // A stale MSHR of the line is re-armed when the set has a way to give it
  wire rearm_lo = lk_fire && lk_need[0] && (|(match_lo & rearm_ok)) && !(&held_lo);
  wire rearm_hi = lk_fire && lk_need[1] && (|(match_hi & rearm_ok)) && !(&held_hi);
  wire take_lo = alloc_lo || rearm_lo;
  wire take_hi = alloc_hi || rearm_hi;
  wire [IDX_W-1:0] take_lo_idx = alloc_lo ? alloc_lo_idx : match_lo_idx;
  wire [IDX_W-1:0] take_hi_idx = alloc_hi ? alloc_hi_idx : match_hi_idx;

  wire [1:0] wait_free_now = {
    mv_match_hi || ((|(match_hi & (stale_reg | done_st))) && !rearm_hi),
    mv_match_lo || ((|(match_lo & (stale_reg | done_st))) && !rearm_lo)
  };
  wire [1:0] own_now = lk_need & {|match_hi, |match_lo} & ~wait_free_now & ~{rearm_hi, rearm_lo};

  assign lk_match = {mv_match_hi || (|match_hi), mv_match_lo || (|match_lo)};
  assign lk_move = {mv_match_hi, mv_match_lo};
  assign lk_wait_free = wait_free_now;
  assign lk_alloc = {take_hi, take_lo};
  assign lk_merge = {
    own_now[1] && !(|(match_hi & demand_reg)), own_now[0] && !(|(match_lo & demand_reg))
  };
  assign lk_idx = {alloc_hi ? alloc_hi_idx : match_hi_idx, alloc_lo ? alloc_lo_idx : match_lo_idx};

  // ABANDON AND CONVERSION
  wire abandon_reg;
  wire [MSHR_COUNT-1:0] convert;

  dmi_miss_convert #(
      .MSHR_COUNT(MSHR_COUNT)
  ) u_convert (
      .clk          (clk),
      .rst          (rst),
      .abandon_valid(abandon_valid),
      .abandon_mask (abandon_mask),
      .busy         (busy),
      .demand_reg   (demand_reg),
      .abandon_reg  (abandon_reg),
      .convert      (convert)
  );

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
  wire pf_take = pf_valid && !pf_yield && !fencei && !abandon_reg && !lk_drop && !pf_match &&
      pf_room;
  wire [IDX_W-1:0] pf_idx = pf_rearm ? match_pf_idx : first_free;

  wire [MSHR_COUNT-1:0] rearm_now = ({{(MSHR_COUNT - 1) {1'b0}}, rearm_lo} << match_lo_idx) |
      ({{(MSHR_COUNT - 1) {1'b0}}, rearm_hi} << match_hi_idx) |
      ({{(MSHR_COUNT - 1) {1'b0}}, pf_take && pf_rearm} << match_pf_idx);

  assign pf_accept = pf_take && !rst;
  assign pb_alloc  = BUFFERED && pf_take;

  // BUFFER LINES HELD BY RECORDS
  reg [PB_LINES-1:0] held_buffer;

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
      .pf_set       (pf_set),
      .held_lo      (held_lo),
      .held_hi      (held_hi),
      .pf_two_unheld(pf_two_unheld),
      .victim_lo    (victim_lo),
      .victim_hi    (victim_hi),
      .victim_pf    (victim_pf),
      .alloc_lo     (take_lo),
      .alloc_hi     (take_hi),
      .mv_start_lo  (mv_start_lo),
      .mv_start_hi  (mv_start_hi),
      .pf_accept    (pf_take),
      .touch_valid  (touch_valid),
      .touch_set    (touch_set),
      .touch_way    (touch_way)
  );

  // AR SELECT
  reg [MSHR_COUNT-1:0] eligible;
  reg [     IDX_W-1:0] pick_demand;
  reg [     IDX_W-1:0] pick_prefetch;
  reg                  any_demand;

  always @(*) begin
    pick_demand = {IDX_W{1'b0}};
    pick_prefetch = {IDX_W{1'b0}};
    any_demand = 1'b0;
    for (i = MSHR_COUNT - 1; i >= 0; i = i - 1) begin
      eligible[i] = ar_st[i] || (check_st[i] && !deny[i]);
      if (eligible[i] && demand_reg[i]) begin
        pick_demand = i[IDX_W-1:0];
        any_demand  = 1'b1;
      end
      if (eligible[i] && !demand_reg[i]) begin
        pick_prefetch = i[IDX_W-1:0];
      end
    end
  end

  assign ar_sel = lock_reg ? lock_idx_reg : any_demand ? pick_demand : pick_prefetch;
  assign ar_valid = lock_reg || (|eligible);
  wire ar_fire = ar_valid && m_axi_arready;

  assign m_axi_arvalid = ar_valid && !rst;
  assign m_axi_arid = {{(`DMI_AXI_ID_W - IDX_W) {1'b0}}, ar_sel};
  assign m_axi_araddr = {line_reg[ar_sel*LINE_W+:LINE_W], crit_reg[ar_sel], 5'd0};
  assign m_axi_arlen = 8'd1;
  assign m_axi_arsize = `DMI_AXI_SIZE_32B;
  assign m_axi_arburst = `DMI_AXI_BURST_WRAP;
  assign m_axi_arcache = unc_now[ar_sel] ? `DMI_AXI_CACHE_NC : `DMI_AXI_CACHE_WB;
  assign m_axi_arprot = `DMI_AXI_PROT_INST;

  // BEAT BUFFER
  wire beat_full;
  wire head_valid;
  wire [BEAT_W-1:0] head_beat;
  assign r_fire = m_axi_rvalid && !beat_full;
  assign r_id = m_axi_rid[IDX_W-1:0];

  // DRAIN
  // AXI returns the bursts of one ID in order, so the beats owed to a
  // reclaimed request arrive before any beat of the MSHR's new request. They
  // are marked at the R handshake and dropped at the head of the beat buffer.
  wire r_drop = (drain_reg[r_id*DRAIN_W+:DRAIN_W] != {DRAIN_W{1'b0}}) ||
      (reclaim_now[r_id] && data_st[r_id]);

  assign m_axi_rready = !beat_full && !rst;

  // REFILL WRITE
  wire head_drop = head_beat[BEAT_W-1];
  wire [IDX_W-1:0] head_id = head_beat[BEAT_W-2-:IDX_W];
  wire [GEN_W-1:0] head_gen = head_beat[`DMI_AXI_DATA_W+1+:GEN_W];
  wire head_err = head_beat[`DMI_AXI_DATA_W];

  // A beat of a request that a re-arm replaced carries the old generation
  wire head_own = head_valid && !head_drop && (head_gen == gen_reg[head_id*GEN_W+:GEN_W]);
  wire drop_pop = head_valid && !head_own;
  wire wr_stale = stale_reg[head_id];
  wire wr_unc = uncached_reg[head_id];
  wire wr_buf = head_own && !wr_stale && to_buffer_reg[head_id];
  wire wr_macro = head_own && !wr_stale && !wr_unc && !to_buffer_reg[head_id];
  wire wr_first = !beat_reg[head_id];
  wire wr_err_all = err_reg[head_id] || head_err;
  wire [PB_ENTRY_W-1:0] wr_entry = entry_reg[head_id*PB_ENTRY_W+:PB_ENTRY_W];

  // The first beat of a buffer refill clears the line's valid bit, so it
  // waits while a packet that takes that line waits for predecode.
  wire wr_fire = head_own && !(wr_macro && write_block) &&
      !(wr_buf && wr_first && pb_protect[wr_entry]);
  wire beat_macro = wr_fire && wr_macro;

  // MOVE RECORD
  dmi_miss_move #(
      .VARIANT   (VARIANT),
      .LINE_W    (LINE_W),
      .PB_LINES  (PB_LINES),
      .PB_ENTRY_W(PB_ENTRY_W)
  ) u_move (
      .clk         (clk),
      .rst         (rst),
      .fencei      (fencei),
      .lk_line     (lk_line),
      .lk_set      (lk_set),
      .pf_line     (pf_line),
      .mv_match_lo (mv_match_lo),
      .mv_match_hi (mv_match_hi),
      .mv_match_pf (mv_match_pf),
      .mv_req      (mv_req),
      .mv_req_entry(mv_req_entry),
      .lo_blocked  ((&held_lo) || (|match_lo)),
      .hi_blocked  ((&held_hi) || (|match_hi)),
      .held_buffer (held_buffer),
      .victim_lo   (victim_lo),
      .victim_hi   (victim_hi),
      .mv_start_lo (mv_start_lo),
      .mv_start_hi (mv_start_hi),
      .mv_start    (mv_start),
      .write_block (write_block),
      .beat_waiting(head_valid && wr_macro),
      .pb_protect  (pb_protect),
      .mv_go       (mv_go),
      .mv_release  (mv_release),
      .mv_live     (mv_live),
      .mv_done     (mv_done),
      .mv_half_reg (mv_half_reg),
      .mv_line_reg (mv_line_reg),
      .mv_set_reg  (mv_set_reg),
      .mv_way_reg  (mv_way_reg),
      .mv_entry_reg(mv_entry_reg)
  );

  // A beat with an error response writes no data, but the first beat still
  // takes the port to retag the victim and clear its valid bit.
  assign fill_busy = beat_macro || mv_go;

  // A probe of the tag copy is lost whenever a tag write is due, whether or
  // not a redirect read holds it back, so that the probe does not wait on the
  // redirect port.
  assign fill_tag_wanted = (wr_macro && wr_first) || (mv_live && !mv_half_reg);
  assign fill_data_we = (beat_macro && !head_err) || mv_go;
  assign fill_tag_we = (beat_macro && wr_first) || (mv_go && !mv_half_reg);
  assign fill_set = mv_go ? mv_set_reg : set_reg[head_id*SET_W+:SET_W];
  assign fill_way = mv_go ? mv_way_reg : way_reg[head_id*WAY_W+:WAY_W];
  assign fill_half = mv_go ? mv_half_reg : crit_reg[head_id] ^ beat_reg[head_id];
  assign fill_data = mv_go ? mv_data : head_beat[`DMI_AXI_DATA_W-1:0];
  assign fill_tag = mv_go ? mv_line_reg[LINE_W-1-:`DMI_TAG_W] :
      line_reg[head_id*LINE_W+LINE_W-1-:`DMI_TAG_W];
  assign fill_valid_clr = fill_tag_we;
  assign fill_valid_set = ((beat_macro && !wr_first && !wr_err_all) || (mv_go && mv_half_reg)) &&
      !fencei;
  assign fill_id = head_id;
  assign fill_move = mv_go;

  assign mv_entry = mv_entry_reg;
  assign mv_half = mv_half_reg;
  assign mv_clear = mv_release;

  // BUFFER REFILL WRITE
  assign pb_wr_en = wr_fire && wr_buf;
  assign pb_wr_first = wr_first;
  assign pb_wr_data_en = !head_err;
  assign pb_wr_set_valid = !wr_first && !wr_err_all && !fencei;
  assign pb_wr_entry = wr_entry;
  assign pb_wr_half = crit_reg[head_id] ^ beat_reg[head_id];
  assign pb_wr_line = line_reg[head_id*LINE_W+:LINE_W];
  assign pb_wr_data = head_beat[`DMI_AXI_DATA_W-1:0];

  dmi_ic_beat_buf #(
      .DEPTH  (BEAT_DEPTH),
      .DEPTH_W(BEAT_DEPTH_W),
      .WIDTH  (BEAT_W)
  ) u_beat_buf (
      .clk       (clk),
      .rst       (rst),
      .push      (r_fire),
      .push_data ({r_drop, r_id, gen_reg[r_id*GEN_W+:GEN_W], m_axi_rresp[1], m_axi_rdata}),
      .full      (beat_full),
      .pop       (wr_fire || drop_pop),
      .head_valid(head_valid),
      .head_data (head_beat)
  );


  // MSHR NEXT STATE
  always @(*) begin
    state_next = state_reg;
    line_next = line_reg;
    set_next = set_reg;
    way_next = way_reg;
    crit_next = crit_reg;
    demand_next = demand_reg;
    stale_next = stale_reg;
    uncached_next = uncached_reg;
    slot_next = slot_reg;
    err_next = err_reg;
    beat_next = beat_reg;
    hold_next = hold_reg;
    to_buffer_next = to_buffer_reg;
    entry_next = entry_reg;
    rbeat_next = rbeat_reg;
    rboth_next = rboth_reg;
    gen_next = gen_reg;
    drain_next = drain_reg;

    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      // protection check one cycle after a demand allocation
      if (check_st[i]) begin
        state_next[i*ST_W+:ST_W] = deny[i] ? ST_FREE : ST_AR;
        uncached_next[i] = !deny[i] && unc_now[i];
      end
      if (dropping[i]) begin
        state_next[i*ST_W+:ST_W] = ST_FREE;
      end

      if (ar_fire && (ar_sel == i[IDX_W-1:0])) begin
        state_next[i*ST_W+:ST_W] = ST_DATA;
      end

      if (r_fire && !r_drop && (r_id == i[IDX_W-1:0])) begin
        rbeat_next[i] = 1'b1;
        rboth_next[i] = rbeat_reg[i];
      end

      // owed beats, two more for a reclaimed request whose AR went out
      if (r_fire && r_drop && (r_id == i[IDX_W-1:0])) begin
        drain_next[i*DRAIN_W+:DRAIN_W] = drain_next[i*DRAIN_W+:DRAIN_W] - 1'b1;
      end
      if (reclaim_now[i] && data_st[i]) begin
        drain_next[i*DRAIN_W+:DRAIN_W] = drain_next[i*DRAIN_W+:DRAIN_W] + 2'd2;
      end

      if (wr_fire && (head_id == i[IDX_W-1:0])) begin
        beat_next[i] = 1'b1;
        err_next[i]  = wr_err_all;
        if (!wr_first) begin
          state_next[i*ST_W+:ST_W] = ST_DONE;
          hold_next[i] = 1'b0;
        end
      end

      if (done_st[i]) begin
        if (hold_reg[i]) begin
          state_next[i*ST_W+:ST_W] = ST_FREE;
        end
        hold_next[i] = 1'b1;
      end

      if (convert[i]) begin
        demand_next[i] = 1'b0;
      end
      if (lk_fire && ((own_now[0] && match_lo[i]) || (own_now[1] && match_hi[i]))) begin
        demand_next[i] = 1'b1;
      end
      if (unmerge[i]) begin
        demand_next[i] = 1'b0;
      end

      if (fencei && live[i]) begin
        stale_next[i] = 1'b1;
      end

      // beats of a re-armed request still owed or still in the beat buffer
      if (rearm_now[i] && (data_st[i] || done_st[i])) begin
        gen_next[i*GEN_W+:GEN_W] = gen_reg[i*GEN_W+:GEN_W] + 1'b1;
        if (data_st[i] && !rboth_next[i]) begin
          drain_next[i*DRAIN_W+:DRAIN_W] = drain_next[i*DRAIN_W+:DRAIN_W] +
              (rbeat_next[i] ? OWED_ONE : OWED_TWO);
        end
      end

      if ((take_lo && (take_lo_idx == i[IDX_W-1:0])) ||
          (take_hi && (take_hi_idx == i[IDX_W-1:0]))) begin
        state_next[i*ST_W+:ST_W] = ST_CHECK;
        if (take_lo && (take_lo_idx == i[IDX_W-1:0])) begin
          line_next[i*LINE_W+:LINE_W] = lk_line[0+:LINE_W];
          set_next[i*SET_W+:SET_W] = lk_set[0+:SET_W];
          way_next[i*WAY_W+:WAY_W] = victim_lo;
          crit_next[i] = lk_crit[0];
          slot_next[i] = 1'b0;
        end else begin
          line_next[i*LINE_W+:LINE_W] = lk_line[LINE_W+:LINE_W];
          set_next[i*SET_W+:SET_W] = lk_set[SET_W+:SET_W];
          way_next[i*WAY_W+:WAY_W] = victim_hi;
          crit_next[i] = lk_crit[1];
          slot_next[i] = 1'b1;
        end
        demand_next[i] = 1'b1;
        stale_next[i] = fencei;
        uncached_next[i] = 1'b0;
        err_next[i] = 1'b0;
        beat_next[i] = 1'b0;
        hold_next[i] = 1'b0;
        to_buffer_next[i] = 1'b0;
        rbeat_next[i] = 1'b0;
        rboth_next[i] = 1'b0;
      end

      if (pf_take && (pf_idx == i[IDX_W-1:0])) begin
        state_next[i*ST_W+:ST_W] = ST_AR;
        line_next[i*LINE_W+:LINE_W] = pf_line;
        set_next[i*SET_W+:SET_W] = pf_set;
        way_next[i*WAY_W+:WAY_W] = victim_pf;
        crit_next[i] = pf_crit;
        slot_next[i] = 1'b0;
        demand_next[i] = 1'b0;
        stale_next[i] = fencei;
        uncached_next[i] = 1'b0;
        err_next[i] = 1'b0;
        beat_next[i] = 1'b0;
        hold_next[i] = 1'b0;
        to_buffer_next[i] = BUFFERED;
        entry_next[i*PB_ENTRY_W+:PB_ENTRY_W] = pb_victim;
        rbeat_next[i] = 1'b0;
        rboth_next[i] = 1'b0;
      end

      // A re-arm keeps an AR that was not accepted before this cycle, because
      // the L2 takes it after the fence, and its fields while it is presented
      if (rearm_now[i] && (ar_st[i] || check_st[i])) begin
        state_next[i*ST_W+:ST_W] = (ar_fire && (ar_sel == i[IDX_W-1:0])) ? ST_DATA :
            (check_st[i] && deny[i]) ? ST_FREE : ST_AR;
        uncached_next[i] = check_st[i] ? (!deny[i] && unc_now[i]) : uncached_reg[i];
        if (presented[i]) begin
          crit_next[i] = crit_reg[i];
        end
      end

      reclaim_next[i] = ((state_next[i*ST_W+:ST_W] == ST_AR) ||
                         (state_next[i*ST_W+:ST_W] == ST_DATA)) &&
          !demand_next[i] && !rbeat_next[i] && (drain_next[i*DRAIN_W+:DRAIN_W] <= DRAIN_ROOM);
    end

    lock_next = ar_valid && !m_axi_arready;
    lock_idx_next = ar_sel;
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= {MSHR_COUNT * ST_W{1'b0}};
      demand_reg <= {MSHR_COUNT{1'b0}};
      stale_reg <= {MSHR_COUNT{1'b0}};
      uncached_reg <= {MSHR_COUNT{1'b0}};
      slot_reg <= {MSHR_COUNT{1'b0}};
      err_reg <= {MSHR_COUNT{1'b0}};
      beat_reg <= {MSHR_COUNT{1'b0}};
      hold_reg <= {MSHR_COUNT{1'b0}};
      to_buffer_reg <= {MSHR_COUNT{1'b0}};
      entry_reg <= {MSHR_COUNT * PB_ENTRY_W{1'b0}};
      rbeat_reg <= {MSHR_COUNT{1'b0}};
      rboth_reg <= {MSHR_COUNT{1'b0}};
      gen_reg <= {MSHR_COUNT * GEN_W{1'b0}};
      reclaim_reg <= {MSHR_COUNT{1'b0}};
      drain_reg <= {MSHR_COUNT * DRAIN_W{1'b0}};
      way_reg <= {MSHR_COUNT * WAY_W{1'b0}};
      set_reg <= {MSHR_COUNT * SET_W{1'b0}};
      crit_reg <= {MSHR_COUNT{1'b0}};
      lock_reg <= 1'b0;
      lock_idx_reg <= {IDX_W{1'b0}};
    end else begin
      state_reg <= state_next;
      demand_reg <= demand_next;
      stale_reg <= stale_next;
      uncached_reg <= uncached_next;
      slot_reg <= slot_next;
      err_reg <= err_next;
      beat_reg <= beat_next;
      hold_reg <= hold_next;
      to_buffer_reg <= to_buffer_next;
      entry_reg <= entry_next;
      rbeat_reg <= rbeat_next;
      rboth_reg <= rboth_next;
      gen_reg <= gen_next;
      reclaim_reg <= reclaim_next;
      drain_reg <= drain_next;
      way_reg <= way_next;
      set_reg <= set_next;
      crit_reg <= crit_next;
      lock_reg <= lock_next;
      lock_idx_reg <= lock_idx_next;
    end
  end

  // Line addresses are matched only while an MSHR is live, so they need no reset
  always @(posedge clk) begin
    line_reg <= line_next;
  end

  // PREFETCH ORIGIN
  wire [MSHR_COUNT-1:0] origin_reg;
  wire [MSHR_COUNT-1:0] untouched_reg;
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
  wire [MSHR_COUNT-1:0] rearm_demand = ({{(MSHR_COUNT - 1) {1'b0}}, rearm_lo} << match_lo_idx) |
      ({{(MSHR_COUNT - 1) {1'b0}}, rearm_hi} << match_hi_idx);

  always @(posedge clk) begin
    if (rst) begin
      lk_alloc_reg <= {MSHR_COUNT{1'b0}};
      lk_merged_reg <= {MSHR_COUNT{1'b0}};
    end else begin
      lk_alloc_reg <= alloc_lo_mask | alloc_hi_mask | (rearm_demand & (data_st | done_st));
      lk_merged_reg <= merge_mask | (rearm_demand & (ar_st | check_st));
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
      if (take_lo && (take_lo_idx == i[IDX_W-1:0])) begin
        marked_next[i] = marks_lo[victim_lo];
      end else if (take_hi && (take_hi_idx == i[IDX_W-1:0])) begin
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

  // STATUS
  assign mshr_live = live;
  assign mshr_busy = busy;
  assign mshr_prefetch = live & ~demand_reg;
  assign mshr_stale = live & stale_reg;
  // A block left without an MSHR also wakes when one becomes reclaimable
  assign any_freed = (|((done_st & hold_reg) | deny | (reclaim_next & ~reclaim_reg))) ||
      mv_release;
  assign move_live = mv_live;

  genvar g;
  generate
    for (g = 0; g < MSHR_COUNT; g = g + 1) begin : g_done
      assign done_error[g] = wr_fire && !wr_first && wr_err_all && !wr_stale &&
          (head_id == g[IDX_W-1:0]);
    end
  endgenerate

  // UNCACHED LINE BUFFERS
  wire [1:0] uc_pending_reg;
  wire [1:0] uc_valid_reg;

  dmi_miss_uncached #(
      .MSHR_COUNT(MSHR_COUNT),
      .IDX_W     (IDX_W),
      .LINE_W    (LINE_W)
  ) u_uncached (
      .clk           (clk),
      .rst           (rst),
      .fencei        (fencei),
      .check_st      (check_st),
      .deny          (deny),
      .unc_now       (unc_now),
      .slot_reg      (slot_reg),
      .line_reg      (line_reg),
      .wr_fire       (wr_fire),
      .wr_unc        (wr_unc),
      .wr_stale      (wr_stale),
      .wr_first      (wr_first),
      .head_id       (head_id),
      .head_err      (head_err),
      .fill_half     (fill_half),
      .fill_data     (fill_data),
      .uc_clear      (uc_clear),
      .uc_consume    (uc_consume),
      .uc_pending_reg(uc_pending_reg),
      .uc_valid_reg  (uc_valid_reg),
      .uc_line_reg   (uc_line),
      .uc_data_reg   (uc_data)
  );

  assign uc_valid = uc_valid_reg;

  // The record's state, low line bits and pending flags are for the checkers
  wire unused_record = |{mv_done, mv_line_reg[LINE_W-`DMI_TAG_W-1:0], uc_pending_reg};

  // Only the beat count tracks a burst, so RLAST is not used
  wire unused_rlast = m_axi_rlast;

  // SLVERR and DECERR both have bit 1 set
  wire unused_rresp = m_axi_rresp[0];

endmodule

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
    parameter PB_ENTRY_W = 4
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

    // PROTECTION OF THE PREVIOUS CYCLE'S LOOKUP LINES
    input wire [1:0] prot_deny,
    input wire [1:0] prot_uncached,

    // HIT TOUCHES
    input wire [             1:0] touch_valid,
    input wire [2*`DMI_SET_W-1:0] touch_set,
    input wire [2*`DMI_WAY_W-1:0] touch_way,

    // PREFETCH ALLOCATION
    input  wire                  pf_valid,
    input  wire [    LINE_W-1:0] pf_line,
    input  wire [`DMI_SET_W-1:0] pf_set,
    input  wire                  pf_crit,
    output wire                  pf_accept,
    output wire                  pf_match,
    output wire                  pf_done,
    output wire [           1:0] pf_late,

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
    output wire                       fill_move,

    // PREFETCH BUFFER
    input  wire                        pb_probe_hit,
    input  wire                        pb_room,
    input  wire [      PB_ENTRY_W-1:0] pb_victim,
    output wire                        pb_alloc,
    output wire [        PB_LINES-1:0] pb_held,
    input  wire [        PB_LINES-1:0] pb_protect,
    input  wire                        pb_use_any,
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
  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam ST_W = 3;
  localparam BEAT_W = IDX_W + 1 + `DMI_AXI_DATA_W;
  localparam COUNT_W = IDX_W + 1;
  localparam [COUNT_W-1:0] PF_CAP = PF_MSHR_CAP;
  localparam BUFFERED = (VARIANT != 0);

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

  // MOVE RECORD
  localparam MV_FREE = 2'd0;
  localparam MV_WRITE = 2'd1;
  localparam MV_DONE = 2'd2;

  reg [1:0] mv_state_reg;
  reg [1:0] mv_state_next;
  reg mv_half_reg;  // next half to write
  reg mv_half_next;
  reg mv_hold_reg;
  reg mv_hold_next;
  reg mv_stale_reg;
  reg mv_stale_next;
  reg [LINE_W-1:0] mv_line_reg;
  reg [LINE_W-1:0] mv_line_next;
  reg [SET_W-1:0] mv_set_reg;
  reg [SET_W-1:0] mv_set_next;
  reg [WAY_W-1:0] mv_way_reg;
  reg [WAY_W-1:0] mv_way_next;
  reg [PB_ENTRY_W-1:0] mv_entry_reg;
  reg [PB_ENTRY_W-1:0] mv_entry_next;

  wire mv_live = mv_state_reg != MV_FREE;
  wire mv_writing = mv_state_reg == MV_WRITE;
  wire mv_done = mv_state_reg == MV_DONE;
  wire mv_match_lo = mv_live && (mv_line_reg == lk_line[0+:LINE_W]);
  wire mv_match_hi = mv_live && (mv_line_reg == lk_line[LINE_W+:LINE_W]);
  wire mv_match_pf = mv_live && (mv_line_reg == pf_line);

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
  reg [MSHR_COUNT-1:0] done_st;
  reg [MSHR_COUNT-1:0] deny;
  reg [MSHR_COUNT-1:0] unc_now;
  integer i;

  always @(*) begin
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      live[i] = state_reg[i*ST_W+:ST_W] != ST_FREE;
      free[i] = state_reg[i*ST_W+:ST_W] == ST_FREE;
      check_st[i] = state_reg[i*ST_W+:ST_W] == ST_CHECK;
      ar_st[i] = state_reg[i*ST_W+:ST_W] == ST_AR;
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

  always @(*) begin
    match_lo_idx = {IDX_W{1'b0}};
    match_hi_idx = {IDX_W{1'b0}};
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
    end
  end

  // WAYS HELD BY LIVE MSHRS
  reg [WAYS-1:0] held_lo;
  reg [WAYS-1:0] held_hi;
  reg [WAYS-1:0] held_pf;

  always @(*) begin
    held_lo = {WAYS{1'b0}};
    held_hi = {WAYS{1'b0}};
    held_pf = {WAYS{1'b0}};
    if (mv_live) begin
      if (mv_set_reg == lk_set[0+:SET_W]) begin
        held_lo[mv_way_reg] = 1'b1;
      end
      if (mv_set_reg == lk_set[SET_W+:SET_W]) begin
        held_hi[mv_way_reg] = 1'b1;
      end
      if (mv_set_reg == pf_set) begin
        held_pf[mv_way_reg] = 1'b1;
      end
    end
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      if (live[i] && !uncached_reg[i] && !to_buffer_reg[i]) begin
        if (set_reg[i*SET_W+:SET_W] == lk_set[0+:SET_W]) begin
          held_lo[way_reg[i*WAY_W+:WAY_W]] = 1'b1;
        end
        if (set_reg[i*SET_W+:SET_W] == lk_set[SET_W+:SET_W]) begin
          held_hi[way_reg[i*WAY_W+:WAY_W]] = 1'b1;
        end
        if (set_reg[i*SET_W+:SET_W] == pf_set) begin
          held_pf[way_reg[i*WAY_W+:WAY_W]] = 1'b1;
        end
      end
    end
  end

  // FREE MSHRS
  reg [  IDX_W-1:0] first_free;
  reg [  IDX_W-1:0] last_free;
  reg [COUNT_W-1:0] pf_count;

  always @(*) begin
    first_free = {IDX_W{1'b0}};
    last_free  = {IDX_W{1'b0}};
    pf_count   = {COUNT_W{1'b0}};
    for (i = MSHR_COUNT - 1; i >= 0; i = i - 1) begin
      if (free[i]) begin
        first_free = i[IDX_W-1:0];
      end
    end
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      if (free[i]) begin
        last_free = i[IDX_W-1:0];
      end
      if (live[i] && !demand_reg[i]) begin
        pf_count = pf_count + 1'b1;
      end
    end
  end

  wire free_any = |free;
  wire free_two = free_any && (first_free != last_free);

  // VICTIM CHOICE
  wire [2:0] tree_lo;
  wire [2:0] tree_hi;
  wire [2:0] tree_pf;

  function [WAY_W-1:0] pick;
    input [2:0] tree;
    input [WAYS-1:0] avail;
    reg go_right;
    begin
      go_right = tree[0] ? (avail[2] || avail[3]) : !(avail[0] || avail[1]);
      if (go_right) begin
        pick = (tree[2] ? avail[3] : !avail[2]) ? 2'd3 : 2'd2;
      end else begin
        pick = (tree[1] ? avail[1] : !avail[0]) ? 2'd1 : 2'd0;
      end
    end
  endfunction

  function two_or_more;
    input [WAYS-1:0] avail;
    begin
      two_or_more = (avail[0] && (avail[1] || avail[2] || avail[3])) ||
          (avail[1] && (avail[2] || avail[3])) || (avail[2] && avail[3]);
    end
  endfunction

  wire [WAY_W-1:0] victim_lo = pick(tree_lo, ~held_lo);
  wire [WAY_W-1:0] victim_hi = pick(tree_hi, ~held_hi);
  wire [WAY_W-1:0] victim_pf = pick(tree_pf, ~held_pf);

  // DEMAND ALLOCATION AND MERGE
  wire want_lo = lk_fire && lk_need[0] && !(|match_lo) && !mv_match_lo;
  wire want_hi = lk_fire && lk_need[1] && !(|match_hi) && !mv_match_hi;
  wire alloc_lo = want_lo && free_any && !(&held_lo);
  wire alloc_hi = want_hi && !(&held_hi) && (alloc_lo ? free_two : free_any);
  wire [IDX_W-1:0] alloc_lo_idx = first_free;
  wire [IDX_W-1:0] alloc_hi_idx = alloc_lo ? last_free : first_free;
  wire [1:0] wait_free_now = {
    mv_match_hi || (|(match_hi & (stale_reg | done_st))),
    mv_match_lo || (|(match_lo & (stale_reg | done_st)))
  };
  wire [1:0] own_now = lk_need & {|match_hi, |match_lo} & ~wait_free_now;

  assign lk_match = {mv_match_hi || (|match_hi), mv_match_lo || (|match_lo)};
  assign lk_move = {mv_match_hi, mv_match_lo};
  assign lk_wait_free = wait_free_now;
  assign lk_alloc = {alloc_hi, alloc_lo};
  assign lk_merge = {
    own_now[1] && !(|(match_hi & demand_reg)), own_now[0] && !(|(match_lo & demand_reg))
  };
  assign lk_idx = {alloc_hi ? alloc_hi_idx : match_hi_idx, alloc_lo ? alloc_lo_idx : match_lo_idx};

  // ABANDON REGISTER
  // The abandon comes late from a redirect, so it is registered and the
  // MSHRs convert one cycle later against the cap of that cycle. A prefetch
  // waits in the conversion cycle to keep the cap.
  reg abandon_reg;
  reg [MSHR_COUNT-1:0] abandon_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      abandon_reg <= 1'b0;
      abandon_mask_reg <= {MSHR_COUNT{1'b0}};
    end else begin
      abandon_reg <= abandon_valid;
      abandon_mask_reg <= abandon_mask;
    end
  end

  // PREFETCH ALLOCATION
  // A prefetch takes the second PLRU port, so it waits for any cycle with a
  // demand lookup or a hit on the second line. In variant B the line goes to
  // a buffer line that no record holds, and it waits for any buffer use.
  wire pf_room = free_any && (pf_count < PF_CAP) && (BUFFERED ? pb_room : two_or_more(~held_pf));
  assign pf_match = (|match_pf) || mv_match_pf || (BUFFERED && pb_probe_hit);
  assign pf_accept = pf_valid && !rst && !lk_fire && !touch_valid[1] && !pb_use_any && !fencei &&
      !abandon_reg && !pf_match && pf_room;
  assign pb_alloc = BUFFERED && pf_accept;

  // BUFFER LINES HELD BY RECORDS
  reg [PB_LINES-1:0] held_buffer;

  always @(*) begin
    held_buffer = {PB_LINES{1'b0}};
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      if (live[i] && to_buffer_reg[i]) begin
        held_buffer[entry_reg[i*PB_ENTRY_W+:PB_ENTRY_W]] = 1'b1;
      end
    end
    if (mv_live) begin
      held_buffer[mv_entry_reg] = 1'b1;
    end
  end

  assign pb_held = held_buffer;

  // MOVE START
  // A move is an allocation, so it needs the conditions of one and the
  // buffer line must not be the victim of a prefetch refill.
  wire [PB_ENTRY_W-1:0] mv_req_lo = mv_req_entry[0+:PB_ENTRY_W];
  wire [PB_ENTRY_W-1:0] mv_req_hi = mv_req_entry[PB_ENTRY_W+:PB_ENTRY_W];
  wire mv_open = BUFFERED && !rst && !fencei && !mv_live;
  wire mv_start_lo = mv_open && mv_req[0] && !(&held_lo) && !(|match_lo) && !held_buffer[mv_req_lo];
  wire mv_start_hi = mv_open && mv_req[1] && !mv_start_lo && !(&held_hi) && !(|match_hi) &&
      !held_buffer[mv_req_hi];

  assign mv_start = mv_start_lo || mv_start_hi;

  // PLRU
  dmi_ic_plru u_plru (
      .clk(clk),
      .rst(rst),
      .rd_set_a(lk_set[0+:SET_W]),
      .rd_set_b(lk_set[SET_W+:SET_W]),
      .rd_set_c(pf_set),
      .rd_tree_a(tree_lo),
      .rd_tree_b(tree_hi),
      .rd_tree_c(tree_pf),
      .upd_a_valid(alloc_lo || touch_valid[0] || mv_start_lo),
      .upd_a_set(alloc_lo || mv_start_lo ? lk_set[0+:SET_W] : touch_set[0+:SET_W]),
      .upd_a_way(alloc_lo || mv_start_lo ? victim_lo : touch_way[0+:WAY_W]),
      .upd_b_valid(alloc_hi || touch_valid[1] || mv_start_hi || (pf_accept && !BUFFERED)),
      .upd_b_set(alloc_hi || mv_start_hi ? lk_set[SET_W+:SET_W] :
                 touch_valid[1] ? touch_set[SET_W+:SET_W] : pf_set),
      .upd_b_way(alloc_hi || mv_start_hi ? victim_hi :
                 touch_valid[1] ? touch_way[WAY_W+:WAY_W] : victim_pf)
  );

  // ABANDONED DEMAND BECOMES PREFETCH WITHIN THE CAP
  wire [MSHR_COUNT-1:0] convert_want = {MSHR_COUNT{abandon_reg}} & abandon_mask_reg & busy & demand_reg;
  wire [COUNT_W-1:0] convert_room = (pf_count < PF_CAP) ? PF_CAP - pf_count : {COUNT_W{1'b0}};

  // Candidates up to and including each MSHR, as a prefix sum in log2(MSHR_COUNT) steps
  reg [MSHR_COUNT*COUNT_W-1:0] want_prefix;
  reg [MSHR_COUNT*COUNT_W-1:0] want_step;
  reg [MSHR_COUNT-1:0] convert;
  integer span;

  always @(*) begin
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      want_prefix[i*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, convert_want[i]};
    end
    for (span = 1; span < MSHR_COUNT; span = span * 2) begin
      want_step = want_prefix;
      for (i = span; i < MSHR_COUNT; i = i + 1) begin
        want_step[i*COUNT_W+:COUNT_W] = want_prefix[i*COUNT_W+:COUNT_W] +
            want_prefix[(i-span)*COUNT_W+:COUNT_W];
      end
      want_prefix = want_step;
    end
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      convert[i] = convert_want[i] && (want_prefix[i*COUNT_W+:COUNT_W] <= convert_room);
    end
  end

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

  wire [IDX_W-1:0] ar_sel = lock_reg ? lock_idx_reg : any_demand ? pick_demand : pick_prefetch;
  wire ar_valid = !rst && (lock_reg || (|eligible));
  wire ar_fire = ar_valid && m_axi_arready;

  assign m_axi_arvalid = ar_valid;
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
  wire r_fire = m_axi_rvalid && m_axi_rready;

  assign m_axi_rready = !rst && !beat_full;

  // REFILL WRITE
  wire [IDX_W-1:0] head_id = head_beat[BEAT_W-1-:IDX_W];
  wire head_err = head_beat[`DMI_AXI_DATA_W];
  wire wr_stale = stale_reg[head_id];
  wire wr_unc = uncached_reg[head_id];
  wire wr_buf = head_valid && !wr_stale && to_buffer_reg[head_id];
  wire wr_macro = head_valid && !wr_stale && !wr_unc && !to_buffer_reg[head_id];
  wire wr_first = !beat_reg[head_id];
  wire wr_err_all = err_reg[head_id] || head_err;
  wire [PB_ENTRY_W-1:0] wr_entry = entry_reg[head_id*PB_ENTRY_W+:PB_ENTRY_W];

  // The first beat of a buffer refill clears the line's valid bit, so it
  // waits while a packet that takes that line waits for predecode.
  wire wr_fire = head_valid && !(wr_macro && write_block) &&
      !(wr_buf && wr_first && pb_protect[wr_entry]);
  wire beat_macro = wr_fire && wr_macro;

  // MOVE WRITES
  // A move write takes the port after a redirect read and an L1I beat.
  wire mv_go = mv_writing && !mv_stale_reg && !write_block && !(head_valid && wr_macro);
  wire mv_step = mv_writing && (mv_stale_reg || mv_go);

  // The buffer line is cleared as the record frees, not at the second write,
  // so that a block whose F0 read came before the L1I valid bit still finds
  // the line in the buffer. The clear waits while a packet that takes the
  // line waits for predecode.
  wire mv_release = mv_done && mv_hold_reg && (mv_stale_reg || !pb_protect[mv_entry_reg]);

  // A beat with an error response writes no data, but the first beat still
  // takes the port to retag the victim and clear its valid bit.
  assign fill_busy = beat_macro || mv_go;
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
  assign mv_clear = mv_release && !mv_stale_reg;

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
      .push_data ({m_axi_rid[IDX_W-1:0], m_axi_rresp[1], m_axi_rdata}),
      .full      (beat_full),
      .pop       (wr_fire),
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

    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      // protection check one cycle after a demand allocation
      if (check_st[i]) begin
        state_next[i*ST_W+:ST_W] = deny[i] ? ST_FREE : ST_AR;
        uncached_next[i] = !deny[i] && unc_now[i];
      end

      if (ar_fire && (ar_sel == i[IDX_W-1:0])) begin
        state_next[i*ST_W+:ST_W] = ST_DATA;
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

      if (fencei && live[i]) begin
        stale_next[i] = 1'b1;
      end

      if ((alloc_lo && (alloc_lo_idx == i[IDX_W-1:0])) ||
          (alloc_hi && (alloc_hi_idx == i[IDX_W-1:0]))) begin
        state_next[i*ST_W+:ST_W] = ST_CHECK;
        if (alloc_lo && (alloc_lo_idx == i[IDX_W-1:0])) begin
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
        stale_next[i] = 1'b0;
        uncached_next[i] = 1'b0;
        err_next[i] = 1'b0;
        beat_next[i] = 1'b0;
        hold_next[i] = 1'b0;
        to_buffer_next[i] = 1'b0;
      end

      if (pf_accept && (first_free == i[IDX_W-1:0])) begin
        state_next[i*ST_W+:ST_W] = ST_AR;
        line_next[i*LINE_W+:LINE_W] = pf_line;
        set_next[i*SET_W+:SET_W] = pf_set;
        way_next[i*WAY_W+:WAY_W] = victim_pf;
        crit_next[i] = pf_crit;
        slot_next[i] = 1'b0;
        demand_next[i] = 1'b0;
        stale_next[i] = 1'b0;
        uncached_next[i] = 1'b0;
        err_next[i] = 1'b0;
        beat_next[i] = 1'b0;
        hold_next[i] = 1'b0;
        to_buffer_next[i] = BUFFERED;
        entry_next[i*PB_ENTRY_W+:PB_ENTRY_W] = pb_victim;
      end
    end

    lock_next = ar_valid && !m_axi_arready;
    lock_idx_next = ar_sel;
  end

  // MOVE NEXT STATE
  always @(*) begin
    mv_state_next = mv_state_reg;
    mv_half_next  = mv_half_reg;
    mv_hold_next  = mv_hold_reg;
    mv_stale_next = mv_stale_reg || (fencei && mv_live);
    mv_line_next  = mv_line_reg;
    mv_set_next   = mv_set_reg;
    mv_way_next   = mv_way_reg;
    mv_entry_next = mv_entry_reg;

    if (mv_step) begin
      mv_half_next = 1'b1;
      if (mv_half_reg) begin
        mv_state_next = MV_DONE;
        mv_hold_next  = 1'b0;
      end
    end

    if (mv_done) begin
      if (mv_release) begin
        mv_state_next = MV_FREE;
      end
      mv_hold_next = 1'b1;
    end

    if (mv_start) begin
      mv_state_next = MV_WRITE;
      mv_half_next  = 1'b0;
      mv_hold_next  = 1'b0;
      mv_stale_next = 1'b0;
      mv_line_next  = mv_start_lo ? lk_line[0+:LINE_W] : lk_line[LINE_W+:LINE_W];
      mv_set_next   = mv_start_lo ? lk_set[0+:SET_W] : lk_set[SET_W+:SET_W];
      mv_way_next   = mv_start_lo ? victim_lo : victim_hi;
      mv_entry_next = mv_start_lo ? mv_req_lo : mv_req_hi;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mv_state_reg <= MV_FREE;
      mv_half_reg  <= 1'b0;
      mv_hold_reg  <= 1'b0;
      mv_stale_reg <= 1'b0;
      mv_set_reg   <= {SET_W{1'b0}};
      mv_way_reg   <= {WAY_W{1'b0}};
      mv_entry_reg <= {PB_ENTRY_W{1'b0}};
    end else begin
      mv_state_reg <= mv_state_next;
      mv_half_reg  <= mv_half_next;
      mv_hold_reg  <= mv_hold_next;
      mv_stale_reg <= mv_stale_next;
      mv_set_reg   <= mv_set_next;
      mv_way_reg   <= mv_way_next;
      mv_entry_reg <= mv_entry_next;
    end
  end

  // The moved line is matched only while the record is live
  always @(posedge clk) begin
    mv_line_reg <= mv_line_next;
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
  // Origin is set for an MSHR that the engine allocated, so that completions
  // leave out converted demand misses. Untouched clears at the first demand
  // merge and stays clear through a later conversion, so such a line is late
  // once and filled unmarked.
  reg [MSHR_COUNT-1:0] origin_reg;
  reg [MSHR_COUNT-1:0] untouched_reg;
  reg [MSHR_COUNT-1:0] untouched_next;
  reg [MSHR_COUNT-1:0] merge_now;

  always @(*) begin
    untouched_next = untouched_reg;
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      merge_now[i] = lk_fire && ((own_now[0] && match_lo[i]) || (own_now[1] && match_hi[i]));
      if (merge_now[i]) begin
        untouched_next[i] = 1'b0;
      end
      if (pf_accept && (first_free == i[IDX_W-1:0])) begin
        untouched_next[i] = 1'b1;
      end else if ((alloc_lo && (alloc_lo_idx == i[IDX_W-1:0])) ||
                   (alloc_hi && (alloc_hi_idx == i[IDX_W-1:0]))) begin
        untouched_next[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      origin_reg <= {MSHR_COUNT{1'b0}};
      untouched_reg <= {MSHR_COUNT{1'b0}};
    end else begin
      untouched_reg <= untouched_next;
      for (i = 0; i < MSHR_COUNT; i = i + 1) begin
        if (pf_accept && (first_free == i[IDX_W-1:0])) begin
          origin_reg[i] <= 1'b1;
        end else if ((alloc_lo && (alloc_lo_idx == i[IDX_W-1:0])) ||
                     (alloc_hi && (alloc_hi_idx == i[IDX_W-1:0]))) begin
          origin_reg[i] <= 1'b0;
        end
      end
    end
  end

  assign pf_done = wr_fire && !wr_first && origin_reg[head_id];

  // A buffer line that a demand merged into was counted late, so it arrives used
  assign pb_wr_used = !untouched_next[head_id];

  // A late prefetch is the first demand merge into an MSHR that the engine allocated
  assign pf_late = lk_merge & {|(match_hi & untouched_reg), |(match_lo & untouched_reg)};
  assign fill_prefetch = untouched_next[head_id];

  // STATUS
  assign mshr_live = live;
  assign mshr_busy = busy;
  assign mshr_prefetch = live & ~demand_reg;
  assign mshr_stale = live & stale_reg;
  assign any_freed = (|((done_st & hold_reg) | deny)) || mv_release;
  assign move_live = mv_live;

  genvar g;
  generate
    for (g = 0; g < MSHR_COUNT; g = g + 1) begin : g_done
      assign done_error[g] = wr_fire && !wr_first && wr_err_all && !wr_stale &&
          (head_id == g[IDX_W-1:0]);
    end
  endgenerate

  // UNCACHED LINE BUFFERS
  reg [         1:0] uc_pending_reg;
  reg [         1:0] uc_valid_reg;
  reg [         1:0] uc_err_reg;
  reg [ 2*IDX_W-1:0] uc_owner_reg;
  reg [2*LINE_W-1:0] uc_line_reg;
  reg [4*HALF_W-1:0] uc_data_reg;
  reg [         1:0] uc_bind;
  reg [ 2*IDX_W-1:0] uc_bind_idx;

  always @(*) begin
    uc_bind = 2'b00;
    uc_bind_idx = {2 * IDX_W{1'b0}};
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      if (check_st[i] && !deny[i] && unc_now[i]) begin
        uc_bind[slot_reg[i]] = 1'b1;
        uc_bind_idx[slot_reg[i]*IDX_W+:IDX_W] = i[IDX_W-1:0];
      end
    end
  end

  wire uc_slot = slot_reg[head_id];
  wire uc_write = wr_fire && wr_unc && !wr_stale && uc_pending_reg[uc_slot] &&
      (uc_owner_reg[uc_slot*IDX_W+:IDX_W] == head_id);
  integer k;

  always @(posedge clk) begin
    if (rst) begin
      uc_pending_reg <= 2'b00;
      uc_valid_reg <= 2'b00;
      uc_err_reg <= 2'b00;
      uc_owner_reg <= {2 * IDX_W{1'b0}};
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        if (uc_clear || uc_consume[k] || fencei) begin
          uc_pending_reg[k] <= 1'b0;
          uc_valid_reg[k]   <= 1'b0;
        end else if (uc_bind[k]) begin
          uc_pending_reg[k] <= 1'b1;
          uc_valid_reg[k] <= 1'b0;
          uc_err_reg[k] <= 1'b0;
          uc_owner_reg[k*IDX_W+:IDX_W] <= uc_bind_idx[k*IDX_W+:IDX_W];
        end else if (uc_write && (uc_slot == k[0])) begin
          uc_err_reg[k] <= uc_err_reg[k] || head_err;
          if (!wr_first) begin
            uc_pending_reg[k] <= 1'b0;
            uc_valid_reg[k]   <= !(uc_err_reg[k] || head_err);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      if (uc_bind[k]) begin
        uc_line_reg[k*LINE_W+:LINE_W] <= line_reg[uc_bind_idx[k*IDX_W+:IDX_W]*LINE_W+:LINE_W];
      end
      if (uc_write && (uc_slot == k[0])) begin
        uc_data_reg[(2*k+fill_half)*HALF_W+:HALF_W] <= fill_data;
      end
    end
  end

  assign uc_valid = uc_valid_reg;
  assign uc_line  = uc_line_reg;
  assign uc_data  = uc_data_reg;

  // Only the beat count tracks a burst, so RLAST is not used
  wire unused_rlast = m_axi_rlast;

  // SLVERR and DECERR both have bit 1 set
  wire unused_rresp = m_axi_rresp[0];

endmodule

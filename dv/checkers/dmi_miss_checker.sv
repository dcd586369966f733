`include "dmi_defs.vh"

module dmi_miss_checker #(
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter IDX_W = 4,
    parameter LINE_W = 50,
    parameter PB_LINES = 16,
    parameter PB_ENTRY_W = 4,
    parameter DRAIN_W = 3
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             fencei,
    input logic                             fencei_reg,
    input logic [         MSHR_COUNT*3-1:0] state_reg,
    input logic [    MSHR_COUNT*LINE_W-1:0] line_reg,
    input logic [MSHR_COUNT*`DMI_SET_W-1:0] set_reg,
    input logic [MSHR_COUNT*`DMI_WAY_W-1:0] way_reg,
    input logic [           MSHR_COUNT-1:0] uncached_reg,
    input logic [           MSHR_COUNT-1:0] stale_reg,
    input logic [           MSHR_COUNT-1:0] to_buffer_reg,
    input logic [MSHR_COUNT*PB_ENTRY_W-1:0] entry_reg,
    input logic                             mv_live,
    input logic [               LINE_W-1:0] mv_line_reg,
    input logic [           `DMI_SET_W-1:0] mv_set_reg,
    input logic [           `DMI_WAY_W-1:0] mv_way_reg,
    input logic [           PB_ENTRY_W-1:0] mv_entry_reg,
    input logic                             mv_start,
    input logic                             mv_clear,
    input logic                             mv_done,
    input logic                             pf_accept,
    input logic                             pb_wr_en,
    input logic                             pb_wr_set_valid,
    input logic                             fill_move,
    input logic [           MSHR_COUNT-1:0] live,
    input logic [           MSHR_COUNT-1:0] demand_reg,
    input logic [           MSHR_COUNT-1:0] convert,
    input logic                             lk_fire,
    input logic [                      1:0] lk_need,
    input logic [         2*`DMI_SET_W-1:0] lk_set,
    input logic [          `DMI_WAYS-1:0] held_lo,
    input logic [          `DMI_WAYS-1:0] held_hi,
    input logic                             rearm_lo,
    input logic                             rearm_hi,
    input logic [           MSHR_COUNT-1:0] rearm_now,
    input logic [           MSHR_COUNT-1:0] rearm_ok,
    input logic [           MSHR_COUNT-1:0] pb_cancel,
    input logic                             mv_start_pend,
    input logic [                      1:0] mv_req,
    input logic [           MSHR_COUNT-1:0] match_lo,
    input logic [           MSHR_COUNT-1:0] match_hi,
    input logic                             want_lo,
    input logic                             want_hi,
    input logic                             abandon_valid,
    input logic [           MSHR_COUNT-1:0] abandon_mask,
    input logic                             alloc_lo,
    input logic                             alloc_hi,
    input logic [                IDX_W-1:0] alloc_lo_idx,
    input logic [                IDX_W-1:0] alloc_hi_idx,
    input logic [           MSHR_COUNT-1:0] free,
    input logic [           MSHR_COUNT-1:0] rec_avail,
    input logic [           MSHR_COUNT-1:0] reclaim_now,
    input logic                             pf_take,
    input logic                             lk_drop,
    input logic [           MSHR_COUNT-1:0] lk_alloc_reg,
    input logic [           MSHR_COUNT-1:0] lk_merged_reg,
    input logic [           MSHR_COUNT-1:0] dropping,
    input logic [   MSHR_COUNT*DRAIN_W-1:0] drain_reg,
    input logic [           MSHR_COUNT-1:0] reclaim_reg,
    input logic [           MSHR_COUNT-1:0] beat_reg,
    input logic                             drop_pop,
    input logic                             wr_fire,
    input logic                             head_valid,
    input logic [                IDX_W-1:0] head_id,
    input logic [         MSHR_COUNT*2-1:0] gen_reg,
    input logic                             fill_data_we,
    input logic                             fill_tag_we,
    input logic [           MSHR_COUNT-1:0] done_error,
    input logic                             pf_done,
    input logic                             lock_reg,
    input logic                             beat_full,
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic [        `DMI_AXI_ID_W-1:0] m_axi_arid,
    input logic [      `DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                      3:0] m_axi_arcache,
    input logic                             m_axi_rvalid,
    input logic                             m_axi_rready,
    input logic [        `DMI_AXI_ID_W-1:0] m_axi_rid,
    input logic                             m_axi_rlast,
    input logic                             fill_valid_set,
    input logic [                IDX_W-1:0] fill_id,
    input logic [             2*LINE_W-1:0] lk_line,
    input logic [               LINE_W-1:0] pf_line,
    input logic [           `DMI_SET_W-1:0] pf_set,
    input logic [           `DMI_WAY_W-1:0] victim_lo,
    input logic [           `DMI_WAY_W-1:0] victim_hi,
    input logic [           `DMI_WAY_W-1:0] victim_pf,
    input logic [                IDX_W-1:0] pf_idx,
    input logic                             pf_yield,
    input logic                             take_lo,
    input logic                             take_hi,
    input logic [                IDX_W-1:0] take_lo_idx,
    input logic [                IDX_W-1:0] take_hi_idx,
    input logic [           MSHR_COUNT-1:0] take_lo_mask,
    input logic [           MSHR_COUNT-1:0] take_hi_mask,
    input logic                             uc_clear,
    input logic [                      1:0] uc_consume,
    input logic [                      1:0] uc_pending_reg,
    input logic [                      1:0] uc_valid_reg
);

  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_AR = 3'd2;
  localparam [2:0] ST_DATA = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  // OWNERSHIP
  // The move record takes part in every check like an MSHR
  function automatic bit duplicate_line();
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (live[i] && mv_live && line_reg[i*LINE_W+:LINE_W] == mv_line_reg) return 1'b1;
      for (int j = i + 1; j < MSHR_COUNT; j++)
      if (live[i] && live[j] && line_reg[i*LINE_W+:LINE_W] == line_reg[j*LINE_W+:LINE_W])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A stale MSHR never writes again, so only the others hold a way
  function automatic bit fills_way(int i);
    return live[i] && !stale_reg[i] && !uncached_reg[i] && !to_buffer_reg[i];
  endfunction

  function automatic bit duplicate_way();
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (fills_way(i) && mv_live && set_reg[i*`DMI_SET_W+:`DMI_SET_W] == mv_set_reg &&
          way_reg[i*`DMI_WAY_W+:`DMI_WAY_W] == mv_way_reg)
        return 1'b1;
      for (int j = i + 1; j < MSHR_COUNT; j++)
      if (fills_way(i) && fills_way(j) &&
            set_reg[i*`DMI_SET_W+:`DMI_SET_W] == set_reg[j*`DMI_SET_W+:`DMI_SET_W] &&
            way_reg[i*`DMI_WAY_W+:`DMI_WAY_W] == way_reg[j*`DMI_WAY_W+:`DMI_WAY_W])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit duplicate_buffer_line();
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (live[i] && !stale_reg[i] && to_buffer_reg[i] && mv_live &&
          entry_reg[i*PB_ENTRY_W+:PB_ENTRY_W] == mv_entry_reg)
        return 1'b1;
      for (int j = i + 1; j < MSHR_COUNT; j++)
      if (live[i] && live[j] && !stale_reg[i] && !stale_reg[j] && to_buffer_reg[i] && to_buffer_reg[j] &&
            entry_reg[i*PB_ENTRY_W+:PB_ENTRY_W] == entry_reg[j*PB_ENTRY_W+:PB_ENTRY_W])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  assert property (@(posedge clk) disable iff (rst) !duplicate_buffer_line())
  else $error("two records hold one prefetch buffer line");

  assert property (@(posedge clk) disable iff (rst) !(mv_start && pf_accept))
  else $error("move and prefetch allocated in one cycle");

  assert property (@(posedge clk) disable iff (rst) !duplicate_line())
  else $error("two MSHRs hold one line");

  assert property (@(posedge clk) disable iff (rst) !duplicate_way())
  else $error("two MSHRs fill one way of a set");

  // STALE RECORDS: they hold no way, and every other live record holds its own
  function automatic logic [`DMI_WAYS-1:0] held_in(logic [`DMI_SET_W-1:0] set);
    logic [`DMI_WAYS-1:0] held = '0;
    if (mv_live && mv_set_reg == set) held[mv_way_reg] = 1'b1;
    for (int i = 0; i < MSHR_COUNT; i++)
    if (fills_way(i) && set_reg[i*`DMI_SET_W+:`DMI_SET_W] == set)
      held[way_reg[i*`DMI_WAY_W+:`DMI_WAY_W]] = 1'b1;
    return held;
  endfunction

  assert property (@(posedge clk) disable iff (rst)
                   held_lo == held_in(lk_set[0+:`DMI_SET_W]) &&
                   held_hi == held_in(lk_set[`DMI_SET_W+:`DMI_SET_W]))
  else $error("held ways differ from the live records that are not stale");

  // A lookup that finds a stale MSHR of its line with a way to give and drain
  // room re-arms it instead of waiting
  assert property (@(posedge clk) disable iff (rst)
                   lk_fire && lk_need[0] && (|(match_lo & rearm_ok)) && !(&held_lo) |-> rearm_lo)
  else $error("lookup waited for a stale MSHR that it could re-arm");
  assert property (@(posedge clk) disable iff (rst)
                   lk_fire && lk_need[1] && (|(match_hi & rearm_ok)) && !(&held_hi) |-> rearm_hi)
  else $error("lookup waited for a stale MSHR that it could re-arm");

  // A demand re-arm competes for the AR channel in the next cycle, or has its
  // stale AR accepted by then
  for (genvar g = 0; g < MSHR_COUNT; g++) begin : g_rearm
    assert property (@(posedge clk) disable iff (rst)
                     rearm_now[g] && !fencei_reg |=> live[g] && !stale_reg[g] &&
                     (state_reg[g*3+:3] inside {3'd1, 3'd2, ST_DATA}))
    else $error("re-armed MSHR %0d not presenting or owning its AR", g);
  end

  cover property (@(posedge clk) disable iff (rst) rearm_lo || rearm_hi);
  cover property (@(posedge clk) disable iff (rst) |(rearm_now & ~{MSHR_COUNT{rearm_lo || rearm_hi}}));

  // PREFETCH CAP AND DEMAND RESERVE
  // An abandoned demand MSHR joins the prefetch class even past the cap, so
  // the cap holds for the MSHRs that the engine allocated and still owns.
  logic [MSHR_COUNT-1:0] converted;

  always @(posedge clk) begin
    if (rst) begin
      converted <= '0;
    end else begin
      converted <= live & (converted | convert) & ~reclaim_now & ~rearm_now;
    end
  end

  function automatic int engine_count();
    int count = 0;
    for (int i = 0; i < MSHR_COUNT; i++) if (live[i] && !demand_reg[i] && !converted[i]) count++;
    return count;
  endfunction

  assert property (@(posedge clk) disable iff (rst) engine_count() <= PF_MSHR_CAP)
  else $error("prefetch MSHRs above the cap");

  // RECLAIM
  // A demand lookup takes prefetch-class MSHRs when too few are free, so it
  // is never left without one, whatever the prefetches and abandoned misses
  wire [1:0] wanted = {1'b0, want_lo} + {1'b0, want_hi};
  wire [MSHR_COUNT-1:0] usable = free |
      (rec_avail & ~({MSHR_COUNT{lk_need[0]}} & match_lo) & ~({MSHR_COUNT{lk_need[1]}} & match_hi));

  assert property (@(posedge clk) disable iff (rst)
                   lk_fire |-> int'(wanted) <= $countones(usable))
  else $error("a demand lookup found neither a free nor a reclaimable MSHR");

  assert property (@(posedge clk) disable iff (rst)
                   (reclaim_now & (demand_reg | ({MSHR_COUNT{lk_need[0]}} & match_lo) |
                                   ({MSHR_COUNT{lk_need[1]}} & match_hi))) == '0)
  else $error("a demand MSHR, or one the lookup matches, was reclaimed");

  cover property (@(posedge clk) disable iff (rst) |reclaim_now);

  // TAKES AND LOADED FIELDS
  // The MSHRs apply the lookup's takes per MSHR and load the line, set and
  // way of every free MSHR in every cycle, so each take must match the take
  // indices and leave the fields of its own source.
  assert property (@(posedge clk) disable iff (rst)
                   take_lo_mask == (MSHR_COUNT'(take_lo) << take_lo_idx) &&
                   take_hi_mask == (MSHR_COUNT'(take_hi) << take_hi_idx))
  else $error("per-MSHR takes differ from the take indices");

  assert property (@(posedge clk) disable iff (rst) pf_take |-> !pf_yield)
  else $error("a prefetch allocated while F2 held prefetches back");

  for (genvar g = 0; g < MSHR_COUNT; g++) begin : g_loaded
    assert property (@(posedge clk) disable iff (rst)
                     take_lo_mask[g] |=>
                     line_reg[g*LINE_W+:LINE_W] == $past(lk_line[0+:LINE_W]) &&
                     set_reg[g*`DMI_SET_W+:`DMI_SET_W] == $past(lk_set[0+:`DMI_SET_W]) &&
                     way_reg[g*`DMI_WAY_W+:`DMI_WAY_W] == $past(victim_lo))
    else $error("MSHR %0d does not hold the first lookup line it took", g);

    assert property (@(posedge clk) disable iff (rst)
                     take_hi_mask[g] && !take_lo_mask[g] |=>
                     line_reg[g*LINE_W+:LINE_W] == $past(lk_line[LINE_W+:LINE_W]) &&
                     set_reg[g*`DMI_SET_W+:`DMI_SET_W] == $past(lk_set[`DMI_SET_W+:`DMI_SET_W]) &&
                     way_reg[g*`DMI_WAY_W+:`DMI_WAY_W] == $past(victim_hi))
    else $error("MSHR %0d does not hold the second lookup line it took", g);

    assert property (@(posedge clk) disable iff (rst)
                     pf_take && pf_idx == g |=>
                     line_reg[g*LINE_W+:LINE_W] == $past(pf_line) &&
                     set_reg[g*`DMI_SET_W+:`DMI_SET_W] == $past(pf_set) &&
                     way_reg[g*`DMI_WAY_W+:`DMI_WAY_W] == $past(victim_pf))
    else $error("MSHR %0d does not hold the prefetch line it took", g);
  end

  // The MSHR next state forms the reclaim bits and drain counts ahead of the
  // demand lookup, which relies on these two
  assert property (@(posedge clk) disable iff (rst) !(lk_fire && pf_take))
  else $error("a prefetch allocated beside a demand lookup");

  assert property (@(posedge clk) disable iff (rst) (reclaim_now & rearm_now) == '0)
  else $error("an MSHR reclaimed and re-armed in one cycle");

  // DROPPED LOOKUP
  // The MSHRs that a dropped lookup allocated never present an AR and are
  // free in the next cycle, and its merges return to the prefetch class.
  assert property (@(posedge clk) disable iff (rst)
                   m_axi_arvalid |-> !dropping[m_axi_arid[IDX_W-1:0]])
  else $error("AR of an MSHR that a dropped lookup allocated");

  for (genvar d = 0; d < MSHR_COUNT; d++) begin : g_drop
    assert property (@(posedge clk) disable iff (rst)
                     lk_drop && lk_alloc_reg[d] |=> state_reg[d*3+:3] == ST_FREE)
    else $error("MSHR %0d of a dropped lookup not freed", d);
    assert property (@(posedge clk) disable iff (rst)
                     lk_drop && lk_merged_reg[d] |=> !demand_reg[d])
    else $error("merge %0d of a dropped lookup not undone", d);
  end

  cover property (@(posedge clk) disable iff (rst) |dropping);
  cover property (@(posedge clk) disable iff (rst) lk_drop && (lk_merged_reg != '0));

  // AR CHANNEL
  assert property (@(posedge clk) disable iff (rst)
                   m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arcache
  ))
  else $error("AR withdrawn or changed before ARREADY");

  assert property (@(posedge clk) disable iff (rst) lock_reg |-> m_axi_arvalid)
  else $error("AR lock without ARVALID");

  // ONE BURST PER AR
  // An ID can have older bursts outstanding only for reclaimed requests, and
  // the drain count must cover exactly their beats
  int outstanding[MSHR_COUNT];
  logic [MSHR_COUNT-1:0] first_seen;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire [IDX_W-1:0] ar_id = m_axi_arid[IDX_W-1:0];
  wire [IDX_W-1:0] r_id = m_axi_rid[IDX_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      foreach (outstanding[i]) outstanding[i] <= 0;
      first_seen <= '0;
    end else begin
      for (int i = 0; i < MSHR_COUNT; i++)
      outstanding[i] <= outstanding[i] + int'(ar_fire && ar_id == i) -
          int'(r_fire && r_id == i && first_seen[i]);
      if (r_fire) first_seen[r_id] <= !first_seen[r_id];
    end
  end

  function automatic int owed_beats(int id);
    return 2 * outstanding[id] - int'(first_seen[id]);
  endfunction

  function automatic int drain_of(int id);
    return int'(drain_reg[id*DRAIN_W+:DRAIN_W]);
  endfunction

  assert property (@(posedge clk) disable iff (rst) ar_fire |-> owed_beats(ar_id) == drain_of(ar_id))
  else $error("AR on an ID with a burst outstanding that is not being drained");

  assert property (@(posedge clk) disable iff (rst) ar_fire |-> (m_axi_arid < MSHR_COUNT))
  else $error("ARID is not an MSHR");

  // ENVIRONMENT: beats only for an outstanding AR, RLAST on the second
  assert property (@(posedge clk) disable iff (rst)
                   r_fire |-> outstanding[r_id] > 0 && (m_axi_rlast == first_seen[r_id]))
  else $error("R beat with no AR outstanding, or RLAST misplaced");

  for (genvar g = 0; g < MSHR_COUNT; g++) begin : g_mshr
    assert property (@(posedge clk) disable iff (rst) drain_of(g) <= owed_beats(g))
    else $error("ID %0d drains more beats than are outstanding", g);

    assert property (@(posedge clk) disable iff (rst)
                     owed_beats(g) > drain_of(g) |-> state_reg[g*3+:3] == ST_DATA)
    else $error("MSHR %0d left its burst before the last beat", g);

    // INVARIANTS OF THE MSHR PROOF
    // The own beats still to come are read from the MSHR's receive flags
    assert property (@(posedge clk) disable iff (rst)
                     owed_beats(g) == drain_of(g) + ((state_reg[g*3+:3] == ST_DATA) ?
                         2 - int'(u_mshr.rbeat_reg[g]) - int'(u_mshr.rboth_reg[g]) : 0))
    else $error("ID %0d owes beats that neither its drain count nor its own burst explains", g);

    assert property (@(posedge clk) disable iff (rst)
                     reclaim_reg[g] |-> state_reg[g*3+:3] inside {ST_AR, ST_DATA} &&
                     !demand_reg[g] && drain_of(g) <= 5)
    else $error("MSHR %0d is a reclaim candidate it cannot be", g);

    assert property (@(posedge clk) disable iff (rst)
                     state_reg[g*3+:3] inside {ST_CHECK, ST_AR} |-> !beat_reg[g])
    else $error("MSHR %0d wrote a beat before its AR", g);

    assert property (@(posedge clk) disable iff (rst) state_reg[g*3+:3] == ST_DONE |-> beat_reg[g])
    else $error("MSHR %0d finished without its first write", g);
  end

  assert property (@(posedge clk) disable iff (rst)
                   lock_reg |-> state_reg[m_axi_arid[IDX_W-1:0]*3+:3] == ST_AR)
  else $error("locked AR of an MSHR that is not presenting one");

  // GENERATIONS
  // Each beat carries its MSHR's two-bit request generation. The checker
  // counts re-arms without wrapping and keeps the count of every beat in the
  // buffer, so a beat written as its MSHR's own must be of the current count.
  localparam WIDE_W = 8;
  localparam SHADOW = 8;  // at least the beat buffer depth
  logic [WIDE_W-1:0] wide_gen[MSHR_COUNT];
  logic [MSHR_COUNT*2-1:0] gen_seen;
  logic [WIDE_W-1:0] beat_gen[SHADOW];
  logic [IDX_W-1:0] beat_id[SHADOW];
  logic [2:0] shadow_rd;
  logic [2:0] shadow_wr;

  function automatic logic [WIDE_W-1:0] wide_now(int id);
    return wide_gen[id] + WIDE_W'(gen_reg[id*2+:2] != gen_seen[id*2+:2]);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      foreach (wide_gen[i]) wide_gen[i] <= '0;
      shadow_rd <= '0;
      shadow_wr <= '0;
    end else begin
      for (int i = 0; i < MSHR_COUNT; i++) wide_gen[i] <= wide_now(i);
      if (r_fire) begin
        beat_gen[shadow_wr] <= wide_now(int'(r_id));
        beat_id[shadow_wr] <= r_id;
        shadow_wr <= shadow_wr + 1'b1;
      end
      if (wr_fire || drop_pop) shadow_rd <= shadow_rd + 1'b1;
    end
    gen_seen <= rst ? '0 : gen_reg;
  end

  assert property (@(posedge clk) disable iff (rst)
                   wr_fire |-> head_valid && beat_gen[shadow_rd] == wide_now(int'(head_id)))
  else $error("beat of an overtaken request written as MSHR %0d's own", head_id);

  // Every stale MSHR, a refill that a buffer use made stale included, can
  // be re-armed while its ID owes at most 5 beats and no beat of the ID waits
  // in the beat buffer
  function automatic logic beat_waiting(int id);
    for (logic [2:0] k = shadow_rd; k != shadow_wr; k++) if (int'(beat_id[k]) == id) return 1'b1;
    return 1'b0;
  endfunction

  for (genvar g = 0; g < MSHR_COUNT; g++) begin : g_rearm_ok
    assert property (@(posedge clk) disable iff (rst)
                     live[g] && stale_reg[g] && drain_reg[g*DRAIN_W+:DRAIN_W] <= 3'd5 &&
                     !beat_waiting(g) |-> rearm_ok[g])
    else $error("stale MSHR %0d with room and no waiting beat cannot be re-armed", g);
  end

  // refills that a buffer use made stale, until they are re-armed or free
  logic [MSHR_COUNT-1:0] use_stale;

  always @(posedge clk) begin
    if (rst) use_stale <= '0;
    else use_stale <= (use_stale & live & ~rearm_now & ~reclaim_now) | pb_cancel;
  end

  cover property (@(posedge clk) disable iff (rst) (rearm_now & use_stale) != '0);
  cover property (@(posedge clk) disable iff (rst)
                  (rearm_now & use_stale) != '0 && !lk_fire);

  // DRAIN: a discarded beat writes nothing and reports nothing
  assert property (@(posedge clk) disable iff (rst)
                   drop_pop |-> !wr_fire && !pb_wr_en && done_error == '0 && !pf_done &&
                   (!(fill_data_we || fill_tag_we || fill_valid_set) || fill_move))
  else $error("a drained beat wrote or reported something");

  // BEAT BUFFER
  assert property (@(posedge clk) disable iff (rst) beat_full |-> !m_axi_rready)
  else $error("RREADY high with the beat buffer full");

  // FENCE.I: a stale MSHR never writes, and nothing sets a valid bit beside the fence
  assert property (@(posedge clk) disable iff (rst)
                   fill_valid_set |-> (fill_move || !stale_reg[fill_id]) && !fencei)
  else $error("stale fill made a line valid");

  assert property (@(posedge clk) disable iff (rst)
                   (fill_data_we || fill_tag_we) && !fill_move |-> !stale_reg[fill_id])
  else $error("stale MSHR wrote the L1I macros");

  assert property (@(posedge clk) disable iff (rst) pb_wr_en |-> !stale_reg[fill_id])
  else $error("stale MSHR wrote the prefetch buffer");

  assert property (@(posedge clk) disable iff (rst)
                   pb_wr_en && pb_wr_set_valid |-> !stale_reg[fill_id] && !fencei)
  else $error("stale refill made a prefetch buffer line valid");

  assert property (@(posedge clk) disable iff (rst) mv_clear |-> mv_done)
  else $error("buffer line cleared before the move finished");

  // The fence reaches the records one cycle late, and in that cycle no
  // record writes the L1I or the prefetch buffer
  assert property (@(posedge clk) disable iff (rst) fencei |=> fencei_reg)
  else $error("fence register missed fence.i");

  assert property (@(posedge clk) disable iff (rst)
                   fencei_reg |-> !fill_data_we && !fill_tag_we && !fill_valid_set && !pb_wr_en)
  else $error("record wrote in the cycle after fence.i");

  // A move that fence.i makes stale, also one started in its cycle, frees in
  // the next cycle
  assert property (@(posedge clk) disable iff (rst) fencei_reg |=> !mv_live)
  else $error("move survived fence.i");

  // Every MSHR live at the end of the cycle after fence.i is stale, those
  // accepted in the fence's own cycle included
  assert property (@(posedge clk) disable iff (rst) fencei_reg |=> (live & ~stale_reg) == '0)
  else $error("MSHR survived fence.i without its stale bit");

  // Nothing is accepted in the cycle after fence.i
  assert property (@(posedge clk) disable iff (rst) fencei_reg |-> !pf_accept && !mv_start)
  else $error("record accepted in the cycle after fence.i");

  // PENDING MOVES
  // A move from a pending line never shares a cycle with a use or another
  // allocation
  assert property (@(posedge clk) disable iff (rst) (pb_cancel & ~(live & to_buffer_reg)) == '0)
  else $error("buffer use made stale a record that fills no buffer line");

  assert property (@(posedge clk) disable iff (rst)
                   mv_start_pend |-> mv_req == 2'b00 && !pf_accept && !lk_fire)
  else $error("pending move started beside a use, lookup or prefetch allocation");

  // UNCACHED LINE BUFFERS: a delivered or dropped head block leaves nothing behind
  for (genvar k = 0; k < 2; k++) begin : g_uc
    assert property (@(posedge clk) disable iff (rst)
                     uc_clear || uc_consume[k] || fencei |=> !uc_pending_reg[k] && !uc_valid_reg[k])
    else $error("uncached line buffer %0d outlived its block", k);
  end

endmodule

bind dmi_miss dmi_miss_checker #(
    .MSHR_COUNT (MSHR_COUNT),
    .PF_MSHR_CAP(PF_MSHR_CAP),
    .IDX_W      (IDX_W),
    .LINE_W     (LINE_W),
    .PB_LINES   (PB_LINES),
    .PB_ENTRY_W (PB_ENTRY_W),
    .DRAIN_W    (DRAIN_W)
) u_miss_checker (.*);

// MSHR fields and their next state, with the abandon conversion and the AR channel.
`include "dmi_defs.vh"

module dmi_miss_mshr #(
    parameter VARIANT = 0,
    parameter MSHR_COUNT = 16,
    parameter IDX_W = 4,
    parameter LINE_W = 50,
    parameter PB_ENTRY_W = 4,
    parameter DRAIN_W = 3
) (
    input wire clk,
    input wire rst,
    input wire fencei_reg,

    // REQUESTS
    input wire                    lk_fire,
    input wire [    2*LINE_W-1:0] lk_line,
    input wire [2*`DMI_SET_W-1:0] lk_set,
    input wire [             1:0] lk_crit,
    input wire [             1:0] prot_deny,
    input wire [             1:0] prot_uncached,
    input wire [      LINE_W-1:0] pf_line,
    input wire [  `DMI_SET_W-1:0] pf_set,
    input wire                    pf_crit,
    input wire [  PB_ENTRY_W-1:0] pb_victim,
    input wire [  MSHR_COUNT-1:0] pb_cancel,

    // ABANDONED DEMAND MISSES
    input  wire                  abandon_valid,
    input  wire [MSHR_COUNT-1:0] abandon_mask,
    output wire                  abandon_reg,
    output wire [MSHR_COUNT-1:0] convert,

    // ALLOCATION
    input wire [            1:0] own_now,
    input wire [ MSHR_COUNT-1:0] match_lo,
    input wire [ MSHR_COUNT-1:0] match_hi,
    input wire [ MSHR_COUNT-1:0] lo_slot,
    input wire [ MSHR_COUNT-1:0] take_lo_mask,
    input wire [ MSHR_COUNT-1:0] take_hi_mask,
    input wire [ `DMI_WAY_W-1:0] victim_lo,
    input wire [ `DMI_WAY_W-1:0] victim_hi,
    input wire [ `DMI_WAY_W-1:0] victim_pf,
    input wire                   pf_take,
    input wire [      IDX_W-1:0] pf_idx,
    input wire                   pf_yield,
    input wire [ MSHR_COUNT-1:0] rearm_now,
    input wire [ MSHR_COUNT-1:0] rearm_pf,
    input wire [ MSHR_COUNT-1:0] reclaim_now,
    input wire [ MSHR_COUNT-1:0] presented,
    input wire [ MSHR_COUNT-1:0] dropping,
    input wire [ MSHR_COUNT-1:0] unmerge,

    // AXI4 READ ADDRESS
    output wire                       ar_valid,
    output wire [          IDX_W-1:0] ar_sel,
    output wire                       lock_reg,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `DMI_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,

    // R AND REFILL WRITE
    input wire             r_fire,
    input wire [IDX_W-1:0] r_id,
    input wire             wr_fire,
    input wire [IDX_W-1:0] head_id,
    input wire             wr_first,
    input wire             wr_err_all,

    // STATE DECODE
    output reg [MSHR_COUNT-1:0] live,
    output reg [MSHR_COUNT-1:0] busy,
    output reg [MSHR_COUNT-1:0] free,
    output reg [MSHR_COUNT-1:0] check_st,
    output reg [MSHR_COUNT-1:0] ar_st,
    output reg [MSHR_COUNT-1:0] data_st,
    output reg [MSHR_COUNT-1:0] done_st,
    output reg [MSHR_COUNT-1:0] deny,
    output reg [MSHR_COUNT-1:0] unc_now,

    // MSHR FIELDS
    output reg [       MSHR_COUNT*3-1:0] state_reg,
    output reg [  MSHR_COUNT*LINE_W-1:0] line_reg,
    output reg [MSHR_COUNT*`DMI_SET_W-1:0] set_reg,
    output reg [MSHR_COUNT*`DMI_WAY_W-1:0] way_reg,
    output reg [         MSHR_COUNT-1:0] crit_reg,  // half requested first
    output reg [         MSHR_COUNT-1:0] demand_reg,
    output reg [         MSHR_COUNT-1:0] stale_reg,
    output reg [         MSHR_COUNT-1:0] uncached_reg,
    output reg [         MSHR_COUNT-1:0] slot_reg,  // lookup line that allocated it
    output reg [         MSHR_COUNT-1:0] err_reg,
    output reg [         MSHR_COUNT-1:0] beat_reg,  // first beat written
    output reg [         MSHR_COUNT-1:0] hold_reg,  // second visibility cycle
    output reg [         MSHR_COUNT-1:0] to_buffer_reg,  // prefetch refill into the buffer
    output reg [MSHR_COUNT*PB_ENTRY_W-1:0] entry_reg,  // buffer line it fills
    output reg [       MSHR_COUNT*2-1:0] gen_reg,  // re-arm count, carried by each beat

    // RECLAIM AND DRAIN
    output reg [        MSHR_COUNT-1:0] reclaim_reg,  // prefetch class, no beat accepted, drain room
    output reg [MSHR_COUNT*DRAIN_W-1:0] drain_reg  // beats still to arrive and discard, per ID
);

  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam ST_W = 3;
  localparam GEN_W = 2;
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
  reg [MSHR_COUNT*ST_W-1:0] state_next;
  reg [MSHR_COUNT*LINE_W-1:0] line_next;
  reg [MSHR_COUNT*SET_W-1:0] set_next;
  reg [MSHR_COUNT*WAY_W-1:0] way_next;
  reg [MSHR_COUNT-1:0] crit_next;
  reg [MSHR_COUNT-1:0] demand_next;
  reg [MSHR_COUNT-1:0] stale_next;
  reg [MSHR_COUNT-1:0] uncached_next;
  reg [MSHR_COUNT-1:0] slot_next;
  reg [MSHR_COUNT-1:0] err_next;
  reg [MSHR_COUNT-1:0] beat_next;
  reg [MSHR_COUNT-1:0] hold_next;
  reg [MSHR_COUNT-1:0] to_buffer_next;
  reg [MSHR_COUNT*PB_ENTRY_W-1:0] entry_next;
  reg [MSHR_COUNT-1:0] rbeat_reg;  // a beat of its own burst accepted
  reg [MSHR_COUNT-1:0] rbeat_next;
  reg [MSHR_COUNT-1:0] rboth_reg;  // both beats of its own burst accepted
  reg [MSHR_COUNT-1:0] rboth_next;
  reg [MSHR_COUNT*GEN_W-1:0] gen_next;

  // RECLAIM AND DRAIN
  reg [MSHR_COUNT-1:0] reclaim_next;
  reg [MSHR_COUNT-1:0] reclaim_kept;  // reclaimable unless this cycle's demand lookup takes it
  reg [MSHR_COUNT*DRAIN_W-1:0] drain_next;
  reg [MSHR_COUNT-1:0] owed;
  reg [MSHR_COUNT-1:0] beat_now;
  reg [MSHR_COUNT-1:0] own_beat;
  reg [DRAIN_W-1:0] drain_kept;
  reg [DRAIN_W-1:0] drain_rearmed;
  reg [DRAIN_W-1:0] drain_reclaimed;
  reg [DRAIN_W-1:0] drain_prefetch;
  reg [MSHR_COUNT-1:0] drain_room;
  reg keep_ar;
  reg [ST_W-1:0] kept_state;

  wire ar_fire;
  integer i;

  // STATE DECODE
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

  // ABANDON AND CONVERSION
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

  // AR SELECT AND LOCK
  dmi_miss_ar #(
      .MSHR_COUNT(MSHR_COUNT),
      .IDX_W     (IDX_W),
      .LINE_W    (LINE_W)
  ) u_ar (
      .clk          (clk),
      .rst          (rst),
      .ar_st        (ar_st),
      .check_st     (check_st),
      .deny         (deny),
      .unc_now      (unc_now),
      .demand_reg   (demand_reg),
      .crit_reg     (crit_reg),
      .line_reg     (line_reg),
      .ar_valid     (ar_valid),
      .ar_sel       (ar_sel),
      .ar_fire      (ar_fire),
      .lock_reg     (lock_reg),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot)
  );

  // OWED BEATS AND DRAIN COUNTS
  // The counts are formed from registers and the R channel, and this cycle's
  // reclaim or re-arm only picks one of them, so the demand lookup reaches
  // the drain count through the last multiplexer. A beat on the ID of an MSHR
  // reclaimed after its AR in this cycle is owed as well.
  always @(*) begin
    drain_next = drain_reg;
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      owed[i] = drain_reg[i*DRAIN_W+:DRAIN_W] != {DRAIN_W{1'b0}};
      beat_now[i] = r_fire && (r_id == i[IDX_W-1:0]);
      own_beat[i] = beat_now[i] && !owed[i];
      drain_kept = (beat_now[i] && owed[i]) ? drain_reg[i*DRAIN_W+:DRAIN_W] - OWED_ONE :
          drain_reg[i*DRAIN_W+:DRAIN_W];

      // beats of a re-armed request still owed or still in the beat buffer
      drain_rearmed = drain_kept;
      if (data_st[i] && !(own_beat[i] ? rbeat_reg[i] : rboth_reg[i])) begin
        drain_rearmed = drain_kept + ((rbeat_reg[i] || own_beat[i]) ? OWED_ONE : OWED_TWO);
      end

      // two more for a reclaimed request whose AR went out
      drain_reclaimed = drain_reg[i*DRAIN_W+:DRAIN_W] + (beat_now[i] ? OWED_ONE : OWED_TWO);

      drain_prefetch = rearm_pf[i] ? drain_rearmed : drain_kept;
      drain_room[i] = drain_prefetch <= DRAIN_ROOM;
      drain_next[i*DRAIN_W+:DRAIN_W] = (reclaim_now[i] && data_st[i]) ? drain_reclaimed :
          rearm_now[i] ? drain_rearmed : drain_kept;
    end
  end

  // MSHR NEXT STATE
  // A prefetch allocation or re-arm never shares a cycle with a demand
  // lookup. Both are applied ahead of the lookup's merge, allocation and
  // re-arm, so the reclaim bit is formed without the lookup, which can only
  // clear it by making the MSHR demand.
  always @(*) begin
    state_next = state_reg;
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

      if (own_beat[i]) begin
        rbeat_next[i] = 1'b1;
        rboth_next[i] = rbeat_reg[i];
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

      if (convert[i] || unmerge[i]) begin
        demand_next[i] = 1'b0;
      end

      // The fence reaches the MSHRs one cycle late, so the records accepted in
      // its own cycle are made stale with the rest.
      if (fencei_reg && live[i] && !dropping[i]) begin
        stale_next[i] = 1'b1;
      end

      // A use of its buffer line before the refill is done keeps the line,
      // so the refill writes nothing more and only drains
      if (pb_cancel[i]) begin
        stale_next[i] = 1'b1;
      end

      if (rearm_now[i] && (data_st[i] || done_st[i])) begin
        gen_next[i*GEN_W+:GEN_W] = gen_reg[i*GEN_W+:GEN_W] + 1'b1;
      end

      // A re-arm keeps an AR that was not accepted before this cycle, because
      // the L2 takes it after the fence, and its fields while it is presented
      keep_ar = ar_st[i] || check_st[i];
      kept_state = (ar_fire && (ar_sel == i[IDX_W-1:0])) ? ST_DATA :
          (check_st[i] && deny[i]) ? ST_FREE : ST_AR;

      if (pf_take && (pf_idx == i[IDX_W-1:0])) begin
        state_next[i*ST_W+:ST_W] = (keep_ar && rearm_pf[i]) ? kept_state : ST_AR;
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
        rbeat_next[i] = 1'b0;
        rboth_next[i] = 1'b0;
      end

      reclaim_kept[i] = ((state_next[i*ST_W+:ST_W] == ST_AR) ||
                         (state_next[i*ST_W+:ST_W] == ST_DATA)) &&
          !demand_next[i] && !rbeat_next[i] && drain_room[i];

      // DEMAND LOOKUP
      if (lk_fire && !unmerge[i] &&
          ((own_now[0] && match_lo[i]) || (own_now[1] && match_hi[i]))) begin
        demand_next[i] = 1'b1;
      end

      if (take_lo_mask[i] || take_hi_mask[i]) begin
        state_next[i*ST_W+:ST_W] = ST_CHECK;
        if (take_lo_mask[i]) begin
          crit_next[i] = lk_crit[0];
          slot_next[i] = 1'b0;
        end else begin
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
        rbeat_next[i] = 1'b0;
        rboth_next[i] = 1'b0;
      end

      if (rearm_now[i] && keep_ar) begin
        state_next[i*ST_W+:ST_W] = kept_state;
        uncached_next[i] = check_st[i] ? (!deny[i] && unc_now[i]) : uncached_reg[i];
        if (presented[i]) begin
          crit_next[i] = crit_reg[i];
        end
      end

      reclaim_next[i] = reclaim_kept[i] && !demand_next[i];
    end
  end

  // LINE, SET AND WAY
  // Nothing reads these fields of a free MSHR, so every free MSHR loads them
  // in every cycle, from the lookup while F2 holds the prefetch back and from
  // the prefetch otherwise. Only a live MSHR, taken by a reclaim or re-arm,
  // waits on the lookup's fire, so the line and set registers see F2's
  // outcome through one gate.
  reg [MSHR_COUNT-1:0] lk_load;
  reg [MSHR_COUNT-1:0] pf_load;

  always @(*) begin
    line_next = line_reg;
    set_next  = set_reg;
    way_next  = way_reg;
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      lk_load[i] = (free[i] && pf_yield) || take_lo_mask[i] || take_hi_mask[i];
      pf_load[i] = free[i] || (pf_take && (pf_idx == i[IDX_W-1:0]));
      if (lk_load[i]) begin
        line_next[i*LINE_W+:LINE_W] = lo_slot[i] ? lk_line[0+:LINE_W] : lk_line[LINE_W+:LINE_W];
        set_next[i*SET_W+:SET_W] = lo_slot[i] ? lk_set[0+:SET_W] : lk_set[SET_W+:SET_W];
        way_next[i*WAY_W+:WAY_W] = lo_slot[i] ? victim_lo : victim_hi;
      end else if (pf_load[i]) begin
        line_next[i*LINE_W+:LINE_W] = pf_line;
        set_next[i*SET_W+:SET_W] = pf_set;
        way_next[i*WAY_W+:WAY_W] = victim_pf;
      end
    end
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
    end
  end

  // Line addresses are matched only while an MSHR is live, so they need no reset
  always @(posedge clk) begin
    line_reg <= line_next;
  end

endmodule

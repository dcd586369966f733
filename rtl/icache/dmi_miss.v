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
    input  wire                    lk_drop_hi,  // its second line was not needed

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
    input  wire                        pb_pend_valid,
    input  wire [      PB_ENTRY_W-1:0] pb_pend_entry,
    input  wire [      `DMI_SET_W-1:0] pb_pend_set,
    input  wire [          LINE_W-1:0] pb_pend_line,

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

  // MSHR FIELDS
  wire [MSHR_COUNT*ST_W-1:0] state_reg;
  wire [MSHR_COUNT*LINE_W-1:0] line_reg;
  wire [MSHR_COUNT*SET_W-1:0] set_reg;
  wire [MSHR_COUNT*WAY_W-1:0] way_reg;
  wire [MSHR_COUNT-1:0] crit_reg;
  wire [MSHR_COUNT-1:0] demand_reg;
  wire [MSHR_COUNT-1:0] stale_reg;
  wire [MSHR_COUNT-1:0] uncached_reg;
  wire [MSHR_COUNT-1:0] slot_reg;
  wire [MSHR_COUNT-1:0] err_reg;
  wire [MSHR_COUNT-1:0] beat_reg;
  wire [MSHR_COUNT-1:0] hold_reg;
  wire [MSHR_COUNT-1:0] to_buffer_reg;
  wire [MSHR_COUNT*PB_ENTRY_W-1:0] entry_reg;
  wire [MSHR_COUNT*GEN_W-1:0] gen_reg;

  // RECLAIM AND DRAIN
  wire [MSHR_COUNT-1:0] reclaim_reg;
  wire [MSHR_COUNT*DRAIN_W-1:0] drain_reg;

  // STATE DECODE
  wire [MSHR_COUNT-1:0] live;
  wire [MSHR_COUNT-1:0] busy;
  wire [MSHR_COUNT-1:0] free;
  wire [MSHR_COUNT-1:0] check_st;
  wire [MSHR_COUNT-1:0] ar_st;
  wire [MSHR_COUNT-1:0] data_st;
  wire [MSHR_COUNT-1:0] done_st;
  wire [MSHR_COUNT-1:0] deny;
  wire [MSHR_COUNT-1:0] unc_now;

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
  wire mv_start_pend;
  wire pend_unheld;
  wire [WAY_W-1:0] victim_pf;
  wire mv_go;
  wire mv_release;

  // AR SELECT AND LOCK
  wire ar_valid;
  wire [IDX_W-1:0] ar_sel;
  wire lock_reg;

  // ABANDON AND CONVERSION
  wire abandon_reg;
  wire [MSHR_COUNT-1:0] convert;

  // DROPPED LOOKUP
  wire [MSHR_COUNT-1:0] lk_alloc_reg;
  wire [MSHR_COUNT-1:0] lk_merged_reg;
  wire [MSHR_COUNT-1:0] dropping;
  wire [MSHR_COUNT-1:0] unmerge;

  // LINE MATCH AND ALLOCATION
  wire [MSHR_COUNT-1:0] match_lo;
  wire [MSHR_COUNT-1:0] match_hi;
  wire [MSHR_COUNT-1:0] rearm_ok;
  wire [MSHR_COUNT-1:0] presented;
  wire [MSHR_COUNT-1:0] rec_avail;
  wire want_lo;
  wire want_hi;
  wire alloc_lo;
  wire alloc_hi;
  wire [IDX_W-1:0] alloc_lo_idx;
  wire [IDX_W-1:0] alloc_hi_idx;
  wire [MSHR_COUNT-1:0] reclaim_now;
  wire rearm_lo;
  wire rearm_hi;
  wire take_lo;
  wire take_hi;
  wire [IDX_W-1:0] take_lo_idx;
  wire [IDX_W-1:0] take_hi_idx;
  wire [MSHR_COUNT-1:0] lo_slot;
  wire [MSHR_COUNT-1:0] take_lo_mask;
  wire [MSHR_COUNT-1:0] take_hi_mask;
  wire [1:0] own_now;
  wire pf_take;
  wire [IDX_W-1:0] pf_idx;
  wire [MSHR_COUNT-1:0] rearm_now;
  wire [MSHR_COUNT-1:0] rearm_pf;
  wire [MSHR_COUNT-1:0] untouched_reg;

  // HELD WAYS AND VICTIMS
  wire [WAYS-1:0] held_lo;
  wire [WAYS-1:0] held_hi;
  wire [WAY_W-1:0] victim_lo;
  wire [WAY_W-1:0] victim_hi;
  wire [PB_LINES-1:0] held_buffer;

  // BEATS
  wire r_fire;
  wire [IDX_W-1:0] r_id;
  wire beat_full;
  wire head_valid;
  wire [IDX_W-1:0] head_id;
  wire drop_pop;
  wire wr_fire;
  wire wr_first;
  wire wr_err_all;
  wire wr_stale;
  wire wr_macro;
  wire [MSHR_COUNT-1:0] gen_wait;

  // UNCACHED LINE BUFFERS
  wire [1:0] uc_pending_reg;
  wire [1:0] uc_valid_reg;

  // REGISTERED FENCE
  // The allocation, the stale marks and the move record take fence.i one
  // cycle late, and in that cycle every write treats its record as stale.
  reg fencei_reg;

  always @(posedge clk) begin
    if (rst) begin
      fencei_reg <= 1'b0;
    end else begin
      fencei_reg <= fencei;
    end
  end

  // BUFFER USES
  // A prefetch refill whose buffer line a packet uses before the refill's
  // first beat is made stale, and that beat waits in the use cycle, so the
  // used line stays in the buffer until it moves. The stale refill is
  // re-armed like one that a fence.i made stale.
  reg [PB_LINES-1:0] use_mask;
  reg [MSHR_COUNT-1:0] pb_cancel;
  integer u;

  always @(*) begin
    use_mask = {PB_LINES{1'b0}};
    for (u = 0; u < 2; u = u + 1) begin
      if (mv_req[u]) begin
        use_mask[mv_req_entry[u*PB_ENTRY_W+:PB_ENTRY_W]] = 1'b1;
      end
    end
    for (u = 0; u < MSHR_COUNT; u = u + 1) begin
      pb_cancel[u] = live[u] && to_buffer_reg[u] && !stale_reg[u] && !done_st[u] &&
          use_mask[entry_reg[u*PB_ENTRY_W+:PB_ENTRY_W]];
    end
  end

  // MSHRS
  dmi_miss_mshr #(
      .VARIANT   (VARIANT),
      .MSHR_COUNT(MSHR_COUNT),
      .IDX_W     (IDX_W),
      .LINE_W    (LINE_W),
      .PB_ENTRY_W(PB_ENTRY_W),
      .DRAIN_W   (DRAIN_W)
  ) u_mshr (
      .clk          (clk),
      .rst          (rst),
      .fencei_reg   (fencei_reg),
      .lk_fire      (lk_fire),
      .lk_line      (lk_line),
      .lk_set       (lk_set),
      .lk_crit      (lk_crit),
      .prot_deny    (prot_deny),
      .prot_uncached(prot_uncached),
      .pf_line      (pf_line),
      .pf_set       (pf_set),
      .pf_crit      (pf_crit),
      .pb_victim    (pb_victim),
      .pb_cancel    (pb_cancel),
      .abandon_valid(abandon_valid),
      .abandon_mask (abandon_mask),
      .abandon_reg  (abandon_reg),
      .convert      (convert),
      .own_now      (own_now),
      .match_lo     (match_lo),
      .match_hi     (match_hi),
      .lo_slot      (lo_slot),
      .take_lo_mask (take_lo_mask),
      .take_hi_mask (take_hi_mask),
      .victim_lo    (victim_lo),
      .victim_hi    (victim_hi),
      .victim_pf    (victim_pf),
      .pf_take      (pf_take),
      .pf_idx       (pf_idx),
      .pf_yield     (pf_yield),
      .rearm_now    (rearm_now),
      .rearm_pf     (rearm_pf),
      .reclaim_now  (reclaim_now),
      .presented    (presented),
      .dropping     (dropping),
      .unmerge      (unmerge),
      .ar_valid     (ar_valid),
      .ar_sel       (ar_sel),
      .lock_reg     (lock_reg),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .r_fire       (r_fire),
      .r_id         (r_id),
      .wr_fire      (wr_fire),
      .head_id      (head_id),
      .wr_first     (wr_first),
      .wr_err_all   (wr_err_all),
      .live         (live),
      .busy         (busy),
      .free         (free),
      .check_st     (check_st),
      .ar_st        (ar_st),
      .data_st      (data_st),
      .done_st      (done_st),
      .deny         (deny),
      .unc_now      (unc_now),
      .state_reg    (state_reg),
      .line_reg     (line_reg),
      .set_reg      (set_reg),
      .way_reg      (way_reg),
      .crit_reg     (crit_reg),
      .demand_reg   (demand_reg),
      .stale_reg    (stale_reg),
      .uncached_reg (uncached_reg),
      .slot_reg     (slot_reg),
      .err_reg      (err_reg),
      .beat_reg     (beat_reg),
      .hold_reg     (hold_reg),
      .to_buffer_reg(to_buffer_reg),
      .entry_reg    (entry_reg),
      .gen_reg      (gen_reg),
      .reclaim_reg  (reclaim_reg),
      .drain_reg    (drain_reg)
  );

  // LOOKUP, ALLOCATION AND VICTIMS
  dmi_miss_alloc #(
      .VARIANT    (VARIANT),
      .MSHR_COUNT (MSHR_COUNT),
      .PF_MSHR_CAP(PF_MSHR_CAP),
      .IDX_W      (IDX_W),
      .LINE_W     (LINE_W),
      .PB_LINES   (PB_LINES),
      .PB_ENTRY_W (PB_ENTRY_W),
      .DRAIN_W    (DRAIN_W)
  ) u_alloc (
      .clk              (clk),
      .rst              (rst),
      .fencei           (fencei),
      .fencei_reg       (fencei_reg),
      .lk_fire          (lk_fire),
      .lk_need          (lk_need),
      .lk_line          (lk_line),
      .lk_set           (lk_set),
      .lk_match         (lk_match),
      .lk_wait_free     (lk_wait_free),
      .lk_alloc         (lk_alloc),
      .lk_merge         (lk_merge),
      .lk_idx           (lk_idx),
      .lk_move          (lk_move),
      .lk_drop          (lk_drop),
      .lk_drop_hi       (lk_drop_hi),
      .touch_valid      (touch_valid),
      .touch_set        (touch_set),
      .touch_way        (touch_way),
      .lk_marks         (lk_marks),
      .pf_marks         (pf_marks),
      .pf_valid         (pf_valid),
      .pf_line          (pf_line),
      .pf_set           (pf_set),
      .pf_yield         (pf_yield),
      .abandon_reg      (abandon_reg),
      .pf_accept        (pf_accept),
      .pf_match         (pf_match),
      .pf_done          (pf_done),
      .pf_late          (pf_late),
      .pf_reclaim_unused(pf_reclaim_unused),
      .pb_alloc         (pb_alloc),
      .pb_probe_hit     (pb_probe_hit),
      .pb_room          (pb_room),
      .pb_held          (pb_held),
      .held_buffer      (held_buffer),
      .live             (live),
      .free             (free),
      .check_st         (check_st),
      .ar_st            (ar_st),
      .data_st          (data_st),
      .done_st          (done_st),
      .line_reg         (line_reg),
      .set_reg          (set_reg),
      .way_reg          (way_reg),
      .demand_reg       (demand_reg),
      .stale_reg        (stale_reg),
      .uncached_reg     (uncached_reg),
      .to_buffer_reg    (to_buffer_reg),
      .entry_reg        (entry_reg),
      .reclaim_reg      (reclaim_reg),
      .drain_reg        (drain_reg),
      .ar_valid         (ar_valid),
      .ar_sel           (ar_sel),
      .mv_live          (mv_live),
      .mv_set_reg       (mv_set_reg),
      .mv_way_reg       (mv_way_reg),
      .mv_entry_reg     (mv_entry_reg),
      .mv_match_lo      (mv_match_lo),
      .mv_match_hi      (mv_match_hi),
      .mv_match_pf      (mv_match_pf),
      .mv_start_lo      (mv_start_lo),
      .mv_start_hi      (mv_start_hi),
      .mv_start_pend    (mv_start_pend),
      .pend_set         (pb_pend_set),
      .pend_unheld      (pend_unheld),
      .gen_wait         (gen_wait),
      .wr_fire          (wr_fire),
      .wr_first         (wr_first),
      .head_id          (head_id),
      .pb_wr_used       (pb_wr_used),
      .fill_prefetch    (fill_prefetch),
      .fill_marked      (fill_marked),
      .lk_alloc_reg     (lk_alloc_reg),
      .lk_merged_reg    (lk_merged_reg),
      .dropping         (dropping),
      .unmerge          (unmerge),
      .held_lo          (held_lo),
      .held_hi          (held_hi),
      .victim_lo        (victim_lo),
      .victim_hi        (victim_hi),
      .victim_pf        (victim_pf),
      .match_lo         (match_lo),
      .match_hi         (match_hi),
      .rearm_ok         (rearm_ok),
      .presented        (presented),
      .rec_avail        (rec_avail),
      .want_lo          (want_lo),
      .want_hi          (want_hi),
      .alloc_lo         (alloc_lo),
      .alloc_hi         (alloc_hi),
      .alloc_lo_idx     (alloc_lo_idx),
      .alloc_hi_idx     (alloc_hi_idx),
      .reclaim_now      (reclaim_now),
      .rearm_lo         (rearm_lo),
      .rearm_hi         (rearm_hi),
      .take_lo          (take_lo),
      .take_hi          (take_hi),
      .take_lo_idx      (take_lo_idx),
      .take_hi_idx      (take_hi_idx),
      .lo_slot          (lo_slot),
      .take_lo_mask     (take_lo_mask),
      .take_hi_mask     (take_hi_mask),
      .own_now          (own_now),
      .pf_take          (pf_take),
      .pf_idx           (pf_idx),
      .rearm_now        (rearm_now),
      .rearm_pf         (rearm_pf),
      .untouched_reg    (untouched_reg)
  );

  // BEATS AND REFILL WRITES
  dmi_miss_beat #(
      .MSHR_COUNT  (MSHR_COUNT),
      .IDX_W       (IDX_W),
      .LINE_W      (LINE_W),
      .BEAT_DEPTH  (BEAT_DEPTH),
      .BEAT_DEPTH_W(BEAT_DEPTH_W),
      .PB_LINES    (PB_LINES),
      .PB_ENTRY_W  (PB_ENTRY_W),
      .DRAIN_W     (DRAIN_W)
  ) u_beat (
      .clk            (clk),
      .rst            (rst),
      .fencei         (fencei),
      .fencei_reg     (fencei_reg),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .data_st        (data_st),
      .reclaim_now    (reclaim_now),
      .drain_reg      (drain_reg),
      .gen_reg        (gen_reg),
      .line_reg       (line_reg),
      .set_reg        (set_reg),
      .way_reg        (way_reg),
      .crit_reg       (crit_reg),
      .stale_reg      (stale_reg),
      .uncached_reg   (uncached_reg),
      .to_buffer_reg  (to_buffer_reg),
      .entry_reg      (entry_reg),
      .err_reg        (err_reg),
      .beat_reg       (beat_reg),
      .check_st       (check_st),
      .deny           (deny),
      .unc_now        (unc_now),
      .slot_reg       (slot_reg),
      .r_fire         (r_fire),
      .r_id           (r_id),
      .beat_full      (beat_full),
      .head_valid     (head_valid),
      .head_id        (head_id),
      .drop_pop       (drop_pop),
      .wr_fire        (wr_fire),
      .wr_first       (wr_first),
      .wr_err_all     (wr_err_all),
      .wr_stale       (wr_stale),
      .wr_macro       (wr_macro),
      .gen_wait       (gen_wait),
      .mv_go          (mv_go),
      .mv_live        (mv_live),
      .mv_half_reg    (mv_half_reg),
      .mv_line_reg    (mv_line_reg),
      .mv_set_reg     (mv_set_reg),
      .mv_way_reg     (mv_way_reg),
      .mv_data        (mv_data),
      .write_block    (write_block),
      .fill_busy      (fill_busy),
      .fill_tag_wanted(fill_tag_wanted),
      .fill_data_we   (fill_data_we),
      .fill_tag_we    (fill_tag_we),
      .fill_set       (fill_set),
      .fill_way       (fill_way),
      .fill_half      (fill_half),
      .fill_data      (fill_data),
      .fill_tag       (fill_tag),
      .fill_valid_clr (fill_valid_clr),
      .fill_valid_set (fill_valid_set),
      .fill_id        (fill_id),
      .fill_move      (fill_move),
      .pb_protect     (pb_protect | use_mask),
      .pb_wr_en       (pb_wr_en),
      .pb_wr_first    (pb_wr_first),
      .pb_wr_data_en  (pb_wr_data_en),
      .pb_wr_set_valid(pb_wr_set_valid),
      .pb_wr_entry    (pb_wr_entry),
      .pb_wr_half     (pb_wr_half),
      .pb_wr_line     (pb_wr_line),
      .pb_wr_data     (pb_wr_data),
      .uc_clear       (uc_clear),
      .uc_consume     (uc_consume),
      .uc_pending_reg (uc_pending_reg),
      .uc_valid_reg   (uc_valid_reg),
      .uc_line        (uc_line),
      .uc_data        (uc_data)
  );

  // MOVE RECORD
  // A pending line moves only in a cycle in which nothing else may allocate
  // or touch the second PLRU port, into a set with an unheld way, once no
  // record holds its buffer line.
  wire pend_blocked = pf_yield || pf_take || !pend_unheld || held_buffer[pb_pend_entry];

  dmi_miss_move #(
      .VARIANT   (VARIANT),
      .LINE_W    (LINE_W),
      .PB_LINES  (PB_LINES),
      .PB_ENTRY_W(PB_ENTRY_W)
  ) u_move (
      .clk          (clk),
      .rst          (rst),
      .fencei_reg   (fencei_reg),
      .lk_line      (lk_line),
      .lk_set       (lk_set),
      .pf_line      (pf_line),
      .mv_match_lo  (mv_match_lo),
      .mv_match_hi  (mv_match_hi),
      .mv_match_pf  (mv_match_pf),
      .mv_req       (mv_req),
      .mv_req_entry (mv_req_entry),
      .lo_blocked   ((&held_lo) || (|match_lo)),
      .hi_blocked   ((&held_hi) || (|match_hi)),
      .held_buffer  (held_buffer),
      .victim_lo    (victim_lo),
      .victim_hi    (victim_hi),
      .mv_start_lo  (mv_start_lo),
      .mv_start_hi  (mv_start_hi),
      .mv_start     (mv_start),
      .pend_valid   (pb_pend_valid),
      .pend_entry   (pb_pend_entry),
      .pend_set     (pb_pend_set),
      .pend_line    (pb_pend_line),
      .pend_blocked (pend_blocked),
      .victim_pend  (victim_pf),
      .mv_start_pend(mv_start_pend),
      .write_block  (write_block),
      .beat_waiting (head_valid && wr_macro),
      .pb_protect   (pb_protect),
      .mv_go        (mv_go),
      .mv_release   (mv_release),
      .mv_live      (mv_live),
      .mv_done      (mv_done),
      .mv_half_reg  (mv_half_reg),
      .mv_line_reg  (mv_line_reg),
      .mv_set_reg   (mv_set_reg),
      .mv_way_reg   (mv_way_reg),
      .mv_entry_reg (mv_entry_reg)
  );

  assign mv_entry = mv_entry_reg;
  assign mv_half = mv_half_reg;
  assign mv_clear = mv_release;

  // STATUS
  assign mshr_live = live;
  assign mshr_busy = busy;
  assign mshr_prefetch = live & ~demand_reg;
  assign mshr_stale = live & stale_reg;
  // FREED MSHRS
  // A free, a newly reclaimable MSHR or a released move reaches the park one
  // cycle late, from registers, to keep this cycle's lookup and allocation
  // off the park. The lookup that parks reads the registers that every
  // earlier free has already changed, and the park takes every later one.
  reg freed_reg;
  reg [MSHR_COUNT-1:0] reclaim_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      freed_reg <= 1'b0;
      reclaim_seen_reg <= {MSHR_COUNT{1'b0}};
    end else begin
      freed_reg <= (|((done_st & hold_reg) | deny)) || mv_release;
      reclaim_seen_reg <= reclaim_reg;
    end
  end

  assign any_freed = freed_reg || (|(reclaim_reg & ~reclaim_seen_reg));
  assign move_live = mv_live;

  genvar g;
  generate
    for (g = 0; g < MSHR_COUNT; g = g + 1) begin : g_done
      assign done_error[g] = wr_fire && !wr_first && wr_err_all && !wr_stale &&
          (head_id == g[IDX_W-1:0]);
    end
  endgenerate

  assign uc_valid = uc_valid_reg;

  // The record's state and pending flags are for the checkers
  wire unused_record = |{mv_done, uc_pending_reg};

  // Submodule outputs that only the bound checkers and testbenches read
  wire unused_checked = |{state_reg, lock_reg, convert, lk_alloc_reg, lk_merged_reg, rearm_ok,
                          rec_avail, want_lo, want_hi, alloc_lo, alloc_hi, alloc_lo_idx,
                          alloc_hi_idx, rearm_lo, rearm_hi, untouched_reg, beat_full, drop_pop,
                          take_lo, take_hi, take_lo_idx, take_hi_idx};

  // Only the beat count tracks a burst, so RLAST is not used
  wire unused_rlast = m_axi_rlast;

endmodule

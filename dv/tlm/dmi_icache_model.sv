// Reference model of the L1I contents, compared with the icache ports.
`include "dmi_defs.vh"

module dmi_icache_model #(
    parameter VARIANT = 0,
    parameter FTQ_IDX_W = 6,
    parameter MSHR_COUNT = 16,
    parameter SETS = 256
) (
    input logic clk,
    input logic rst,

    input logic                 ftq_f0_valid,
    input logic                 ic_f0_ready,
    input logic [FTQ_IDX_W:0]   ftq_f0_ptr,
    input logic [`DMI_VA_W-1:0] ftq_f0_start,
    input logic                 ftq_f0_redirect,
    input logic                 ftq_f0_pdr,
    input logic [`DMI_HW_IDX_W-1:0] ftq_f0_offset,
    input logic                 ftq_target_exit_valid,
    input logic [`DMI_HW_IDX_W-1:0] ftq_target_offset,
    input logic                 s_redirect_valid,
    input logic                 ftq_redirect_ready,
    input logic                 ftq_flush_all,
    input logic                 ftq_partial_flush,
    input logic [FTQ_IDX_W:0]   ftq_partial_flush_ptr,
    input logic                 ftq_ovr_valid,
    input logic [FTQ_IDX_W:0]   ftq_ovr_ptr,
    input logic [`DMI_HW_IDX_W-1:0] ftq_ovr_offset,

    input logic [1:0]                ic_tlb_valid,
    input logic [2*`DMI_VA_W-1:0]    ic_tlb_vaddr,
    input logic [1:0]                tlb_hit,
    input logic [2*`DMI_PPN_W-1:0]   tlb_ppn,
    input logic [2*`DMI_FAULT_W-1:0] tlb_fault,

    input logic [                     `DMI_PRIV_W-1:0] csr_priv,
    input logic [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input logic [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,

    input logic                         ic_pkt_valid,
    input logic                         dl_pkt_ready,
    input logic [FTQ_IDX_W:0]           ic_pkt_ptr,
    input logic [`DMI_VA_W-1:0]         ic_pkt_start,
    input logic [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input logic [`DMI_FAULT_W-1:0]      ic_pkt_fault_lo,
    input logic [`DMI_FAULT_W-1:0]      ic_pkt_fault_hi,
    input logic                         ic_pkt_whole,

    input logic fn_fencei,

    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [`DMI_AXI_ID_W-1:0]   m_axi_arid,
    input logic [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0]                 m_axi_arlen,
    input logic [2:0]                 m_axi_arsize,
    input logic [1:0]                 m_axi_arburst,
    input logic [3:0]                 m_axi_arcache,
    input logic [2:0]                 m_axi_arprot,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic [`DMI_AXI_ID_W-1:0]   m_axi_rid,
    input logic [`DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0]                 m_axi_rresp,
    input logic                       m_axi_rlast,

    input logic ic_demand_miss,
    input logic lk_fire,
    input logic lk_drop_hi,
    input logic pf_yield,
`ifdef DMI_TLM_PREFETCH
    input logic ic_miss_parked,

    input logic                 pf_valid,
    input logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line,
    input logic [`DMI_SET_W-1:0] pf_set,
    input logic                 pf_accept,
    input logic                 pf_match,
    input logic                 ic_pf_issued,
    input logic [1:0]           ic_pf_used,
    input logic                 ic_pf_late,
    input logic [4:0]           ic_pf_unused
`else
    input logic ic_miss_parked
`endif
);

  import dmi_tlm_pkg::ptr_younger;

  localparam int Ways = `DMI_WAYS;
  localparam int LineBits = 8 * `DMI_LINE_BYTES;
  localparam int LineNumW = `DMI_AXI_ADDR_W - `DMI_LINE_OFF_W;
  localparam int FtqEntries = 1 << FTQ_IDX_W;
  localparam int BufferLines = 16;
  localparam bit Buffered = VARIANT != 0;

  // An MSHR whose last beat is written in cycle w is done in w+1 and w+2 and free from w+3.
  localparam int DoneCycles = 2;
  localparam int WritePending = 32'h3fff_ffff;
  localparam int DrainRoom = 5;  // most beats an ID may still owe when its MSHR is reclaimed

  typedef logic [LineNumW-1:0] line_t;

  typedef struct {
    line_t                       line;
    int                          set;
    int                          way;        // -1 once the way is released
    int                          id;         // -1 until the AR is accepted
    int                          slot;       // MSHR index, from the allocation rules
    int                          demand_until;  // last cycle of the demand class
    bit                          cacheable;
    bit                          denied;
    bit                          stale;
    bit                          cancelled;  // made stale by a use of its buffer line
    bit                          error;
    bit                          critical;
    bit                          done;       // burst ended, kept until hold_until
    bit                          dropped;    // uncached data no longer wanted by its block
    bit                          undone;     // allocated by a lookup that its own cycle dropped
    bit                          engine;     // allocated by the prefetch engine
    bit                          merged;     // a demand merged into it
    int                          owner;      // serial of the block that allocated or merged
    int                          buffer_line;  // prefetch buffer line it fills or moves, or -1
    bit                          move;       // move record, no AR
    bit                          released;   // move out of the buffer line finished
    int                          step_cycle;   // cycle of the latest move write
    int                          owner_cycle;
    int                          beats;
    int                          first_beat_cycle;  // arrival of the first beat of its own burst
    int                          alloc_cycle;
    int                          hold_until;
    logic [`DMI_HALF_LINE_W-1:0] half0;
    logic [`DMI_HALF_LINE_W-1:0] half1;
  } miss_t;

  typedef struct {
    int                   ptr;
    logic [`DMI_VA_W-1:0] start;
    int                   read_bound;  // cycle of its latest F0 read
    int                   serial;
    int                   offset;  // exit offset, which sets the block's end
    bit                   target;  // redirect target before any park, exit from P1 only
  } block_t;

  // A block ends at start + 2 * (offset + 1)
  function automatic bit exit_past(input logic [`DMI_VA_W-1:0] start, input int offset);
    return int'(start[`DMI_LINE_OFF_W-1:0]) + 2 * (offset + 1) > `DMI_LINE_BYTES;
  endfunction

  function automatic bit last_halfword(input logic [`DMI_VA_W-1:0] start);
    return start[`DMI_LINE_OFF_W-1:1] == '1;
  endfunction

  // An end past its first line needs the second, as does a 32-bit instruction in the line's last
  // halfword. Before its bytes are seen, a start there counts as needing the second line.
  function automatic bit needs_second(input block_t block);
    return exit_past(block.start, block.offset) || last_halfword(block.start);
  endfunction

  // CACHE CONTENTS
  logic [`DMI_TAG_W-1:0] tag_array  [SETS][Ways];
  logic                  valid_array[SETS][Ways];
  logic [LineBits-1:0]   data_array [SETS][Ways];
  logic [2:0]            plru       [SETS];
  bit                    mark       [SETS][Ways];  // prefetched and not used yet

  int                    move_valid_cycle[SETS][Ways];  // second move write, -1 for a refill
  int                    valid_cycle[SETS][Ways];  // write that set the valid bit, WritePending before it

  // PREFETCH BUFFER OF VARIANT B
  // The current lines, and copies taken at the start of this cycle and of the one before, which
  // are what F2 read in those cycles.
  typedef struct {
    bit                  valid;
    bit                  used;
    bit                  pend;      // used and not yet moved
    int                  pend_set;  // L1I set of its latest use
    int                  since;     // write that set the valid bit
    line_t               line;
    logic [LineBits-1:0] data;
  } buffer_entry_t;
  buffer_entry_t buffer      [BufferLines];
  buffer_entry_t buffer_now  [BufferLines];
  buffer_entry_t buffer_prev [BufferLines];
  logic [BufferLines-2:0] buffer_plru;
  bit move_started;  // a move started in this cycle

  // The macro port goes to a redirect read that transfers and to the head block's read in the cycle after its
  // park ends, unless the registered flush of everything drops the park, and refill and move
  // writes wait in those cycles.
  bit parked_last;
  bit flushed_last;
  always @(posedge clk) begin
    parked_last  <= !rst && ic_miss_parked;
    flushed_last <= !rst && ftq_flush_all;
  end
  wire redirect_read = (s_redirect_valid && ftq_redirect_ready) || ftq_f0_pdr ||
      (parked_last && !ic_miss_parked && !flushed_last);
`ifdef DMI_TLM_PREFETCH
  wire pick_accept = pf_accept;
`else
  wire pick_accept = 1'b0;
`endif

  // LINES EVICTED BY A FIRST BEAT
  logic [`DMI_TAG_W-1:0] ghost_tag  [SETS][Ways];
  logic [LineBits-1:0]   ghost_data [SETS][Ways];
  int                    ghost_cycle[SETS][Ways];
  bit                    ghost_pending[SETS][Ways];
  int                    ghost_valid_cycle[SETS][Ways];  // valid write of the evicted line
  // The prefetched mark of a line whose way a first beat retags. The retag is the beat's write,
  // so a packet that takes the old copy before that write, or in its cycle, uses the line and
  // clears this mark, and the write counts the line unused only when it is still set.
  bit                    ghost_mark[SETS][Ways];
  // ways whose retag was written in this cycle, counted after this cycle's packet
  int                    evict_mark_set[$];
  int                    evict_mark_way[$];

  // BEAT BUFFER
  // Beats are written in arrival order, one a cycle from the cycle after arrival, in every cycle
  // without a redirect read or a read after a park. A redirect read is the raw valid of the
  // backend port or a predecode redirect request, whether or not the redirect is taken. Only the
  // write cycle of an evicting first beat is kept.
  typedef struct {
    int    arrival;
    int    set;
    int    way;
    bit    macro;   // cacheable and not stale, so it waits for a redirect read
    bit    last;
    bit    error;
    bit    stale;
    int    owner;
    int    owner_cycle;
    line_t line;
    int    buffer_line;  // prefetch buffer line it writes, or -1
    bit    first;
    bit    drained;  // owed to a reclaimed request, so it writes nothing
    bit    unmarked;  // it ended a prefetched mark of its way
    logic [`DMI_TAG_W-1:0] ghost_tag_before;  // ghost of its way before its eviction
    logic [LineBits-1:0]   ghost_data_before;
    int    ghost_cycle_before;
    int    ghost_valid_before;
    int    fill_set;  // L1I set and way whose valid bit a good last beat sets, or -1
    int    fill_way;
    int    slot;
    int    overtaken_slot;  // MSHR whose re-arms overtook it, or -1
    int    overtaken;       // re-arms of that MSHR since the beat arrived
    logic [LineBits-1:0] data;  // whole line, on the last beat
  } beat_t;
  beat_t beat_queue[$];

  // MSHR INDICES AND DRAIN
  // A slot is busy until the cycle held here (the second done cycle), and an ID owes the beats
  // of reclaimed requests. The AR presented in the previous cycle and the drain counts at its
  // start decide which MSHRs a lookup of that cycle could reclaim.
  int slot_busy_until[MSHR_COUNT];
  int drain[MSHR_COUNT];
  int drain_before_r[MSHR_COUNT];
  bit drain_last[MSHR_COUNT][$];  // RLAST of each owed beat, oldest first
  bit ar_valid_prev;
  int ar_id_prev;
  logic [`DMI_PRIV_W-1:0] priv_before;  // protection inputs of the cycle before
  logic [`DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] pmpcfg_before;
  logic [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] pmpaddr_before;
  int reclaims;
  int reclaims_with_beat;  // reclaims that took the first beat of the lookup cycle as owed
  int rearms;
  int fence_lookups;  // F2 lookups in the cycle of a fence.i
  int fence_cycle = -1;  // cycle of the latest fence.i
  int reclaims_drained;

  // LINES OF THE LOOKUP BEING APPLIED
  line_t lookup_line[2];
  bit    lookup_known[2];

  // MISSES AND FETCH BUFFER
  miss_t  misses[$];
  block_t blocks[$];
  int     target_serial = -1;  // redirect target handed over in the cycle before
  block_t alloc_head;
  bit     alloc_head_valid;
  bit     lookup_before;  // F2 looked up the head block in the cycle before
  bit     drop_before;  // and a backend redirect or fence dropped it in that cycle
  bit     fence_lookup_before;  // F2 looked up in the cycle of a fence.i, applied in that cycle
  int     block_serial;
  bit     f1_before;
  logic [`DMI_VA_W-1:0] f1_start_before;
  int     read_pointer;
  line_t  head_fault_lines[$];

  // TRANSLATIONS SEEN AT THE LOOKUP PORT
  logic [`DMI_PPN_W-1:0] page_map    [logic [`DMI_VPN_W-1:0]];
  logic [`DMI_VPN_W-1:0] reverse_map [logic [`DMI_PPN_W-1:0]];

  // LINES FILLED SINCE THE LAST FENCE.I
  logic [LineBits-1:0] fill_data    [line_t];
  logic [LineBits-1:0] uncached_data[line_t];
  int                  uncached_cycle[line_t];  // arrival of the last beat

  // RESULTS
  int packets_compared;
  int short_targets;  // redirect targets handed over without their second line
  int late_touch_set = -1;  // a touch that applies after the packet's hits
  int late_touch_way;
  int lines_compared;
  int hits_checked;
  int hits_before_eviction;
  int hits_after_retag;  // packets whose way was retagged while they waited
  int requests_compared;
  int allocations;
  int allocations_matched;
  int merges;
  int hits_beside_record;  // lookup lines that hit the L1I while a record held the line
  int pulses;
  int uncertain_lines;
  int uncertain_victims;
  int invalid_passed;  // valid victims chosen while an unheld way of the set was invalid
  int buffer_hits;
  int buffer_allocations;
  int full_buffer_allocations;  // with every buffer line valid
  int uncertain_buffer_victims;
  int moves_started;
  int pending_moves;  // moves started from a pending mark
  int cancelled_refills;  // refills made stale by a use of their buffer line
  int cancelled_rearms;  // re-arms of such refills
  int rearms_waited;  // re-arms held back by a beat three re-arms old
  int moves_written;
  int fills_seen;
  int way_free_lines;
  int mismatches;
  int cycle;

  // PREFETCH EVENTS, counted by the model and seen at the event outputs
  longint model_issued;
  longint model_used;
  longint model_late;
  longint model_unused;
  longint seen_issued;
  longint seen_used;
  longint seen_late;
  longint seen_unused;
  longint prefetch_requests;
  longint prefetch_matches;

  // EVENTS NOT YET SEEN
  // Each backlog passes one event a cycle, so events the model counted must show within a few
  // cycles of each other. Stalled cycles count cycles with events owed and none seen.
  localparam int BacklogStall = 8;
  longint owed_used;
  longint owed_late;
  longint owed_unused;
  int     stall_used;
  int     stall_late;
  int     stall_unused;
  int trace_set = -1;
  int check_replacement = 1;  // 0 checks data against the latest fill, whatever way holds it
  int forced_prefetch = 0;  // a testbench, not the engine, may ask for a cached line
  int pmp_inputs = 1;  // 0 when a testbench PMP module, not the CSR inputs, decides
  int refetch_check = -1;  // 1 checks lines requested again after a use, -1 picks by variant

  initial begin
    void'($value$plusargs("tlm_icache_trace_set=%d", trace_set));
    void'($value$plusargs("tlm_icache_replacement=%d", check_replacement));
    void'($value$plusargs("tlm_icache_forced_prefetch=%d", forced_prefetch));
    void'($value$plusargs("tlm_icache_pmp_inputs=%d", pmp_inputs));
    void'($value$plusargs("tlm_icache_refetch=%d", refetch_check));
    // A forced prefetch may ask for a line the L1I holds, so the default leaves those benches out
    if (refetch_check < 0) refetch_check = (Buffered && forced_prefetch == 0 && check_replacement != 0) ? 1 : 0;
  end

  // LINES REQUESTED AGAIN AFTER A USE
  // Kept apart from the contents above. A cacheable line that a packet took from the L1I or the
  // buffer stays in one of them until another line may have been placed in its set (an AR or a
  // packet of another line of the set) or a fence.i, so it must not be requested again before.
  // Lines are kept per set, because a physical line fetched through two aliases has two copies.
  localparam int RefetchShown = 10;
  typedef logic [LineNumW+`DMI_SET_W-1:0] reuse_key_t;
  typedef struct {
    int set_events;  // events of its set when it was requested
    int fences;
    bit used;
    bit from_buffer;  // the first use took it from the prefetch buffer
    int request_cycle;
    int use_cycle;
  } reuse_t;
  reuse_t reuse[reuse_key_t];
  int     set_events[SETS];
  int     fences_seen;
  int     refetches;
  int     refetch_checked;

  function automatic void report(input string what, input string expected, input string seen);
    mismatches++;
    dmi_tlm_pkg::icache_mismatches++;
    $error("tlm_icache mismatch at cycle %0d: %s: expected %s, seen %s", cycle, what, expected, seen);
  endfunction

  function automatic logic [`DMI_TAG_W-1:0] line_tag(input line_t line);
    return `DMI_TAG_W'(line >> (`DMI_PAGE_OFF_W - `DMI_LINE_OFF_W));
  endfunction

  function automatic string line_str(input line_t line);
    return $sformatf("%h", {line, `DMI_LINE_OFF_W'(0)});
  endfunction

  // TREE PLRU
  // Bit 0 picks the pair (0 for ways 0 and 1), bit 1 the way of the low pair, bit 2 of the high
  // pair. A touch points every bit on the way's path away from it.
  function automatic void plru_touch(input int set, input int way, input string why);
    if (set == trace_set) $display("tlm_icache %0d: set %0d %s touches way %0d", cycle, set, why, way);
    if (way < 2) begin
      plru[set][0] = 1'b1;
      plru[set][1] = (way == 0);
    end else begin
      plru[set][0] = 1'b0;
      plru[set][2] = (way == 2);
    end
  endfunction

  function automatic bit way_held(input int set, input int way, input int at, input int slack);
    foreach (misses[m])
      if (misses[m].set == set && misses[m].way == way
          && (!misses[m].done || at <= misses[m].hold_until + slack))
        return 1'b1;
    return 1'b0;
  endfunction

  // The walk turns aside at any node whose chosen side has no unheld way.
  function automatic int plru_victim(input int set, input int at, input int slack);
    bit held[Ways];
    bit low_free;
    bit high_free;
    int way;
    for (int w = 0; w < Ways; w++) held[w] = way_held(set, w, at, slack);
    low_free  = !held[0] || !held[1];
    high_free = !held[2] || !held[3];
    if (!low_free && !high_free) return -1;
    if ((plru[set][0] == 1'b0 && low_free) || !high_free) begin
      way = plru[set][1] ? 1 : 0;
      if (held[way]) way = 1 - way;
    end else begin
      way = plru[set][2] ? 3 : 2;
      if (held[way]) way = 5 - way;
    end
    return way;
  endfunction

  function automatic int find_way(input int set, input logic [`DMI_TAG_W-1:0] tag);
    for (int w = 0; w < Ways; w++) if (valid_array[set][w] && tag_array[set][w] == tag) return w;
    return -1;
  endfunction

  function automatic int line_miss(input line_t line, input int at);
    foreach (misses[m])
      if (misses[m].line == line && (!misses[m].done || at <= misses[m].hold_until)) return m;
    return -1;
  endfunction

  function automatic int pending_miss(input line_t line);
    foreach (misses[m]) if (misses[m].line == line && misses[m].id == -1) return m;
    return -1;
  endfunction

  function automatic int requested_miss(input line_t line);
    foreach (misses[m]) if (misses[m].line == line && misses[m].id >= 0 && !misses[m].done) return m;
    return -1;
  endfunction

  function automatic int id_miss(input int id);
    foreach (misses[m]) if (misses[m].id == id && !misses[m].done) return m;
    return -1;
  endfunction

  function automatic int live_mshrs(input int at);
    int count = 0;
    foreach (misses[m]) if (!misses[m].move && (!misses[m].done || at <= misses[m].hold_until)) count++;
    return count;
  endfunction

  // PMA REGIONS
  // Returns 0 for no executable region, 1 for executable and not cacheable, 2 for cacheable.
  function automatic int pma_kind(input logic [`DMI_PPN_W-1:0] ppn);
    logic [`DMI_PMA_PAGE_W-1:0] base;
    logic [`DMI_PMA_PAGE_W-1:0] limit;
    logic [`DMI_PMA_ATTR_W-1:0] attr;
    for (int r = 0; r < `DMI_PMA_REGIONS; r++) begin
      base  = csr_pma_base[r*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W];
      limit = csr_pma_limit[r*`DMI_PMA_PAGE_W+:`DMI_PMA_PAGE_W];
      attr  = csr_pma_attr[r*`DMI_PMA_ATTR_W+:`DMI_PMA_ATTR_W];
      if (attr[`DMI_PMA_VALID] && ppn >= base && ppn < limit) begin
        if (!attr[`DMI_PMA_EXEC]) return 0;
        return attr[`DMI_PMA_CACHE] ? 2 : 1;
      end
    end
    return 0;
  endfunction

  // PMP EXECUTE CHECK
  // Privileged specification rules at a 64-byte grain: a NAPOT or NA4 entry
  // below 64 bytes stands for the 64-byte region that holds it.
  // With previous set, the check takes the inputs of the cycle before, which is the lookup
  // cycle of an allocation seen through ic_demand_miss.
  function automatic bit pmp_allows(input line_t line, input bit previous);
    logic [`DMI_PRIV_W-1:0] priv;
    logic [`DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] pmpcfg;
    logic [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] pmpaddr;
    logic [63:0] address;
    logic [63:0] bottom;
    logic [63:0] top;
    logic [63:0] size;
    logic [7:0] cfg;
    bit allow;
    int ones;
    if (pmp_inputs == 0) return 1'b1;
    priv = previous ? priv_before : csr_priv;
    pmpcfg = previous ? pmpcfg_before : csr_pmpcfg;
    pmpaddr = previous ? pmpaddr_before : csr_pmpaddr;
    address = {8'd0, line, 6'd0};
    allow = priv == `DMI_PRIV_M;
    for (int e = `DMI_PMP_ENTRIES - 1; e >= 0; e--) begin
      bit hit;
      cfg = pmpcfg[e*`DMI_PMP_CFG_W+:`DMI_PMP_CFG_W];
      top = {8'd0, pmpaddr[e*`DMI_PMP_ADDR_W+:`DMI_PMP_ADDR_W], 2'd0};
      hit = 1'b0;
      if (cfg[4:3] == 2'd1) begin
        bottom = (e == 0) ? 64'd0 : {8'd0, pmpaddr[(e-1)*`DMI_PMP_ADDR_W+:`DMI_PMP_ADDR_W], 2'd0};
        hit = {bottom[63:6], 6'd0} <= address && address < {top[63:6], 6'd0};
      end else if (cfg[4:3] != 2'd0) begin
        ones = 0;
        if (cfg[4:3] == 2'd3)
          while (ones < `DMI_PMP_ADDR_W && pmpaddr[e*`DMI_PMP_ADDR_W+ones]) ones++;
        size = (cfg[4:3] == 2'd3) ? (64'd8 << ones) : 64'd4;
        if (size < 64'd64) size = 64'd64;
        bottom = top & ~(size - 64'd1);
        hit = bottom <= address && address < bottom + size;
      end
      if (hit) allow = cfg[2] || (priv == `DMI_PRIV_M && !cfg[7]);
    end
    return allow;
  endfunction

  // The set comes from the virtual address, which the AR does not carry, so a miss that was not
  // seen at allocation takes it from the latest lookup that translated to the line's page.
  function automatic int line_set(input line_t line);
    logic [`DMI_PPN_W-1:0] ppn;
    logic [`DMI_VA_W-1:0]  vaddr;
    ppn = line_tag(line);
    if (!reverse_map.exists(ppn)) return -1;
    vaddr = {reverse_map[ppn], `DMI_PAGE_OFF_W'(line << `DMI_LINE_OFF_W)};
    return int'(vaddr[`DMI_LINE_OFF_W+:`DMI_SET_W]);
  endfunction

  function automatic bit translate(input logic [`DMI_VA_W-1:0] vaddr, output line_t line);
    logic [`DMI_VPN_W-1:0] vpn;
    vpn = vaddr[`DMI_PAGE_OFF_W+:`DMI_VPN_W];
    if (!page_map.exists(vpn)) return 1'b0;
    line = {page_map[vpn], vaddr[`DMI_PAGE_OFF_W-1:`DMI_LINE_OFF_W]};
    return 1'b1;
  endfunction

  // A line read before the first beat of its way is written can still be delivered from the
  // old copy. A ghost whose write is still waiting in the beat buffer has no cycle yet.
  // A packet may also have been read in the cycle of the write, but a lookup in F2 may not.
  function automatic int ghost_way(input int set, input logic [`DMI_TAG_W-1:0] tag, input int since,
                                   input bit same_cycle);
    for (int w = 0; w < Ways; w++)
      if (ghost_cycle[set][w] >= 0
          && (ghost_pending[set][w] || ghost_cycle[set][w] > since
              || (same_cycle && ghost_cycle[set][w] == since))
          && ghost_tag[set][w] == tag)
        return w;
    return -1;
  endfunction

  // A way retagged after a packet's F0 read and before the cycle in which the packet is taken no
  // longer holds the copy it read, so the packet's use neither touches the way nor clears its mark.
  // The copy retagged away must be the packet's line, because the packet hit that copy. A packet
  // that hits a line filled after the retag was read after it, later than its bound, which stays
  // at the first ITLB lookup when a block of the same start looked up in the cycle before.
  function automatic bit retagged_since(input int set, input int way, input int since,
                                        input logic [`DMI_TAG_W-1:0] tag);
    return ghost_cycle[set][way] > since && !ghost_pending[set][way] && ghost_cycle[set][way] < cycle
        && ghost_tag[set][way] == tag;
  endfunction

  // A line that F2 must have found for a block read in cycle read_bound: an L1I copy valid since
  // before the read (also one evicted after it), a buffer line valid since then, or an uncached
  // line buffer filled before it. Lines made valid after the read may be missed, so they are left
  // out. Returns where the line was, or an empty string.
  function automatic string line_available(input logic [`DMI_VA_W-1:0] vaddr, input line_t line,
                                           input int read_bound);
    int set;
    int way;
    set = int'(vaddr[`DMI_LINE_OFF_W+:`DMI_SET_W]);
    way = find_way(set, line_tag(line));
    if (way >= 0 && valid_cycle[set][way] < read_bound)
      return $sformatf("set %0d way %0d, valid from cycle %0d", set, way, valid_cycle[set][way]);
    for (int w = 0; w < Ways; w++)
      if (ghost_cycle[set][w] >= 0 && (ghost_pending[set][w] || ghost_cycle[set][w] > read_bound)
          && ghost_tag[set][w] == line_tag(line) && ghost_valid_cycle[set][w] < read_bound)
        return $sformatf("set %0d way %0d, valid from cycle %0d and evicted after the read", set, w,
                         ghost_valid_cycle[set][w]);
    if (Buffered)
      for (int e = 0; e < BufferLines; e++)
        if (buffer_now[e].valid && buffer_now[e].line == line && buffer_now[e].since < read_bound)
          return $sformatf("buffer line %0d, valid from cycle %0d", e, buffer_now[e].since);
    if (uncached_data.exists(line) && uncached_cycle[line] < read_bound)
      return $sformatf("an uncached line buffer, filled in cycle %0d", uncached_cycle[line]);
    return "";
  endfunction

  function automatic bit fault_line(input line_t line);
    foreach (head_fault_lines[i]) if (head_fault_lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // MSHR INDICES
  function automatic int first_free_slot(input int at);
    for (int i = 0; i < MSHR_COUNT; i++) if (slot_busy_until[i] < at) return i;
    return -1;
  endfunction

  function automatic int last_free_slot(input int at);
    for (int i = MSHR_COUNT - 1; i >= 0; i--) if (slot_busy_until[i] < at) return i;
    return -1;
  endfunction

  // A demand lookup in cycle at may reclaim a prefetch-class MSHR that is not presenting its AR,
  // had no beat of its own burst before that cycle, whose ID owes at most DrainRoom beats and
  // whose line is neither line of the lookup. Returns its record, or -1.
  function automatic int reclaimable(input int slot, input int at);
    if (slot < 0 || drain_before_r[slot] > DrainRoom || (ar_valid_prev && ar_id_prev == slot)) return -1;
    foreach (misses[m])
      if (misses[m].slot == slot && !misses[m].move && !misses[m].done
          && (misses[m].beats == 0 || (misses[m].beats == 1 && misses[m].first_beat_cycle == at))
          && misses[m].demand_until < at && !misses[m].denied && !lookup_holds(misses[m].line))
        return m;
    return -1;
  endfunction

  function automatic bit lookup_holds(input line_t line);
    for (int k = 0; k < 2; k++) if (lookup_known[k] && lookup_line[k] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int first_reclaimable(input int at);
    for (int i = 0; i < MSHR_COUNT; i++) if (reclaimable(i, at) >= 0) return i;
    return -1;
  endfunction

  function automatic int last_reclaimable(input int at);
    for (int i = MSHR_COUNT - 1; i >= 0; i--) if (reclaimable(i, at) >= 0) return i;
    return -1;
  endfunction

  // A reclaimed request leaves its line and way. Its burst, when its AR went out, is owed by the
  // ID and discarded, and an engine prefetch ends unused.
  function automatic void reclaim(input int m);
    int id;
    int beat_set;
    int beat_way;
    reclaims++;
    id = misses[m].id;
    if (trace_set >= 0)
      $display("tlm_icache %0d: MSHR %0d of line %s reclaimed, AR ID %0d, %0d beats, engine %0d merged %0d stale %0d",
               cycle, misses[m].slot, line_str(misses[m].line), id, misses[m].beats, misses[m].engine,
               misses[m].merged, misses[m].stale);
    // A first beat of the lookup cycle is owed too. It is still in the beat buffer, so its
    // eviction and mark clear are put back.
    if (id >= 0 && misses[m].beats == 1) begin
      drain[id] += 1;
      drain_last[id].push_back(1'b1);
      reclaims_drained++;
      reclaims_with_beat++;
      foreach (beat_queue[i])
        if (beat_queue[i].slot == id && !beat_queue[i].drained) begin
          if (beat_queue[i].set >= 0) begin
            valid_array[beat_queue[i].set][beat_queue[i].way]   = 1'b1;
            ghost_tag[beat_queue[i].set][beat_queue[i].way]     = beat_queue[i].ghost_tag_before;
            ghost_data[beat_queue[i].set][beat_queue[i].way]    = beat_queue[i].ghost_data_before;
            ghost_cycle[beat_queue[i].set][beat_queue[i].way]   = beat_queue[i].ghost_cycle_before;
            ghost_valid_cycle[beat_queue[i].set][beat_queue[i].way] = beat_queue[i].ghost_valid_before;
            ghost_pending[beat_queue[i].set][beat_queue[i].way] = 1'b0;
          end
          // the mark stands unless a packet used the old copy meanwhile
          if (beat_queue[i].unmarked && beat_queue[i].set >= 0) begin
            beat_set = beat_queue[i].set;
            beat_way = beat_queue[i].way;
            mark[beat_set][beat_way]       = ghost_mark[beat_set][beat_way];
            ghost_mark[beat_set][beat_way] = 1'b0;
          end else if (beat_queue[i].unmarked) begin
            mark[misses[m].set][misses[m].way] = 1'b1;
            model_unused--;
            owed_unused--;
          end
          beat_queue[i].slot        = -1;
          beat_queue[i].set         = -1;
          beat_queue[i].way         = -1;
          beat_queue[i].buffer_line = -1;
          beat_queue[i].first       = 1'b0;
          beat_queue[i].stale       = 1'b1;
          beat_queue[i].macro       = 1'b0;
          beat_queue[i].unmarked    = 1'b0;
          beat_queue[i].drained     = 1'b1;
        end
    end else if (id >= 0) begin
      drain[misses[m].id] += 2;
      drain_last[misses[m].id].push_back(1'b0);
      drain_last[misses[m].id].push_back(1'b1);
      reclaims_drained++;
    end
    if (misses[m].engine && !misses[m].merged && !misses[m].stale) begin
      model_unused++;
      owed_unused++;
    end
    misses.delete(m);
  endfunction

  // A stale MSHR, whether a fence.i or a use of its buffer line made it stale, is re-armed when a
  // lookup of its line finds an unheld way (or buffer line) and its ID owes at most DrainRoom
  // beats. A re-arm after the stale AR was accepted also waits while a beat that three earlier
  // such re-arms of the MSHR overtook is still in the beat buffer. The beats its burst still owes
  // are drained, and an AR not yet accepted serves the new request. Returns the MSHR index, or -1
  // to wait.
  function automatic int rearm(input int m, input int set, input int at);
    int slot;
    slot = misses[m].slot;
    if (misses[m].move || !misses[m].stale || slot < 0 || drain_before_r[slot] > DrainRoom)
      return -1;
    if (misses[m].id >= 0)
      foreach (beat_queue[i])
        if (beat_queue[i].overtaken_slot == slot && beat_queue[i].overtaken >= 3) begin
          rearms_waited++;
          return -1;
        end
    if (set >= 0 && plru_victim(set, at, 0) < 0) return -1;
    if (set < 0 && buffer_victim(at, 0) < 0) return -1;
    rearms++;
    if (misses[m].cancelled) cancelled_rearms++;
    if (trace_set >= 0)
      $display("tlm_icache %0d: stale MSHR %0d of line %s re-armed, AR ID %0d, %0d beats taken",
               cycle, slot, line_str(misses[m].line), misses[m].id, misses[m].beats);
    // the beats still owed follow the older owed bursts of the ID
    if (misses[m].id >= 0 && !misses[m].done) begin
      if (misses[m].beats == 0) drain_last[misses[m].id].push_back(1'b0);
      drain_last[misses[m].id].push_back(1'b1);
      drain[misses[m].id] += 2 - misses[m].beats;
    end
    // beats of the stale request still in the beat buffer leave it as drained beats do
    foreach (beat_queue[i]) begin
      if (misses[m].id >= 0 && beat_queue[i].overtaken_slot == slot) beat_queue[i].overtaken++;
      if (beat_queue[i].slot == slot && !beat_queue[i].drained) begin
        beat_queue[i].slot    = -1;
        beat_queue[i].stale   = 1'b1;
        beat_queue[i].macro   = 1'b0;
        beat_queue[i].drained = 1'b1;
        beat_queue[i].overtaken_slot = slot;
        beat_queue[i].overtaken = 1;
      end
    end
    misses.delete(m);
    return slot;
  endfunction

  // ALLOCATION
  function automatic void allocate(input line_t line, input int set, input int at, input int owner);
    miss_t miss;
    int    kind;
    int    way;
    int    other;
    kind  = pma_kind(line_tag(line));
    way   = plru_victim(set, at, 0);
    other = plru_victim(set, at, 2);
    if (other != way) uncertain_victims++;
    if (way >= 0 && valid_array[set][way])
      for (int w = 0; w < Ways; w++)
        if (!valid_array[set][w] && !way_held(set, w, at, 0)) begin
          invalid_passed++;
          break;
        end
    if (set == trace_set)
      $display("tlm_icache %0d: set %0d allocation of line %s victim way %0d plru %b", cycle, set,
               line_str(line), way, plru[set]);
    plru_touch(set, way, "allocation");
    allocations++;
    miss.line        = line;
    miss.set         = set;
    miss.way         = way;
    miss.id          = -1;
    miss.cacheable   = kind == 2;
    miss.denied      = kind == 0 || !pmp_allows(line, at < cycle);
    miss.stale       = 1'b0;
    miss.cancelled   = 1'b0;
    miss.error       = 1'b0;
    miss.critical    = 1'b0;
    miss.done        = 1'b0;
    miss.dropped     = 1'b0;
    miss.undone      = 1'b0;
    miss.beats       = 0;
    miss.first_beat_cycle = -1;
    miss.alloc_cycle = at;
    miss.hold_until  = 0;
    miss.owner       = owner;
    miss.owner_cycle = at;
    miss.slot        = -1;
    miss.demand_until = owner >= 0 ? WritePending : -1;
    miss.engine      = 1'b0;
    miss.merged      = 1'b0;
    miss.buffer_line = -1;
    miss.move        = 1'b0;
    miss.released    = 1'b0;
    miss.step_cycle  = 0;
    // a demand lookup is seen a cycle late, so one of the fence's own cycle is made stale here
    if (at <= fence_cycle) begin
      miss.stale   = 1'b1;
      miss.dropped = 1'b1;
      miss.way     = -1;
    end
    misses.push_back(miss);
  endfunction

  // PREFETCH BUFFER
  function automatic int buffer_find(input buffer_entry_t lines[BufferLines], input line_t line);
    for (int e = 0; e < BufferLines; e++) if (lines[e].valid && lines[e].line == line) return e;
    return -1;
  endfunction

  function automatic bit buffer_held(input int entry, input int at, input int slack);
    foreach (misses[m])
      if (misses[m].buffer_line == entry && (!misses[m].done || at <= misses[m].hold_until + slack))
        return 1'b1;
    return 1'b0;
  endfunction

  // Tree over 16 lines in heap order (node n has children 2n+1 and 2n+2). A bit of 0 sends the
  // victim to the lower half of its subtree.
  function automatic void buffer_touch(input int entry);
    int node = 0;
    int low = 0;
    for (int size = BufferLines; size > 1; size = size / 2) begin
      if (entry < low + size / 2) begin
        buffer_plru[node] = 1'b1;
        node = 2 * node + 1;
      end else begin
        buffer_plru[node] = 1'b0;
        low  = low + size / 2;
        node = 2 * node + 2;
      end
    end
  endfunction

  function automatic int buffer_victim(input int at, input int slack);
    bit held[BufferLines];
    bit lower_free;
    bit upper_free;
    bit any_free;
    int node;
    int low;
    any_free = 1'b0;
    for (int e = 0; e < BufferLines; e++) begin
      held[e] = buffer_held(e, at, slack) || buffer_now[e].pend;
      any_free |= !held[e];
    end
    if (!any_free) return -1;
    for (int e = 0; e < BufferLines; e++) if (!buffer_now[e].valid && !held[e]) return e;
    node = 0;
    low  = 0;
    for (int size = BufferLines; size > 1; size = size / 2) begin
      lower_free = 1'b0;
      upper_free = 1'b0;
      for (int e = low; e < low + size / 2; e++) lower_free |= !held[e];
      for (int e = low + size / 2; e < low + size; e++) upper_free |= !held[e];
      if (!lower_free || (buffer_plru[node] && upper_free)) begin
        low  = low + size / 2;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  function automatic void allocate_buffer(input line_t line, input int at);
    miss_t miss;
    int    entry;
    bit    full;
    entry = buffer_victim(at, 0);
    if (entry != buffer_victim(at, 2)) uncertain_buffer_victims++;
    if (entry < 0) begin
      report($sformatf("prefetch of line %s", line_str(line)), "no allocation with every buffer line held",
             "an allocation");
      return;
    end
    full = 1'b1;
    for (int e = 0; e < BufferLines; e++) full &= buffer_now[e].valid;
    if (full) full_buffer_allocations++;
    buffer_touch(entry);
    buffer_allocations++;
    if (trace_set >= 0)
      $display("tlm_icache %0d: buffer line %0d allocated to line %s plru %b", cycle, entry,
               line_str(line), buffer_plru);
    miss.line        = line;
    miss.set         = -1;
    miss.way         = -1;
    miss.id          = -1;
    miss.cacheable   = pma_kind(line_tag(line)) == 2;
    miss.denied      = pma_kind(line_tag(line)) == 0;
    miss.stale       = 1'b0;
    miss.cancelled   = 1'b0;
    miss.error       = 1'b0;
    miss.critical    = 1'b0;
    miss.done        = 1'b0;
    miss.dropped     = 1'b0;
    miss.undone      = 1'b0;
    miss.beats       = 0;
    miss.first_beat_cycle = -1;
    miss.alloc_cycle = at;
    miss.hold_until  = 0;
    miss.owner       = -1;
    miss.owner_cycle = at;
    miss.slot        = first_free_slot(at);
    miss.demand_until = -1;
    miss.engine      = 1'b1;
    miss.merged      = 1'b0;
    miss.buffer_line = entry;
    miss.move        = 1'b0;
    miss.released    = 1'b0;
    miss.step_cycle  = 0;
    misses.push_back(miss);
  endfunction

  function automatic bit move_live(input int at);
    foreach (misses[m]) if (misses[m].move && (!misses[m].done || at <= misses[m].hold_until)) return 1'b1;
    return 1'b0;
  endfunction

  // A block in F2 that takes a line from this buffer line keeps the line valid until its packet
  // is accepted, so a first beat into it and a move's release wait. This holds for a packet held
  // by predecode backpressure and for a lookup of this cycle that drives no packet because its
  // other line misses, also in the cycle of a backend redirect or fence, but not for a block that
  // a partial flush drops in that cycle.
  function automatic bit held_packet_uses(input int entry, input bit accepted = 1'b0);
    int read_bound;
    if (!buffer_now[entry].valid) return 1'b0;
    if (ic_pkt_valid && dl_pkt_ready == accepted) begin
      if (ftq_partial_flush && ptr_younger(int'(ic_pkt_ptr), int'(ftq_partial_flush_ptr), FtqEntries))
        return 1'b0;
      read_bound = 0;
      foreach (blocks[b]) if (blocks[b].ptr == int'(ic_pkt_ptr)) read_bound = blocks[b].read_bound;
      return block_uses(entry, ic_pkt_start, read_bound);
    end
    if (!accepted && !ic_pkt_valid && lk_fire && blocks.size() > 0
        && !(ftq_partial_flush && ptr_younger(blocks[0].ptr, int'(ftq_partial_flush_ptr), FtqEntries)))
      return block_uses(entry, blocks[0].start, blocks[0].read_bound);
    return 1'b0;
  endfunction

  function automatic bit block_uses(input int entry, input logic [`DMI_VA_W-1:0] start,
                                    input int read_bound);
    logic [`DMI_VA_W-1:0] vaddr;
    line_t line;
    int    set;
    int    way;
    for (int i = 0; i < 2; i++) begin
      if (i == 1 && int'(start[`DMI_LINE_OFF_W-1:0]) <= `DMI_LINE_BYTES - `DMI_BLOCK_BYTES) break;
      vaddr = {start[`DMI_VA_W-1:`DMI_LINE_OFF_W] + (`DMI_VA_W-`DMI_LINE_OFF_W)'(i), `DMI_LINE_OFF_W'(0)};
      if (!translate(vaddr, line) || line != buffer_now[entry].line) continue;
      set = int'(vaddr[`DMI_LINE_OFF_W+:`DMI_SET_W]);
      way = find_way(set, line_tag(line));
      if (way < 0 || move_valid_cycle[set][way] >= read_bound) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A line delivered from the buffer is used, touches its buffer line and may start a move. The
  // use marks the line pending until it leaves the buffer, and a prefetch refill that holds the
  // line and has written no beat turns stale, so the line is kept for its move. A refill whose
  // burst has arrived but waits in the beat buffer has written nothing yet, so it turns stale too.
  function automatic void buffer_use(input int entry, input line_t line, input int set);
    int    way;
    bit    held;
    buffer_hits++;
    if (trace_set >= 0)
      $display("tlm_icache %0d: buffer line %0d used by line %s, used before %0d", cycle, entry,
               line_str(line), buffer_now[entry].used);
    buffer_touch(entry);
    if (buffer_now[entry].valid && buffer_now[entry].line == line && !buffer_now[entry].used) begin
      model_used++;
      owed_used++;
    end
    if (buffer[entry].valid && buffer[entry].line == line) begin
      buffer[entry].used     = 1'b1;
      buffer[entry].pend     = 1'b1;
      buffer[entry].pend_set = set;
    end
    // the move of the use sees the refill it makes stale as still holding the line
    held = buffer_held(entry, cycle, 0);
    foreach (misses[m])
      if (misses[m].buffer_line == entry && !misses[m].move && !misses[m].stale
          && (!misses[m].done || misses[m].hold_until == WritePending) && misses[m].line != line) begin
        if (trace_set >= 0)
          $display("tlm_icache %0d: refill of line %s into used buffer line %0d made stale", cycle,
                   line_str(misses[m].line), entry);
        cancelled_refills++;
        foreach (beat_queue[i])
          if (beat_queue[i].slot == misses[m].id && !beat_queue[i].drained
              && beat_queue[i].buffer_line == entry) begin
            beat_queue[i].buffer_line = -1;
            beat_queue[i].stale       = 1'b1;
          end
        misses[m].stale       = 1'b1;
        misses[m].cancelled   = 1'b1;
        misses[m].buffer_line = -1;
      end
    // A move may start in the cycle of a fence.i, which makes it stale below before its first write
    if (move_started || move_live(cycle) || line_miss(line, cycle) >= 0 || held) return;
    way = plru_victim(set, cycle, 0);
    if (way < 0) return;
    start_move(entry, line, set, way, "move");
  endfunction

  function automatic void start_move(input int entry, input line_t line, input int set,
                                     input int way, input string why);
    miss_t miss;
    if (trace_set >= 0)
      $display("tlm_icache %0d: set %0d %s of line %s from buffer line %0d to way %0d", cycle, set,
               why, line_str(line), entry, way);
    // a pending move touches on the second update port, after this cycle's hits
    if (why == "pending move") begin
      late_touch_set = set;
      late_touch_way = way;
    end else begin
      plru_touch(set, way, why);
    end
    move_started = 1'b1;
    moves_started++;
    miss.line        = line;
    miss.set         = set;
    miss.way         = way;
    miss.id          = -2;
    miss.cacheable   = 1'b1;
    miss.denied      = 1'b0;
    miss.stale       = 1'b0;
    miss.cancelled   = 1'b0;
    miss.error       = 1'b0;
    miss.critical    = 1'b0;
    miss.done        = 1'b0;
    miss.dropped     = 1'b0;
    miss.undone      = 1'b0;
    miss.beats       = 0;
    miss.first_beat_cycle = -1;
    miss.alloc_cycle = cycle;
    miss.hold_until  = 0;
    miss.owner       = -1;
    miss.owner_cycle = cycle;
    miss.slot        = -1;
    miss.demand_until = -1;
    miss.engine      = 1'b0;
    miss.merged      = 1'b0;
    miss.buffer_line = entry;
    miss.move        = 1'b1;
    miss.released    = 1'b0;
    miss.step_cycle  = cycle;
    miss.half0       = buffer_now[entry].data[0+:`DMI_HALF_LINE_W];
    miss.half1       = buffer_now[entry].data[`DMI_HALF_LINE_W+:`DMI_HALF_LINE_W];
    misses.push_back(miss);
  endfunction

  // Lines of the head block that F2 found missing, without a record and with an MSHR and a way
  // to spare. A line evicted after the block's earliest read may have hit at F0, so it is
  // allocated only when nothing else explains the pulse.
  // A lookup that a backend redirect or fence dropped in its own cycle keeps its reclaims and
  // the PLRU touches of its victims, but its merges are undone and its new MSHRs free two
  // cycles after the lookup without an AR.
  function automatic void demand_pulse(input block_t head, input int at, input bit undone_all = 1'b0,
                                       input bit undone_hi = 1'b0);
    bit    undone;
    logic [`DMI_VA_W-1:0] vaddr[2];
    line_t line[2];
    int    set[2];
    int    count;
    int    explained;
    bit    maybe[2];
    bit    fresh[2];
    int    m;
    string found;
    int    first_free;
    int    last_free;
    int    first_rec;
    int    last_rec;
    int    cand_a;
    int    cand_b;
    int    taken;
    int    slot;
    int    reclaimed[$];
    pulses++;
    found = "";
    if (trace_set >= 0)
      $display("tlm_icache %0d: ic_demand_miss for block %h ptr %0d read from %0d", cycle, head.start,
               head.ptr, head.read_bound);
    count = needs_second(head) ? 2 : 1;
    vaddr[0] = {head.start[`DMI_VA_W-1:`DMI_LINE_OFF_W], `DMI_LINE_OFF_W'(0)};
    vaddr[1] = vaddr[0] + `DMI_VA_W'(`DMI_LINE_BYTES);
    explained = 0;
    for (int i = 0; i < 2; i++) begin
      maybe[i] = 1'b0;
      fresh[i] = 1'b0;
    end
    for (int i = 0; i < count; i++) begin
      int hit_way;
      undone = undone_all || (i == 1 && undone_hi);
      if (!translate(vaddr[i], line[i])) break;
      set[i] = int'(vaddr[i][`DMI_LINE_OFF_W+:`DMI_SET_W]);
      if (fault_line(line[i])) break;
      m = line_miss(line[i], at);
      // A forced prefetch can fill the buffer while the L1I holds the line. F2 hit that copy, so
      // the line is no missing line and neither merges nor counts late.
      hit_way = find_way(set[i], line_tag(line[i]));
      if (m >= 0 && !misses[m].move && hit_way >= 0 && hit_way != misses[m].way) begin
        found = {found, $sformatf(" line %s hits set %0d way %0d beside its record", line_str(line[i]),
                                  set[i], hit_way)};
        hits_beside_record++;
        continue;
      end
      if (m >= 0 && misses[m].stale && !misses[m].move) begin
        bit stale_ar_out;
        stale_ar_out = misses[m].id >= 0;
        slot = rearm(m, set[i], at);
        if (slot >= 0) begin
          allocate(line[i], set[i], at, head.serial);
          misses[$].slot = slot;
          slot_busy_until[slot] = WritePending;
          // A dropped lookup's re-arm that would send a new AR frees like an allocation, and one
          // that kept its stale AR stays live in the prefetch class.
          if (undone && stale_ar_out) misses[$].undone = 1'b1;
          if (undone && !stale_ar_out) begin
            misses[$].owner        = -1;
            misses[$].demand_until = -1;
          end
          explained++;
          continue;
        end
      end
      if (line_miss(line[i], at) >= 0) begin
        m = line_miss(line[i], at);
        // merge into a live MSHR still receiving data in the lookup cycle, else wait
        if (undone) begin
          // only a merge that met the last write in the lookup cycle leaves the line as merged,
          // and neither counts as late
          if (misses[m].buffer_line >= 0 && misses[m].done && misses[m].hold_until != WritePending
              && misses[m].hold_until - DoneCycles == at && buffer[misses[m].buffer_line].valid
              && buffer[misses[m].buffer_line].line == line[i])
            buffer[misses[m].buffer_line].used = 1'b1;
        end else if (!misses[m].move && !misses[m].stale
            && (!misses[m].done || misses[m].hold_until - DoneCycles >= at)) begin
          if (trace_set >= 0)
            $display("tlm_icache %0d: line %s merges into the record of cycle %0d, engine %0d merged %0d",
                     cycle, line_str(line[i]), misses[m].alloc_cycle, misses[m].engine, misses[m].merged);
          misses[m].owner       = head.serial;
          misses[m].owner_cycle = at;
          misses[m].demand_until = WritePending;
          if (misses[m].engine && !misses[m].merged) begin
            model_late++;
            owed_late++;
          end
          misses[m].merged = 1'b1;
          // the pulse comes a cycle after a merge that met the last write, which set the used bit
          if (misses[m].buffer_line >= 0 && misses[m].done && buffer[misses[m].buffer_line].valid
              && buffer[misses[m].buffer_line].line == line[i])
            buffer[misses[m].buffer_line].used = 1'b1;
        end
        merges++;
        explained++;
        continue;
      end
      if (find_way(set[i], line_tag(line[i])) >= 0) begin
        found = {found, $sformatf(" line %s hits set %0d way %0d", line_str(line[i]), set[i],
                                  find_way(set[i], line_tag(line[i])))};
        continue;
      end
      if (Buffered && buffer_find(buffer_prev, line[i]) >= 0) begin
        found = {found, $sformatf(" line %s hits buffer line %0d", line_str(line[i]),
                                  buffer_find(buffer_prev, line[i]))};
        continue;
      end
      if (uncached_data.exists(line[i])) continue;
      if (ghost_way(set[i], line_tag(line[i]), head.read_bound, 1'b0) >= 0) maybe[i] = 1'b1;
      else fresh[i] = 1'b1;
    end
    // Both lines of the lookup, the second needed or not, keep their MSHRs out of the reclaim
    // candidates. A second line on a page the model has not seen translated is left out.
    for (int k = 0; k < 2; k++) lookup_known[k] = translate(vaddr[k], lookup_line[k]);
    // Fresh lines first, because a line read before its eviction hit on the old copy. The two
    // candidates are the lowest and the highest free MSHR, or the free one and the lowest
    // reclaimable one, or the lowest and the highest reclaimable one. The first line to allocate
    // takes the first candidate, and a second line the other one.
    first_free = first_free_slot(at);
    last_free  = last_free_slot(at);
    first_rec  = first_reclaimable(at);
    last_rec   = last_reclaimable(at);
    cand_a     = first_free >= 0 ? first_free : first_rec;
    cand_b     = (first_free >= 0 && first_free != last_free) ? last_free :
                 first_free >= 0 ? first_rec : (first_rec != last_rec ? last_rec : -1);
    taken      = -1;
    for (int pass = 0; pass < 2; pass++)
      for (int i = 0; i < count; i++) begin
        undone = undone_all || (i == 1 && undone_hi);
        if (pass == 0 ? !fresh[i] : !(maybe[i] && explained == 0)) continue;
        if (maybe[i]) uncertain_lines++;
        slot = taken >= 0 ? cand_b : cand_a;
        if (slot < 0 || plru_victim(set[i], at, 0) < 0) begin
          found = {found, $sformatf(" line %s has no free MSHR or way in set %0d", line_str(line[i]), set[i])};
          continue;
        end
        taken = slot;
        if (slot_busy_until[slot] >= at) reclaimed.push_back(reclaimable(slot, at));
        allocate(line[i], set[i], at, head.serial);
        misses[$].slot = slot;
        misses[$].undone = undone;
        slot_busy_until[slot] = WritePending;
        explained++;
      end
    // the reclaimed records leave after the victims were chosen beside them
    reclaimed.rsort();
    foreach (reclaimed[k]) reclaim(reclaimed[k]);
    lookup_known[0] = 1'b0;
    lookup_known[1] = 1'b0;
    if (explained == 0 && check_replacement != 0 && !undone_all)
      report($sformatf("ic_demand_miss for block %h ptr %0d", head.start, head.ptr),
             "a line to allocate or merge", found.len() > 0 ? found : " no translated line");
  endfunction

  function automatic reuse_key_t reuse_key(input line_t line, input int set);
    return {line, `DMI_SET_W'(set)};
  endfunction

  // An AR of a line used since its last AR, with no event in its set and no fence.i since then
  function automatic void reuse_request(input line_t line, input int set);
    reuse_key_t key;
    reuse_t     entry;
    key = reuse_key(line, set);
    refetch_checked++;
    if (reuse.exists(key) && reuse[key].used && reuse[key].set_events == set_events[set]
        && reuse[key].fences == fences_seen) begin
      refetches++;
      mismatches++;
      dmi_tlm_pkg::icache_mismatches++;
      dmi_tlm_pkg::icache_refetches++;
      // shown without $error, so that the run goes on and counts every one
      if (refetches <= RefetchShown)
        $display("ERROR tlm_icache mismatch at cycle %0d: AR for line %s set %0d: expected a hit, seen a second AR (requested in cycle %0d, used from the %s in cycle %0d, no other line of the set and no fence.i since)",
                 cycle, line_str(line), set, reuse[key].request_cycle,
                 reuse[key].from_buffer ? "prefetch buffer" : "L1I", reuse[key].use_cycle);
    end
    set_events[set]++;
    entry.set_events    = set_events[set];
    entry.fences        = fences_seen;
    entry.used          = 1'b0;
    entry.from_buffer   = 1'b0;
    entry.request_cycle = cycle;
    entry.use_cycle     = -1;
    reuse[key] = entry;
  endfunction

  // A packet line taken from the current copy. A use of another line may place it in the set.
  function automatic void reuse_packet(input line_t line, input int set, input bit from_buffer);
    reuse_key_t key;
    bit         clean;
    key = reuse_key(line, set);
    clean = reuse.exists(key) && reuse[key].set_events == set_events[set];
    set_events[set]++;
    if (!reuse.exists(key)) return;
    if (clean) reuse[key].set_events = set_events[set];
    if (!reuse[key].used) begin
      reuse[key].use_cycle   = cycle;
      reuse[key].from_buffer = from_buffer;
    end
    reuse[key].used = 1'b1;
  endfunction

  // PACKET CHECK
  function automatic void check_line(input logic [`DMI_VA_W-1:0] vaddr, input int first_byte,
                                     input int last_byte, input logic [`DMI_FAULT_W-1:0] fault,
                                     input int read_bound, input bit error_fault, input string which);
    line_t               line;
    logic [LineBits-1:0] expected;
    int                  set;
    int                  way;
    int                  line_byte;
    if (fault != `DMI_FAULT_NONE) begin
      // PMP or PMA deny of a hit still touches its way
      if (fault == `DMI_FAULT_ACCESS && !error_fault && translate(vaddr, line)) begin
        set = int'(vaddr[`DMI_LINE_OFF_W+:`DMI_SET_W]);
        way = find_way(set, line_tag(line));
        if (way >= 0 && pma_kind(line_tag(line)) != 1 && !retagged_since(set, way, read_bound, line_tag(line))) begin
          plru_touch(set, way, "denied hit");
          if (mark[set][way]) begin
            model_used++;
            owed_used++;
            mark[set][way] = 1'b0;
          end
        end else if (way < 0 && Buffered && buffer_find(buffer_now, line) >= 0) begin
          buffer_use(buffer_find(buffer_now, line), line, set);
        end
      end
      return;
    end
    if (!translate(vaddr, line)) begin
      report($sformatf("%s line of packet %h", which, ic_pkt_start), "a translated page",
             "no lookup of the page");
      return;
    end
    set = int'(vaddr[`DMI_LINE_OFF_W+:`DMI_SET_W]);
    way = find_way(set, line_tag(line));
    lines_compared++;
    // a way that a move made valid after the F0 read was not seen, so the buffer served it
    if (way >= 0 && move_valid_cycle[set][way] >= read_bound && buffer_find(buffer_now, line) >= 0)
      way = -1;
    if (way < 0 && Buffered && buffer_find(buffer_now, line) >= 0
        && ghost_way(set, line_tag(line), read_bound, 1'b1) < 0) begin
      expected = buffer_now[buffer_find(buffer_now, line)].data;
      buffer_use(buffer_find(buffer_now, line), line, set);
      reuse_packet(line, set, 1'b1);
    end else if (way >= 0) begin
      expected = data_array[set][way];
      hits_checked++;
      reuse_packet(line, set, 1'b0);
      if (retagged_since(set, way, read_bound, line_tag(line))) begin
        hits_after_retag++;
      end else begin
        plru_touch(set, way, "hit");
        if (mark[set][way]) begin
          model_used++;
          owed_used++;
          mark[set][way] = 1'b0;
        end
      end
    end else if (uncached_data.exists(line)) begin
      expected = uncached_data[line];
    end else if (ghost_way(set, line_tag(line), read_bound, 1'b1) >= 0) begin
      way = ghost_way(set, line_tag(line), read_bound, 1'b1);
      expected = ghost_data[set][way];
      hits_before_eviction++;
      if (retagged_since(set, way, read_bound, line_tag(line))) begin
        hits_after_retag++;
      end else begin
        plru_touch(set, way, "hit before eviction");
        if (ghost_mark[set][way]) begin
          model_used++;
          owed_used++;
          ghost_mark[set][way] = 1'b0;
        end
      end
    end else if (fill_data.exists(line) && check_replacement == 0) begin
      expected = fill_data[line];
      way_free_lines++;
    end else begin
      report($sformatf("%s line %s of packet %h ptr %0d", which, line_str(line), ic_pkt_start, ic_pkt_ptr),
             fill_data.exists(line) ? "a miss (line evicted)" : "a miss (line never filled since fence.i)",
             "a hit");
      return;
    end
    for (int b = first_byte; b <= last_byte; b++) begin
      line_byte = int'(vaddr[`DMI_LINE_OFF_W-1:0]) + b - first_byte;
      if (ic_pkt_data[8*b+:8] !== expected[8*line_byte+:8]) begin
        report($sformatf("%s line byte %0d of packet %h ptr %0d", which, b, ic_pkt_start, ic_pkt_ptr),
               $sformatf("%h", expected[8*line_byte+:8]), $sformatf("%h", ic_pkt_data[8*b+:8]));
        return;
      end
    end
  endfunction

  function automatic void clear_state();
    fence_cycle = -1;
    evict_mark_set.delete();
    evict_mark_way.delete();
    reuse.delete();
    fences_seen = 0;
    foreach (set_events[s]) set_events[s] = 0;
    for (int s = 0; s < SETS; s++) begin
      plru[s] = '0;
      for (int w = 0; w < Ways; w++) begin
        mark[s][w] = 1'b0;
        ghost_mark[s][w] = 1'b0;
        valid_array[s][w] = 1'b0;
        ghost_cycle[s][w] = -1;
        ghost_pending[s][w] = 1'b0;
        move_valid_cycle[s][w] = -1;
        valid_cycle[s][w] = WritePending;
        ghost_valid_cycle[s][w] = WritePending;
      end
    end
    for (int e = 0; e < BufferLines; e++) begin
      buffer[e].valid = 1'b0;
      buffer[e].used  = 1'b0;
      buffer[e].pend  = 1'b0;
    end
    buffer_now   = buffer;
    buffer_prev  = buffer;
    buffer_plru  = '0;
    owed_used    = 0;
    owed_late    = 0;
    owed_unused  = 0;
    stall_used   = 0;
    stall_late   = 0;
    stall_unused = 0;
    beat_queue.delete();
    misses.delete();
    foreach (slot_busy_until[i]) begin
      slot_busy_until[i] = -10;
      drain[i] = 0;
      drain_before_r[i] = 0;
      drain_last[i].delete();
    end
    ar_valid_prev = 1'b0;
    // A reset empties the ITLB, and a line can miss only once its page is translated again
    page_map.delete();
    reverse_map.delete();
    blocks.delete();
    head_fault_lines.delete();
    alloc_head_valid = 1'b0;
    lookup_before    = 1'b0;
    drop_before      = 1'b0;
    fence_lookup_before = 1'b0;
    f1_before        = 1'b0;
    read_pointer     = 0;
    fill_data.delete();
    uncached_data.delete();
  endfunction

  // CYCLE
  always @(posedge clk) begin
    logic [`DMI_VA_W-1:0] vaddr;
    logic [`DMI_VA_W-1:0] hi_addr;
    line_t  line;
    block_t head;
    bit     head_valid;
    bit     pkt_second;  // the packet's block ends past its first line
    bit     pkt_short_target;  // a redirect target that may leave without its second line
    int     read_bound;
    int     id;
    int     lo_bytes;
    int     set;
    int     way;
    int     half;
    int     m;
    int     rearmed;  // MSHR a prefetch re-arms, or -1
    bit     error_lo;
    bit     error_hi;
    bit     macro_written;
    int     first_set;  // set of the first line of this cycle's packet, or -1
    logic [2:0] first_plru;  // its tree before the packet's touches
    logic [2:0] hit_plru;  // its tree after them

    if (rst) begin
      cycle = 0;
      clear_state();
    end else begin
      cycle++;
      // An override ends its block at the new exit from this cycle on
      if (ftq_ovr_valid)
        foreach (blocks[b]) if (blocks[b].ptr == int'(ftq_ovr_ptr)) blocks[b].offset = int'(ftq_ovr_offset);
      head_valid = blocks.size() > 0;
      if (head_valid) head = blocks[0];
      move_started = 1'b0;
      macro_written = 1'b0;
      first_set = -1;

      buffer_prev = buffer_now;
      buffer_now  = buffer;

      // ALLOCATIONS OF THE PREVIOUS CYCLE
      // They come ahead of this cycle's writes, because a reclaim takes a first beat that
      // arrived in the lookup cycle as owed, and an owed beat leaves the beat buffer unwritten.
      if (fence_lookup_before) begin
        if (ic_demand_miss)
          report("ic_demand_miss", "no event for a lookup that a fence.i dropped", "an event");
      end else if (lookup_before && drop_before) begin
        if (ic_demand_miss)
          report("ic_demand_miss", "no event for a lookup that a redirect or fence dropped", "an event");
        if (alloc_head_valid) demand_pulse(alloc_head, cycle - 1, 1'b1);
      end else if (ic_demand_miss) begin
        // an override of this cycle that ends the block in its first line undoes the second line
        if (alloc_head_valid && lk_drop_hi
            && !(ftq_ovr_valid && int'(ftq_ovr_ptr) == alloc_head.ptr
                 && !exit_past(alloc_head.start, int'(ftq_ovr_offset))))
          report($sformatf("second line of the lookup of block %h ptr %0d", alloc_head.start, alloc_head.ptr),
                 "kept, no override ends the block in its first line", "undone");
        if (alloc_head_valid) demand_pulse(alloc_head, cycle - 1, 1'b0, lk_drop_hi);
        else if (check_replacement != 0)
          report("ic_demand_miss", "a block at the head of the fetch buffer", "none");
      end
      alloc_head       = head;
      alloc_head_valid = head_valid;
      lookup_before    = lk_fire;
      drop_before      = ftq_flush_all;
      fence_lookup_before = 1'b0;

      // BEAT WRITES
      if (beat_queue.size() > 0 && beat_queue[0].arrival < cycle
          && !(beat_queue[0].macro && redirect_read)
          && !(beat_queue[0].buffer_line >= 0 && beat_queue[0].first && !beat_queue[0].stale
               && (held_packet_uses(beat_queue[0].buffer_line)
                   || held_packet_uses(beat_queue[0].buffer_line, 1'b1)))) begin
        beat_t beat;
        beat = beat_queue.pop_front();
        macro_written = beat.macro;
        if (beat.buffer_line >= 0 && !beat.stale) begin
          if (beat.first) begin
            // a line that the accepted packet of this cycle takes counts as used only
            if (buffer[beat.buffer_line].valid && !buffer[beat.buffer_line].used
                && !held_packet_uses(beat.buffer_line, 1'b1)) begin
              model_unused++;
              owed_unused++;
            end
            buffer[beat.buffer_line].valid = 1'b0;
            buffer[beat.buffer_line].used  = 1'b0;
            buffer[beat.buffer_line].pend  = 1'b0;
            buffer[beat.buffer_line].line  = beat.line;
          end
          if (trace_set >= 0)
            $display("tlm_icache %0d: buffer line %0d beat of line %s first %0d last %0d error %0d",
                     cycle, beat.buffer_line, line_str(beat.line), beat.first, beat.last, beat.error);
          if (beat.last && !beat.error && !fn_fencei) begin
            buffer[beat.buffer_line].valid = 1'b1;
            buffer[beat.buffer_line].since = cycle;
            buffer[beat.buffer_line].data  = beat.data;
            // a line that a demand merged into counted as late and arrives used
            foreach (misses[i])
              if (misses[i].line == beat.line && misses[i].buffer_line == beat.buffer_line && !misses[i].move)
                buffer[beat.buffer_line].used = misses[i].merged;
          end
        end
        if (beat.set >= 0 && ghost_pending[beat.set][beat.way]) begin
          ghost_cycle[beat.set][beat.way]   = cycle;
          ghost_pending[beat.set][beat.way] = 1'b0;
          if (ghost_mark[beat.set][beat.way]) begin
            evict_mark_set.push_back(beat.set);
            evict_mark_way.push_back(beat.way);
          end
        end
        if (beat.fill_set >= 0 && !beat.stale && !beat.drained && !beat.error
            && tag_array[beat.fill_set][beat.fill_way] == line_tag(beat.line))
          valid_cycle[beat.fill_set][beat.fill_way] = cycle;
        if (beat.last && beat.slot >= 0) slot_busy_until[beat.slot] = cycle + DoneCycles;
        if (beat.last) begin
          foreach (misses[i])
            if (misses[i].line == beat.line && misses[i].done && misses[i].hold_until == WritePending)
              misses[i].hold_until = cycle + DoneCycles;
          // error fault only for the parked head that allocated or merged earlier
          if (beat.error && !beat.stale && head_valid && head.serial == beat.owner
              && beat.owner_cycle < cycle && ic_miss_parked)
            head_fault_lines.push_back(beat.line);
        end
      end

      // MOVE WRITES
      // A live move writes half 0 and then half 1, each in a cycle after its last step without a
      // redirect read or an L1I refill write. A stale move steps on without the macro port.
      foreach (misses[i])
        if (misses[i].move && !misses[i].done && cycle > misses[i].step_cycle
            && (misses[i].stale || !(macro_written || redirect_read))) begin
          misses[i].step_cycle = cycle;
          misses[i].beats++;
          set = misses[i].set;
          way = misses[i].way;
          if (!misses[i].stale) moves_written++;
          if (!misses[i].stale && misses[i].beats == 1) begin
            if (valid_array[set][way]) begin
              ghost_tag[set][way]     = tag_array[set][way];
              ghost_data[set][way]    = data_array[set][way];
              ghost_cycle[set][way]   = cycle;
              ghost_pending[set][way] = 1'b0;
              ghost_valid_cycle[set][way] = valid_cycle[set][way];
            end
            valid_array[set][way] = 1'b0;
            mark[set][way]        = 1'b0;
            tag_array[set][way]   = line_tag(misses[i].line);
          end
          if (!misses[i].stale && misses[i].beats == 2) begin
            data_array[set][way]       = {misses[i].half1, misses[i].half0};
            valid_array[set][way]      = !fn_fencei;
            move_valid_cycle[set][way] = cycle;
            valid_cycle[set][way]      = cycle;
            if (trace_set >= 0)
              $display("tlm_icache %0d: set %0d way %0d filled by a move of line %s", cycle, set, way,
                       line_str(misses[i].line));
          end
          if (misses[i].beats == 2) begin
            misses[i].done       = 1'b1;
            misses[i].hold_until = cycle + DoneCycles;
          end
        end

      // PENDING MOVES
      // The lowest line pending at the start of the cycle before moves when it is still pending,
      // in a cycle without a buffer use, lookup, second-line touch or prefetch acceptance, with
      // no move live, an unheld way in its set and no other record on its buffer line. Its victim
      // is chosen before this cycle's hits touch the tree.
      if (Buffered && fence_cycle != cycle - 1 && !move_live(cycle) && !pf_yield && !pick_accept) begin
        int pick;
        pick = -1;
        for (int e = BufferLines - 1; e >= 0; e--) if (buffer_prev[e].pend) pick = e;
        if (pick >= 0 && buffer_now[pick].pend && !buffer_held(pick, cycle, 0)) begin
          way = plru_victim(buffer_now[pick].pend_set, cycle, 0);
          if (way >= 0) begin
            start_move(pick, buffer_now[pick].line, buffer_now[pick].pend_set, way, "pending move");
            pending_moves++;
          end
        end
      end

      // F1 LOOKUP, READ IN THE CYCLE BEFORE
      if (ic_tlb_valid[0] && !(f1_before && f1_start_before == ic_tlb_vaddr[`DMI_VA_W-1:0])) begin
        m = -1;
        for (int b = read_pointer; b < blocks.size(); b++)
          if (m < 0 && blocks[b].start == ic_tlb_vaddr[`DMI_VA_W-1:0]) m = b;
        for (int b = 0; b < blocks.size(); b++)
          if (m < 0 && blocks[b].start == ic_tlb_vaddr[`DMI_VA_W-1:0]) m = b;
        if (m >= 0) begin
          blocks[m].read_bound = cycle - 1;
          read_pointer = m + 1;
        end
      end
      f1_before       = ic_tlb_valid[0];
      f1_start_before = ic_tlb_vaddr[`DMI_VA_W-1:0];
      if (ic_miss_parked) read_pointer = 0;
      // a replay after a park waits for the second line
      if (ic_miss_parked && blocks.size() > 0) blocks[0].target = 1'b0;

      // RELEASED WAYS
      for (int i = misses.size() - 1; i >= 0; i--) begin
        if (!misses[i].cacheable && misses[i].alloc_cycle < cycle) misses[i].way = -1;
        if (misses[i].undone && misses[i].alloc_cycle + 1 < cycle) begin
          if (misses[i].slot >= 0) slot_busy_until[misses[i].slot] = misses[i].alloc_cycle + 1;
          misses.delete(i);
        end
        else if (misses[i].denied && misses[i].alloc_cycle < cycle) begin
          if (misses[i].slot >= 0) slot_busy_until[misses[i].slot] = misses[i].alloc_cycle + 1;
          misses.delete(i);
        end
        else if (misses[i].done && cycle > misses[i].hold_until + 2) misses.delete(i);
      end

      // TRANSLATIONS
      for (int i = 0; i < 2; i++) begin
        if (ic_tlb_valid[i] && tlb_hit[i] && tlb_fault[i*`DMI_FAULT_W+:`DMI_FAULT_W] == `DMI_FAULT_NONE) begin
          vaddr = ic_tlb_vaddr[i*`DMI_VA_W+:`DMI_VA_W];
          page_map[vaddr[`DMI_PAGE_OFF_W+:`DMI_VPN_W]] = tlb_ppn[i*`DMI_PPN_W+:`DMI_PPN_W];
          reverse_map[tlb_ppn[i*`DMI_PPN_W+:`DMI_PPN_W]] = vaddr[`DMI_PAGE_OFF_W+:`DMI_VPN_W];
        end
      end

      // DELIVERED PACKETS
      if (ic_pkt_valid && dl_pkt_ready) begin
        packets_compared++;
        dmi_tlm_pkg::icache_packets_compared++;
        read_bound = 0;
        pkt_second = 1'b1;
        pkt_short_target = 1'b0;
        m = -1;
        foreach (blocks[b]) if (blocks[b].ptr == int'(ic_pkt_ptr) && m < 0) m = b;
        if (m >= 0) begin
          read_bound = blocks[m].read_bound;
          pkt_second = exit_past(blocks[m].start, blocks[m].offset) ||
              (last_halfword(blocks[m].start) && ic_pkt_data[1:0] == 2'b11);
          pkt_short_target = blocks[m].target &&
              !(last_halfword(blocks[m].start) && ic_pkt_data[1:0] == 2'b11);
          for (int b = 0; b <= m; b++) void'(blocks.pop_front());
          read_pointer = read_pointer > m ? read_pointer - m - 1 : 0;
        end
        lo_bytes = `DMI_LINE_BYTES - int'(ic_pkt_start[`DMI_LINE_OFF_W-1:0]);
        hi_addr = {ic_pkt_start[`DMI_VA_W-1:`DMI_LINE_OFF_W] + 1'b1, `DMI_LINE_OFF_W'(0)};
        if (translate(ic_pkt_start, line)) error_lo = fault_line(line);
        else error_lo = 1'b0;
        if (translate(hi_addr, line)) error_hi = fault_line(line);
        else error_hi = 1'b0;
        head_fault_lines.delete();
        first_set  = int'(ic_pkt_start[`DMI_LINE_OFF_W+:`DMI_SET_W]);
        first_plru = plru[first_set];
        if (lo_bytes >= `DMI_BLOCK_BYTES) begin
          check_line(ic_pkt_start, 0, `DMI_BLOCK_BYTES - 1, ic_pkt_fault_lo, read_bound, error_lo, "lower");
        end else if (pkt_second && pkt_short_target && !ic_pkt_whole && ic_pkt_fault_hi == `DMI_FAULT_NONE) begin
          // a redirect target leaves F2 without its missing second line
          check_line(ic_pkt_start, 0, lo_bytes - 1, ic_pkt_fault_lo, read_bound, error_lo, "lower");
          if (ic_pkt_fault_lo != `DMI_FAULT_NONE)
            report($sformatf("short packet %h of a redirect target", ic_pkt_start), "no fault in its first line",
                   $sformatf("fault %0d", ic_pkt_fault_lo));
          // the second page may be left untranslated, because its walk waits for the final exit
          if (translate(hi_addr, line) && line_available(hi_addr, line, read_bound).len() > 0)
            report($sformatf("short packet %h ptr %0d of a redirect target", ic_pkt_start, ic_pkt_ptr),
                   $sformatf("its second line %s delivered", line_str(line)),
                   $sformatf("the line left out, although F2 had it in %s",
                             line_available(hi_addr, line, read_bound)));
          short_targets++;
        end else if (!pkt_second) begin
          // a block that ends in its first line reports no fault for the second
          check_line(ic_pkt_start, 0, lo_bytes - 1, ic_pkt_fault_lo, read_bound, error_lo, "lower");
          if (ic_pkt_fault_lo == `DMI_FAULT_NONE && ic_pkt_fault_hi != `DMI_FAULT_NONE)
            report($sformatf("upper line of packet %h", ic_pkt_start), "no fault past the block's end",
                   $sformatf("fault %0d", ic_pkt_fault_hi));
        end else begin
          check_line(ic_pkt_start, 0, lo_bytes - 1, ic_pkt_fault_lo, read_bound, error_lo, "lower");
          // second line undefined after a fault in the first
          if (ic_pkt_fault_lo == `DMI_FAULT_NONE)
            check_line(hi_addr, lo_bytes, `DMI_BLOCK_BYTES - 1, ic_pkt_fault_hi, read_bound, error_hi, "upper");
          else if (ic_pkt_fault_lo == `DMI_FAULT_ACCESS && !error_lo)
            check_line(hi_addr, lo_bytes, `DMI_BLOCK_BYTES - 1, `DMI_FAULT_ACCESS, read_bound, error_hi, "upper");
        end

        // uncached buffers leave with their block
        uncached_data.delete();
        foreach (misses[i]) if (!misses[i].cacheable) misses[i].dropped = 1'b1;
      end
      if (late_touch_set >= 0) plru_touch(late_touch_set, late_touch_way, "pending move after the hits");
      late_touch_set = -1;
      // a retag written in this cycle ends its line unused unless this cycle's packet used it
      foreach (evict_mark_set[i])
        if (ghost_mark[evict_mark_set[i]][evict_mark_way[i]]) begin
          model_unused++;
          owed_unused++;
          ghost_mark[evict_mark_set[i]][evict_mark_way[i]] = 1'b0;
        end
      evict_mark_set.delete();
      evict_mark_way.delete();

      // READ DATA
      drain_before_r = drain;
      if (m_axi_rvalid && m_axi_rready && drain[int'(m_axi_rid)] > 0) begin
        beat_t beat;
        id = int'(m_axi_rid);
        if (drain_last[id].size() > 0 && m_axi_rlast != drain_last[id][0])
          report($sformatf("RLAST on ID %0d drained beat", id), $sformatf("%0d", drain_last[id][0]),
                 $sformatf("%0d", m_axi_rlast));
        if (drain_last[id].size() > 0) void'(drain_last[id].pop_front());
        drain[id]--;
        beat.arrival     = cycle;
        beat.set         = -1;
        beat.way         = -1;
        beat.macro       = 1'b0;
        beat.last        = 1'b0;
        beat.error       = 1'b0;
        beat.stale       = 1'b1;
        beat.owner       = -1;
        beat.owner_cycle = 0;
        beat.line        = '0;
        beat.buffer_line = -1;
        beat.first       = 1'b0;
        beat.drained     = 1'b1;
        beat.unmarked    = 1'b0;
        beat.slot        = -1;
        beat.overtaken_slot = -1;
        beat.overtaken   = 0;
        beat.fill_set    = -1;
        beat_queue.push_back(beat);
      end else if (m_axi_rvalid && m_axi_rready) begin
        id = int'(m_axi_rid);
        m  = id_miss(id);
        if (m < 0 || misses[m].id < 0) begin
          report($sformatf("R beat on ID %0d", id), "an outstanding AR", "none");
        end else begin
          half = misses[m].beats == 0 ? int'(misses[m].critical) : 1 - int'(misses[m].critical);
          if (half == 0) misses[m].half0 = m_axi_rdata;
          else misses[m].half1 = m_axi_rdata;
          if (m_axi_rresp[1]) misses[m].error = 1'b1;
          set = misses[m].set;
          way = misses[m].way;
          begin
            beat_t beat;
            beat.arrival     = cycle;
            beat.set         = -1;
            beat.way         = -1;
            beat.macro       = misses[m].cacheable && !misses[m].stale && way >= 0;
            beat.last        = misses[m].beats == 1;
            beat.error       = misses[m].error;
            beat.stale       = misses[m].stale;
            beat.owner       = misses[m].owner;
            beat.owner_cycle = misses[m].owner_cycle;
            beat.line        = misses[m].line;
            beat.buffer_line = misses[m].buffer_line;
            beat.first       = misses[m].beats == 0;
            beat.drained     = 1'b0;
            beat.unmarked    = 1'b0;
            beat.slot        = id;
            beat.overtaken_slot = -1;
            beat.overtaken   = 0;
            beat.data        = {misses[m].half1, misses[m].half0};
            beat.fill_set    = (beat.last && beat.macro) ? set : -1;
            beat.fill_way    = way;
            if (misses[m].beats == 0) misses[m].first_beat_cycle = cycle;
            // a first beat retagging a marked way ends that prefetch unused when it is written,
            // unless a packet uses the old copy before then
            if (misses[m].beats == 0 && misses[m].cacheable && !misses[m].stale && way >= 0
                && mark[set][way]) begin
              if (valid_array[set][way]) begin
                ghost_mark[set][way] = 1'b1;
              end else begin
                model_unused++;
                owed_unused++;
              end
              mark[set][way] = 1'b0;
              beat.unmarked  = 1'b1;
            end
            if (misses[m].beats == 0 && misses[m].cacheable && !misses[m].stale && way >= 0
                && valid_array[set][way]) begin
              beat.ghost_tag_before   = ghost_tag[set][way];
              beat.ghost_data_before  = ghost_data[set][way];
              beat.ghost_cycle_before = ghost_cycle[set][way];
              beat.ghost_valid_before = ghost_valid_cycle[set][way];
              ghost_valid_cycle[set][way] = valid_cycle[set][way];
              valid_array[set][way]   = 1'b0;
              ghost_tag[set][way]     = tag_array[set][way];
              ghost_data[set][way]    = data_array[set][way];
              ghost_cycle[set][way]   = cycle;
              ghost_pending[set][way] = 1'b1;
              beat.set = set;
              beat.way = way;
              if (set == trace_set)
                $display("tlm_icache %0d: set %0d way %0d evicted by line %s", cycle, set, way,
                         line_str(misses[m].line));
            end
            beat_queue.push_back(beat);
          end
          misses[m].beats++;
          if (m_axi_rlast != (misses[m].beats == 2))
            report($sformatf("RLAST on ID %0d beat %0d", id, misses[m].beats),
                   $sformatf("%0d", misses[m].beats == 2), $sformatf("%0d", m_axi_rlast));
          if (misses[m].beats == 2) begin
            fills_seen++;
            line = misses[m].line;
            if (!misses[m].stale && misses[m].error) fill_data.delete(line);
            if (!misses[m].stale && !misses[m].error) begin
              if (misses[m].cacheable) begin
                fill_data[line] = {misses[m].half1, misses[m].half0};
                if (way >= 0) begin
                  tag_array[set][way]   = line_tag(line);
                  data_array[set][way]  = {misses[m].half1, misses[m].half0};
                  valid_array[set][way] = 1'b1;
                  valid_cycle[set][way] = WritePending;
                  mark[set][way]        = misses[m].engine && !misses[m].merged;
                  if (set == trace_set)
                    $display("tlm_icache %0d: set %0d way %0d filled with line %s", cycle, set, way,
                             line_str(line));
                end
              end else if (!misses[m].dropped) begin
                uncached_data[line]  = {misses[m].half1, misses[m].half0};
                uncached_cycle[line] = cycle;
              end
            end
            // an uncached record, too, is matched by lookups until its done cycles end
            misses[m].done       = 1'b1;
            misses[m].hold_until = WritePending;
          end
        end
      end

      // READ REQUESTS
      if (m_axi_arvalid && m_axi_arready) begin
        id   = int'(m_axi_arid);
        line = m_axi_araddr[`DMI_AXI_ADDR_W-1:`DMI_LINE_OFF_W];
        requests_compared++;
        if (trace_set >= 0)
          $display("tlm_icache %0d: AR ID %0d line %s cache %b", cycle, id, line_str(line), m_axi_arcache);
        if (m_axi_arlen != 8'd1 || m_axi_arsize != `DMI_AXI_SIZE_32B || m_axi_arburst != `DMI_AXI_BURST_WRAP
            || m_axi_arprot != `DMI_AXI_PROT_INST || m_axi_araddr[4:0] != 5'd0
            || !(m_axi_arcache == `DMI_AXI_CACHE_WB || m_axi_arcache == `DMI_AXI_CACHE_NC))
          report($sformatf("AR fields on ID %0d", id), "a two-beat WRAP line request",
                 $sformatf("len %0d size %0d burst %0d prot %0d cache %b addr %h", m_axi_arlen,
                           m_axi_arsize, m_axi_arburst, m_axi_arprot, m_axi_arcache, m_axi_araddr));
        if (id_miss(id) >= 0)
          report($sformatf("AR on ID %0d", id), "a free ID", "an ID with a burst outstanding");
        m = requested_miss(line);
        if (m >= 0)
          report($sformatf("AR for line %s", line_str(line)), "one AR per line",
                 $sformatf("a second AR, ID %0d still outstanding", misses[m].id));
        m = pending_miss(line);
        if (m >= 0 && misses[m].undone)
          report($sformatf("AR ID %0d for line %s", id, line_str(line)),
                 $sformatf("no AR for the lookup of cycle %0d, which a redirect or fence dropped",
                           misses[m].alloc_cycle), "an AR");
        if (m >= 0) begin
          allocations_matched++;
          if (trace_set >= 0)
            $display("tlm_icache %0d: AR ID %0d matches allocation of cycle %0d set %0d way %0d stale %0d",
                     cycle, id, misses[m].alloc_cycle, misses[m].set, misses[m].way, misses[m].stale);
          if (misses[m].slot >= 0 && misses[m].slot != id)
            report($sformatf("AR ID for line %s", line_str(line)),
                   $sformatf("MSHR %0d from the allocation rules", misses[m].slot), $sformatf("%0d", id));
          if (misses[m].cacheable != (m_axi_arcache == `DMI_AXI_CACHE_WB))
            report($sformatf("ARCACHE for line %s", line_str(line)),
                   misses[m].cacheable ? "a cacheable fill" : "an uncached fetch",
                   $sformatf("%b", m_axi_arcache));
        end else begin
          set = line_set(line);
          if (check_replacement != 0)
            report($sformatf("AR for line %s", line_str(line)), "an allocation at ic_demand_miss",
                   "an AR with none");
          else if (m_axi_arcache == `DMI_AXI_CACHE_WB && set < 0)
            report($sformatf("AR for line %s", line_str(line)), "a line of a translated page",
                   "an untranslated page");
          if (set >= 0) allocate(line, set, cycle, -1);
          m = pending_miss(line);
          if (m < 0) begin
            miss_t orphan;
            orphan.line = line;
            orphan.set  = -1;
            orphan.way  = -1;
            orphan.buffer_line = -1;
            misses.push_back(orphan);
            m = misses.size() - 1;
          end
          misses[m].cacheable = m_axi_arcache == `DMI_AXI_CACHE_WB;
          misses[m].denied    = 1'b0;
          misses[m].slot      = id;
          slot_busy_until[id] = WritePending;
          if (!misses[m].cacheable) misses[m].way = -1;
        end
        if (m_axi_arcache == `DMI_AXI_CACHE_WB && misses[m].set >= 0
            && find_way(misses[m].set, line_tag(line)) >= 0 && check_replacement != 0
            && !(forced_prefetch != 0 && misses[m].engine))
          report($sformatf("AR for line %s set %0d", line_str(line), misses[m].set), "a hit", "a miss");
        if (refetch_check != 0 && m_axi_arcache == `DMI_AXI_CACHE_WB)
          reuse_request(line, misses[m].set >= 0 ? misses[m].set :
                              line_set(line) >= 0 ? line_set(line) : int'(line[`DMI_SET_W-1:0]));
        misses[m].id       = id;
        misses[m].critical = m_axi_araddr[5];
        misses[m].beats    = 0;
        misses[m].error    = 1'b0;
        misses[m].done     = 1'b0;
      end

`ifdef DMI_TLM_PREFETCH
      // PREFETCH REQUESTS
      // A request that meets a record must be matched, and an accepted one becomes a record of
      // the engine. The demand lookup of the same cycle is seen only one cycle later, so a
      // refusal without a match is not checked.
      if (pf_valid) begin
        prefetch_requests++;
        m = line_miss(pf_line, cycle);
        rearmed = -1;
        if (m >= 0 && pf_accept && misses[m].stale && !misses[m].move) begin
          rearmed = rearm(m, Buffered ? -1 : int'(pf_set), cycle);
          if (rearmed < 0)
            report($sformatf("prefetch of line %s", line_str(pf_line)),
                   "a match with its stale record", "a re-arm without room");
          m = -1;
        end
        // in variant B a line valid in the buffer matches like a record
        if (m < 0 && Buffered && buffer_find(buffer_now, pf_line) >= 0) m = BufferLines;
        if (m >= 0 && pf_accept)
          report($sformatf("prefetch of line %s", line_str(pf_line)), "a match with its record",
                 "an allocation");
        if (m < 0 && pf_match)
          report($sformatf("prefetch of line %s", line_str(pf_line)), "no record to match",
                 "pf_match");
        if (pf_match) prefetch_matches++;
        if (pf_accept && !Buffered && forced_prefetch == 0
            && find_way(int'(pf_set), line_tag(pf_line)) >= 0)
          report($sformatf("prefetch of line %s", line_str(pf_line)), "a line that is not cached",
                 $sformatf("an allocation beside the valid copy in way %0d",
                           find_way(int'(pf_set), line_tag(pf_line))));
        if (pf_accept && rearmed < 0 && first_free_slot(cycle) < 0)
          report($sformatf("prefetch of line %s", line_str(pf_line)), "no allocation with every MSHR busy",
                 "an allocation");
        if (pf_accept) begin
          model_issued++;
          if (Buffered) begin
            allocate_buffer(pf_line, cycle);
            if (rearmed >= 0) misses[$].slot = rearmed;
          end else begin
            // A prefetch allocation in a set whose first-line hit the packet of this cycle
            // touched picks its victim from the tree before that hit, and its touch applies
            // after the hit's.
            hit_plru = plru[int'(pf_set)];
            if (int'(pf_set) == first_set) plru[first_set] = first_plru;
            allocate(pf_line, int'(pf_set), cycle, -1);
            misses[$].engine = 1'b1;
            misses[$].slot   = rearmed >= 0 ? rearmed : first_free_slot(cycle);
            if (int'(pf_set) == first_set) begin
              plru[first_set] = hit_plru;
              plru_touch(first_set, misses[$].way, "prefetch allocation after the hit");
            end
          end
          if (misses[$].slot >= 0) slot_busy_until[misses[$].slot] = WritePending;
          if (trace_set >= 0)
            $display("tlm_icache %0d: prefetch of line %s accepted on MSHR %0d", cycle,
                     line_str(pf_line), misses[$].slot);
        end
      end
      seen_issued += longint'(ic_pf_issued);
      seen_used += longint'(ic_pf_used);
      seen_late += longint'(ic_pf_late);
      seen_unused += longint'(ic_pf_unused);
      // Counters may lag their events but never lead them.
      if (seen_issued > model_issued || seen_issued + 2 < model_issued)
        report("PF_ISSUED events", $sformatf("%0d", model_issued), $sformatf("%0d", seen_issued));
      if (seen_used > model_used)
        report("PF_USED events", $sformatf("at most %0d", model_used), $sformatf("%0d", seen_used));
      if (seen_unused > model_unused)
        report("PF_UNUSED events", $sformatf("at most %0d", model_unused),
               $sformatf("%0d", seen_unused));
      if (seen_late > model_late)
        report("PF_LATE events", $sformatf("at most %0d", model_late), $sformatf("%0d", seen_late));
      owed_used   -= longint'(ic_pf_used);
      owed_late   -= longint'(ic_pf_late);
      owed_unused -= longint'(ic_pf_unused);
      if (trace_set >= 0 && ic_pf_unused != 0)
        $display("tlm_icache %0d: PF_UNUSED event, %0d seen of %0d", cycle, seen_unused, model_unused);
      stall_used   = (owed_used > 0 && ic_pf_used == 0) ? stall_used + 1 : 0;
      stall_late   = (owed_late > 0 && ic_pf_late == 0) ? stall_late + 1 : 0;
      stall_unused = (owed_unused > 0 && ic_pf_unused == 0) ? stall_unused + 1 : 0;
      // Variant F installs a fill and its mark at the last R beat, which can count a use or an
      // unused mark that the unit does not, so its owed uses and unused lines are not checked.
      if (stall_used == BacklogStall && Buffered)
        report("PF_USED events", $sformatf("%0d", model_used), $sformatf("%0d and none for %0d cycles",
               seen_used, BacklogStall));
      if (stall_late == BacklogStall)
        report("PF_LATE events", $sformatf("%0d", model_late), $sformatf("%0d and none for %0d cycles",
               seen_late, BacklogStall));
      if (stall_unused == BacklogStall && Buffered)
        report("PF_UNUSED events", $sformatf("%0d", model_unused),
               $sformatf("%0d and none for %0d cycles", seen_unused, BacklogStall));
`endif

      // CYCLE AFTER A FENCE.I
      // The fence emptied F2 and the prefetch engine, and the miss unit takes no prefetch.
      if (fence_cycle >= 0 && cycle == fence_cycle + 1) begin
        if (lk_fire) report("F2 lookup", "none in the cycle after a fence.i", "a lookup");
`ifdef DMI_TLM_PREFETCH
        if (pf_accept) report("prefetch acceptance", "none in the cycle after a fence.i", "an allocation");
`endif
      end

      // LOOKUP OF THE FENCE'S CYCLE
      // F2 takes the fence from a register, so its lookup in the fence's cycle sees the lines and
      // records from before the fence, and the registered fence drops it in the next cycle as a
      // backend redirect drops one. It is applied here, ahead of the valid clear and stale marks,
      // with the AR of this cycle standing in for the one of the lookup cycle.
      if (fn_fencei && lk_fire && head_valid) begin
        bit ar_valid_saved;
        int ar_id_saved;
        ar_valid_saved = ar_valid_prev;
        ar_id_saved    = ar_id_prev;
        ar_valid_prev  = m_axi_arvalid;
        ar_id_prev     = int'(m_axi_arid);
        demand_pulse(head, cycle, 1'b1);
        ar_valid_prev  = ar_valid_saved;
        ar_id_prev     = ar_id_saved;
        fence_lookups++;
        lookup_before       = 1'b0;
        fence_lookup_before = 1'b1;
      end

      // FENCE.I
      if (fn_fencei) begin
        if (trace_set >= 0) $display("tlm_icache %0d: fence.i", cycle);
        fences_seen++;
        for (int s = 0; s < SETS; s++)
          for (int w = 0; w < Ways; w++) begin
            if (mark[s][w]) begin
              model_unused++;
              owed_unused++;
            end
            if (ghost_mark[s][w]) begin
              model_unused++;
              owed_unused++;
            end
            mark[s][w] = 1'b0;
            ghost_mark[s][w] = 1'b0;
            valid_array[s][w] = 1'b0;
            ghost_cycle[s][w] = -1;
            ghost_pending[s][w] = 1'b0;
          end
        // Every record is stale, also one started in this cycle. A stale move frees at once, and
        // no stale record holds a way or buffer line.
        fence_cycle = cycle;
        for (int i = misses.size() - 1; i >= 0; i--) begin
          if (misses[i].move) begin
            misses.delete(i);
            continue;
          end
          misses[i].stale       = 1'b1;
          misses[i].dropped     = 1'b1;
          misses[i].way         = -1;
          misses[i].buffer_line = -1;
        end
        for (int e = 0; e < BufferLines; e++) begin
          if (buffer[e].valid && !buffer[e].used) begin
            model_unused++;
            owed_unused++;
          end
          buffer[e].valid = 1'b0;
          buffer[e].pend  = 1'b0;
        end
        foreach (beat_queue[i]) begin
          beat_queue[i].macro = 1'b0;
          beat_queue[i].stale = 1'b1;
        end
        head_fault_lines.delete();
        fill_data.delete();
        uncached_data.delete();
      end

      // FETCH BUFFER
      if (ftq_flush_all || fn_fencei || (ftq_f0_valid && ftq_f0_redirect) || ftq_partial_flush) read_pointer = 0;
      if (ftq_flush_all || (ftq_f0_valid && ftq_f0_redirect)
          || (ftq_partial_flush && head_valid && ptr_younger(head.ptr, int'(ftq_partial_flush_ptr), FtqEntries))) begin
        foreach (misses[i]) misses[i].dropped = 1'b1;
        uncached_data.delete();
      end
      // A parked head that leaves is abandoned in the cycle after its drop and its MSHRs are
      // converted in the cycle after that, so they join the prefetch class two edges after a
      // partial flush and three after a backend redirect or fence, which drop the head a cycle
      // late.
      if (ic_miss_parked && head_valid
          && (fn_fencei || ftq_flush_all || (ftq_f0_valid && ftq_f0_redirect)
              || (ftq_partial_flush && ptr_younger(head.ptr, int'(ftq_partial_flush_ptr), FtqEntries))))
        foreach (misses[i])
          if (misses[i].owner == head.serial && !misses[i].done && misses[i].demand_until == WritePending)
            misses[i].demand_until = cycle + ((ftq_partial_flush
                && ptr_younger(head.ptr, int'(ftq_partial_flush_ptr), FtqEntries)) ? 1 : 2);
      if (ftq_flush_all) blocks.delete();
      if (ftq_partial_flush)
        for (int i = blocks.size() - 1; i >= 0; i--)
          if (ptr_younger(blocks[i].ptr, int'(ftq_partial_flush_ptr), FtqEntries)) blocks.delete(i);
      // P1 gives a redirect target's exit in the cycle after its handover
      if (target_serial >= 0 && ftq_target_exit_valid)
        foreach (blocks[b]) if (blocks[b].serial == target_serial) blocks[b].offset = int'(ftq_target_offset);
      target_serial = -1;
      if (ftq_f0_valid && ftq_f0_redirect) blocks.delete();
      if (ftq_f0_valid && ftq_f0_redirect) target_serial = block_serial;
      if (ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect))
        blocks.push_back('{int'(ftq_f0_ptr), ftq_f0_start, cycle, block_serial++, int'(ftq_f0_offset),
                           ftq_f0_redirect});
      if (blocks.size() == 0 || !head_valid || blocks[0].serial != head.serial) head_fault_lines.delete();

      // MOVE RELEASE
      // A move frees at the end of its second done cycle and takes its line out of the buffer.
      // It stays done while a held packet takes the line.
      foreach (misses[i])
        if (misses[i].move && misses[i].done && !misses[i].released && cycle >= misses[i].hold_until) begin
          if (!misses[i].stale && held_packet_uses(misses[i].buffer_line)) begin
            misses[i].hold_until = cycle + 1;
          end else begin
            misses[i].released = 1'b1;
            if (trace_set >= 0)
              $display("tlm_icache %0d: move of line %s releases buffer line %0d", cycle,
                       line_str(misses[i].line), misses[i].buffer_line);
            if (!misses[i].stale && buffer[misses[i].buffer_line].line == misses[i].line) begin
              buffer[misses[i].buffer_line].valid = 1'b0;
              buffer[misses[i].buffer_line].pend  = 1'b0;
            end
          end
        end

      ar_valid_prev = m_axi_arvalid;
      ar_id_prev    = int'(m_axi_arid);
    end
    priv_before    = csr_priv;
    pmpcfg_before  = csr_pmpcfg;
    pmpaddr_before = csr_pmpaddr;
  end

  // SUMMARY
  final begin
    $display("tlm_icache: %0d packets compared, %0d lines, %0d ARs, %0d fills, %0d mismatches",
             packets_compared, lines_compared, requests_compared, fills_seen, mismatches);
    if (check_replacement == 0)
      $display("tlm_icache: replacement not checked, %0d lines compared against their latest fill only",
               way_free_lines);
    else
      $display("tlm_icache: replacement checked on %0d hits (%0d read before eviction, %0d taken after a retag of their way), %0d allocations (%0d matched to an AR), %0d merges, %0d miss pulses, uncertain: %0d lines, %0d victims, %0d valid victims beside an invalid way",
               hits_checked, hits_before_eviction, hits_after_retag, allocations, allocations_matched, merges, pulses,
               uncertain_lines, uncertain_victims, invalid_passed);
    $display("tlm_icache: %0d MSHRs reclaimed by demand lookups, %0d of them after their AR, %0d with a beat in the lookup cycle",
             reclaims, reclaims_drained, reclaims_with_beat);
    $display("tlm_icache: %0d stale MSHRs re-armed (%0d re-arms held back by a beat three re-arms old), %0d lookup lines hit the L1I beside a record of the line, %0d lookups in the cycle of a fence.i",
             rearms, rearms_waited, hits_beside_record, fence_lookups);
    $display("tlm_icache: %0d redirect targets handed over without their missing second line", short_targets);
    if (packets_compared == 0) $display("FAIL tlm_icache: no packet was compared");
    if (refetch_check != 0)
      $display("tlm_icache: %0d cacheable ARs checked against earlier uses, %0d lines requested again after a use with no other line of the set and no fence.i",
               refetch_checked, refetches);
`ifdef DMI_TLM_PREFETCH
    $display("tlm_icache: prefetch requests %0d (matched %0d), events model/seen: issued %0d/%0d, used %0d/%0d, late %0d/%0d, unused %0d/%0d",
             prefetch_requests, prefetch_matches, model_issued, seen_issued, model_used, seen_used,
             model_late, seen_late, model_unused, seen_unused);
    if (Buffered) begin
      $display("tlm_icache: prefetch buffer: %0d allocations (%0d with every line valid, %0d victims uncertain), %0d lines delivered, %0d moves started, %0d move writes",
               buffer_allocations, full_buffer_allocations, uncertain_buffer_victims, buffer_hits,
               moves_started, moves_written);
      $display("tlm_icache: prefetch buffer: %0d refills made stale by a use of their line (%0d re-armed), %0d moves started from a pending line",
               cancelled_refills, cancelled_rearms, pending_moves);
    end
`endif
  end

endmodule

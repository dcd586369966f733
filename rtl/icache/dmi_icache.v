// L1 instruction cache with the F0 to F2 fetch pipeline and the miss unit.
`include "dmi_defs.vh"

module dmi_icache #(
    parameter VARIANT = 0,
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter PB_LINES = 16  // prefetch buffer lines of variant B, a power of two
) (
    input wire clk,
    input wire rst,

    // FETCH REQUESTS
    input  wire                 ftq_f0_valid,
    output wire                 ic_f0_ready,
    input  wire [  FTQ_IDX_W:0] ftq_f0_ptr,
    input  wire [`DMI_VA_W-1:0] ftq_f0_start,
    input  wire                 ftq_f0_redirect,
    input  wire                 ftq_f0_pdr,
    input  wire [`DMI_VA_W-1:0] ftq_f0_read_start,

    // BACKEND REDIRECT PORT
    input wire                 s_redirect_valid,
    input wire [`DMI_VA_W-1:0] s_redirect_target,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_partial_flush,
    input wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,

    // ITLB FETCH LOOKUPS
    output wire [               1:0] ic_tlb_valid,
    output wire [   2*`DMI_VA_W-1:0] ic_tlb_vaddr,
    output wire                      ic_tlb_cancel,
    input  wire [               1:0] tlb_hit,
    input  wire [  2*`DMI_PPN_W-1:0] tlb_ppn,
    input  wire [2*`DMI_FAULT_W-1:0] tlb_fault,
    input  wire                      tlb_walk_done,

    // PROTECTION CONFIGURATION
    input wire [                     `DMI_PRIV_W-1:0] csr_priv,
    input wire [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,

    // FETCH PACKET TO PREDECODE
    output wire                         ic_pkt_valid,
    input  wire                         dl_pkt_ready,
    output wire [          FTQ_IDX_W:0] ic_pkt_ptr,
    output wire [        `DMI_VA_W-1:0] ic_pkt_start,
    output wire [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    output wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    output wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_hi,

    // FENCE
    input wire fn_fencei,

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
    input  wire                       m_axi_rlast,

    // PREFETCH ENGINE
    input  wire                                 pf_probe_en,
    input  wire [               `DMI_SET_W-1:0] pf_probe_set,
    output wire [     `DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags,
    output wire [     `DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags,
    output wire [                `DMI_WAYS-1:0] ic_probe_valid,
    output wire                                 ic_probe_done,
    input  wire                                 pf_valid,
    input  wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line,
    input  wire [               `DMI_SET_W-1:0] pf_set,
    input  wire                                 pf_crit,
    output wire                                 pf_accept,
    output wire                                 pf_match,

    // EVENTS
    output wire ic_demand_miss,
    output wire ic_miss_parked,
    output wire ic_pf_issued,
    output wire ic_pf_used,
    output wire ic_pf_late,
    output wire ic_pf_unused,
    output wire ic_pf_done
);

  localparam PTR_W = FTQ_IDX_W + 1;
  localparam VA_W = `DMI_VA_W;
  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam WAYS = `DMI_WAYS;
  localparam TAG_W = `DMI_TAG_W;
  localparam PPN_W = `DMI_PPN_W;
  localparam WIN_W = `DMI_BLOCK_DATA_W;
  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam FAULT_W = `DMI_FAULT_W;
  localparam LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam IDX_W = (MSHR_COUNT > 1) ? $clog2(MSHR_COUNT) : 1;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_W = 2;
  localparam HW_W = 5;  // halfword offset in a line
  localparam PB_ENTRY_W = $clog2(PB_LINES);
  localparam BUFFERED = (VARIANT != 0);

  // A pointer is younger than the flush pointer when the flush index is below
  // its own index, inverted when the wrap bits differ. The mask of lower
  // indices is decoded from the pointer register, so the late flush pointer
  // only selects a bit of it.
  function [FTQ_ENTRIES-1:0] below;
    input [FTQ_IDX_W-1:0] index;
    begin
      below = ~({FTQ_ENTRIES{1'b1}} << index);
    end
  endfunction

  function flushed_by;
    input [FTQ_ENTRIES-1:0] below_ptr;
    input wrap;
    input flush_valid;
    input [PTR_W-1:0] flush_ptr;
    begin
      flushed_by = flush_valid && (below_ptr[flush_ptr[FTQ_IDX_W-1:0]] ^ flush_ptr[FTQ_IDX_W] ^ wrap);
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // way 0 is the encoding of an all-zero vector as well
  function [WAY_W-1:0] encode_way;
    input [WAYS-1:0] onehot;
    begin
      encode_way = {onehot[3] || onehot[2], onehot[3] || onehot[1]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // RESET AT THE PORTS
  // The reset reaches the logic only through the flop reset pins and the
  // gates on the valid and ready outputs, so it stays off the F2 and
  // allocation paths. Whatever the pipeline computes in a reset cycle is
  // overwritten by the reset of every control flop.
  wire             redirect_take = ftq_f0_valid && ftq_f0_redirect;

  // REDIRECT READ
  // The macros are read for the port's redirect valid, which the top level
  // gates with the FTQ's ready, with the port's target, so the read and the
  // refill write decision do not wait on the FTQ's arbitration. Every such
  // redirect transfers, so the read is the one that redirect_take restarts.
  wire             redirect_read = s_redirect_valid || ftq_f0_pdr;

  // REGISTERED DROP
  // A backend redirect or fence flush drops F2's block one cycle late. F2's
  // lookup and packet do not wait on it, and the miss unit, the park, the
  // ITLB's walk and the counters undo or drop their share from these.
  reg              flush_all_reg;
  reg              fencei_reg;

  always @(posedge clk) begin
    if (rst) begin
      flush_all_reg <= 1'b0;
      fencei_reg <= 1'b0;
    end else begin
      flush_all_reg <= ftq_flush_all;
      fencei_reg <= fn_fencei;
    end
  end

  // FETCH BUFFER
  // Blocks stay here from acceptance until F2 hands them to predecode, so a
  // parked block and the blocks behind it are read again without the FTQ.
  wire             push;
  wire             unread;
  wire             read_flushed;
  wire             head_dropped;
  wire [ FIFO_W:0] count;
  wire [ FIFO_W:0] issued;
  wire [PTR_W-1:0] buffer_ptr;
  wire [ VA_W-1:0] buffer_start;
  wire             pkt_fire;
  wire             f2_park;
  wire             normal_read;

  dmi_ic_fetch_buf #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .FIFO_DEPTH (FIFO_DEPTH),
      .FIFO_W     (FIFO_W)
  ) u_fetch_buf (
      .clk            (clk),
      .rst            (rst),
      .ftq_f0_valid   (ftq_f0_valid),
      .ic_f0_ready    (ic_f0_ready),
      .ftq_f0_ptr     (ftq_f0_ptr),
      .ftq_f0_start   (ftq_f0_start),
      .ftq_f0_redirect(ftq_f0_redirect),
      .push           (push),
      .ftq_flush_all  (ftq_flush_all),
      .ftq_flush_valid(ftq_partial_flush),
      .ftq_flush_ptr  (ftq_partial_flush_ptr),
      .redirect_take  (redirect_take),
      .fn_fencei      (fn_fencei),
      .normal_read    (normal_read),
      .pkt_fire       (pkt_fire),
      .f2_park        (f2_park),
      .unread         (unread),
      .read_flushed   (read_flushed),
      .rd_ptr         (buffer_ptr),
      .rd_start       (buffer_start),
      .head_dropped   (head_dropped),
      .count          (count),
      .issued         (issued)
  );

  // PIPELINE REGISTERS
  reg f1_valid_reg;
  reg [PTR_W-1:0] f1_ptr_reg;
  reg [VA_W-1:0] f1_start_reg;
  reg [2*WAYS-1:0] f1_lines_valid_reg;  // both sets, sampled with the macro read
  reg f1_walk_seen_reg;
  reg f1_dirty_reg;

  reg f2_valid_reg;
  reg [PTR_W-1:0] f2_ptr_reg;
  reg [VA_W-1:0] f2_start_reg;
  reg [2*WAYS-1:0] f2_lines_valid_reg;
  reg f2_walk_seen_reg;
  reg f2_dirty_reg;
  reg [1:0] f2_tlb_hit_reg;
  reg [2*PPN_W-1:0] f2_tlb_ppn_reg;
  reg [2*FAULT_W-1:0] f2_tlb_fault_reg;
  reg [WAYS*TAG_W-1:0] f2_even_tags_reg;
  reg [WAYS*TAG_W-1:0] f2_odd_tags_reg;
  reg [WAYS*WIN_W-1:0] f2_window_reg;

  // PARK STATE
  wire park_active_reg;
  wire park_any_reg;
  wire [MSHR_COUNT-1:0] park_own_reg;
  wire abandon;
  wire [FAULT_W-1:0] sticky_lo_reg;
  wire [FAULT_W-1:0] sticky_hi_reg;
  wire [1:0] prot_deny_reg;
  wire [1:0] prot_uncached_reg;
  wire demand_miss_reg;

  // MISS UNIT STATUS
  wire [MSHR_COUNT-1:0] mshr_live;
  wire [MSHR_COUNT-1:0] mshr_busy;
  wire [MSHR_COUNT-1:0] mshr_prefetch;
  wire [MSHR_COUNT-1:0] mshr_stale;
  wire [MSHR_COUNT-1:0] done_error;
  wire any_freed;
  wire [1:0] lk_match;
  wire [1:0] lk_wait_free;
  wire [1:0] lk_alloc;
  wire [1:0] lk_merge;
  wire [2*IDX_W-1:0] lk_idx;
  wire [1:0] lk_move;
  wire move_live;
  wire fill_busy;
  wire fill_tag_wanted;
  wire fill_data_we;
  wire fill_tag_we;
  wire [SET_W-1:0] fill_set;
  wire [WAY_W-1:0] fill_way;
  wire fill_half;
  wire [HALF_W-1:0] fill_data;
  wire [TAG_W-1:0] fill_tag;
  wire fill_valid_clr;
  wire fill_valid_set;
  wire [IDX_W-1:0] fill_id;
  wire [1:0] uc_valid;
  wire [2*LINE_W-1:0] uc_line;
  wire [4*HALF_W-1:0] uc_data;

  // PREFETCH BUFFER SIGNALS
  wire [2*PB_LINES-1:0] pb_entry;
  wire [1:0] pb_hit;
  wire [4*HALF_W-1:0] pb_data;
  wire [1:0] pb_first_use;
  wire pb_probe_hit;
  wire pb_room;
  wire [PB_ENTRY_W-1:0] pb_victim;
  wire pb_alloc;
  wire [PB_LINES-1:0] pb_held;
  wire pb_wr_en;
  wire pb_wr_first;
  wire pb_wr_data_en;
  wire pb_wr_set_valid;
  wire pb_wr_used;
  wire [PB_ENTRY_W-1:0] pb_wr_entry;
  wire pb_wr_half;
  wire [LINE_W-1:0] pb_wr_line;
  wire [HALF_W-1:0] pb_wr_data;
  wire mv_start;
  wire [PB_ENTRY_W-1:0] mv_entry;
  wire mv_half;
  wire [HALF_W-1:0] mv_data;
  wire mv_clear;
  wire [4:0] pb_unused_count;
  wire [1:0] pf_reclaim_unused;
  wire fill_move;

  // F2 LOOKUP
  wire [SET_W-1:0] f2_set_lo = f2_start_reg[13:6];
  wire [SET_W-1:0] f2_set_hi = f2_set_lo + 1'b1;
  wire [HW_W-1:0] f2_offset = f2_start_reg[5:1];
  wire f2_cross_line = f2_start_reg[5] && (f2_start_reg[4:1] != 4'd0);
  wire f2_cross_page = f2_cross_line && (&f2_start_reg[11:6]);
  wire [PPN_W-1:0] ppn_lo = f2_tlb_ppn_reg[0+:PPN_W];
  wire [PPN_W-1:0] ppn_hi = f2_cross_page ? f2_tlb_ppn_reg[PPN_W+:PPN_W] : ppn_lo;
  wire [LINE_W-1:0] line_lo = {ppn_lo, f2_start_reg[11:6]};
  wire [LINE_W-1:0] line_hi = {ppn_hi, f2_start_reg[11:6] + 6'd1};
  wire [WAYS*TAG_W-1:0] tags_lo = f2_set_lo[0] ? f2_odd_tags_reg : f2_even_tags_reg;
  wire [WAYS*TAG_W-1:0] tags_hi = f2_set_lo[0] ? f2_even_tags_reg : f2_odd_tags_reg;

  reg [WAYS-1:0] hit_lo;
  reg [WAYS-1:0] hit_hi;
  integer w;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      hit_lo[w] = f2_lines_valid_reg[w] && (tags_lo[w*TAG_W+:TAG_W] == ppn_lo);
      hit_hi[w] = f2_lines_valid_reg[WAYS+w] && (tags_hi[w*TAG_W+:TAG_W] == ppn_hi);
    end
  end

  wire [WAY_W-1:0] way_lo = encode_way(hit_lo);
  wire [WAY_W-1:0] way_hi = encode_way(hit_hi);
  wire cache_lo = |hit_lo;
  wire cache_hi = |hit_hi;
  wire [1:0] uc_match_lo = {
    uc_valid[1] && (uc_line[LINE_W+:LINE_W] == line_lo),
    uc_valid[0] && (uc_line[0+:LINE_W] == line_lo)
  };
  wire [1:0] uc_match_hi = {
    uc_valid[1] && (uc_line[LINE_W+:LINE_W] == line_hi),
    uc_valid[0] && (uc_line[0+:LINE_W] == line_hi)
  };
  wire pb_lo = !cache_lo && pb_hit[0];
  wire pb_hi = !cache_hi && pb_hit[1];
  wire uc_lo = !cache_lo && !pb_lo && (|uc_match_lo);
  wire uc_hi = !cache_hi && !pb_hi && (|uc_match_hi);

  // TRANSLATION AND FAULTS PER LINE
  wire [FAULT_W-1:0] tlb_fault_lo = f2_tlb_fault_reg[0+:FAULT_W];
  wire [FAULT_W-1:0] tlb_fault_hi = f2_cross_page ? f2_tlb_fault_reg[FAULT_W+:FAULT_W] : `DMI_FAULT_NONE;
  wire tlb_hit_lo = f2_tlb_hit_reg[0];
  wire tlb_hit_hi = f2_cross_page ? f2_tlb_hit_reg[1] : tlb_hit_lo;

  wire lo_fault = (sticky_lo_reg != `DMI_FAULT_NONE) || (tlb_fault_lo != `DMI_FAULT_NONE);
  wire lo_tlb_miss = !lo_fault && !tlb_hit_lo;
  wire lo_ok = lo_fault || (tlb_hit_lo && (cache_lo || pb_lo || uc_lo));
  wire hi_needed = f2_cross_line && !lo_fault;
  wire hi_fault = (sticky_hi_reg != `DMI_FAULT_NONE) || (tlb_fault_hi != `DMI_FAULT_NONE);
  wire hi_tlb_miss = hi_needed && !hi_fault && !tlb_hit_hi;
  wire hi_ok = !hi_needed || hi_fault || (tlb_hit_hi && (cache_hi || pb_hi || uc_hi));
  wire [1:0] lk_need = {hi_needed && !hi_ok && !hi_tlb_miss, !lo_ok && !lo_tlb_miss};

  wire pmp_allow_lo;
  wire pmp_allow_hi;
  wire pma_exec_lo;
  wire pma_exec_hi;
  wire pma_cache_lo;
  wire pma_cache_hi;
  wire deny_lo = !pmp_allow_lo || !pma_exec_lo;
  wire deny_hi = !pmp_allow_hi || !pma_exec_hi;

  dmi_pmp_check u_pmp_lo (
      .paddr      ({line_lo, 6'd0}),
      .priv       (csr_priv),
      .csr_pmpcfg (csr_pmpcfg),
      .csr_pmpaddr(csr_pmpaddr),
      .allow      (pmp_allow_lo)
  );

  dmi_pmp_check u_pmp_hi (
      .paddr      ({line_hi, 6'd0}),
      .priv       (csr_priv),
      .csr_pmpcfg (csr_pmpcfg),
      .csr_pmpaddr(csr_pmpaddr),
      .allow      (pmp_allow_hi)
  );

  dmi_pma_check u_pma_lo (
      .paddr        ({line_lo, 6'd0}),
      .csr_pma_base (csr_pma_base),
      .csr_pma_limit(csr_pma_limit),
      .csr_pma_attr (csr_pma_attr),
      .executable   (pma_exec_lo),
      .cacheable    (pma_cache_lo)
  );

  dmi_pma_check u_pma_hi (
      .paddr        ({line_hi, 6'd0}),
      .csr_pma_base (csr_pma_base),
      .csr_pma_limit(csr_pma_limit),
      .csr_pma_attr (csr_pma_attr),
      .executable   (pma_exec_hi),
      .cacheable    (pma_cache_hi)
  );

  // F2 OUTCOME
  // The lookup and the packet leave the backend redirect out. A block that it
  // drops here is dropped by the registered flush in the next cycle.
  wire f2_cut = fn_fencei || flushed_by(
      below(f2_ptr_reg[FTQ_IDX_W-1:0]), f2_ptr_reg[FTQ_IDX_W], ftq_partial_flush, ftq_partial_flush_ptr
  );
  wire f2_flushed = f2_cut || ftq_flush_all || redirect_take;
  wire f2_live = f2_valid_reg && !f2_cut;
  wire f2_ready = lo_ok && hi_ok;
  wire pkt_valid = f2_live && f2_ready;
  assign pkt_fire = pkt_valid && dl_pkt_ready;
  assign f2_park  = f2_live && !f2_ready;
  wire tlb_miss_any = lo_tlb_miss || hi_tlb_miss;
  wire lk_fire = f2_park && !tlb_miss_any && !f2_dirty_reg;

  wire [1:0] lk_own = lk_need & (lk_alloc | (lk_match & ~lk_wait_free));
  wire [1:0] lk_wait = lk_need & lk_match & lk_wait_free & ~lk_move;
  wire [1:0] lk_no_room = lk_need & ~lk_match & ~lk_alloc;

  reg [MSHR_COUNT-1:0] own_mask;
  reg [MSHR_COUNT-1:0] wait_mask;
  integer m;

  always @(*) begin
    for (m = 0; m < MSHR_COUNT; m = m + 1) begin
      own_mask[m] = (lk_own[0] && (lk_idx[0+:IDX_W] == m[IDX_W-1:0])) ||
          (lk_own[1] && (lk_idx[IDX_W+:IDX_W] == m[IDX_W-1:0]));
      wait_mask[m] = (lk_wait[0] && (lk_idx[0+:IDX_W] == m[IDX_W-1:0])) ||
          (lk_wait[1] && (lk_idx[IDX_W+:IDX_W] == m[IDX_W-1:0]));
    end
  end

  // PACKET
  wire [WIN_W-1:0] pkt_data;

  dmi_ic_window u_window (
      .f2_offset    (f2_offset),
      .f2_cross_line(f2_cross_line),
      .f2_window_reg(f2_window_reg),
      .way_lo       (way_lo),
      .way_hi       (way_hi),
      .pb_lo        (pb_lo),
      .pb_hi        (pb_hi),
      .pb_data      (pb_data),
      .uc_lo        (uc_lo),
      .uc_hi        (uc_hi),
      .uc_first_lo  (uc_match_lo[0]),
      .uc_first_hi  (uc_match_hi[0]),
      .uc_data      (uc_data),
      .pkt_data     (pkt_data)
  );

  assign ic_pkt_valid = pkt_valid && !rst;
  assign ic_pkt_ptr = f2_ptr_reg;
  assign ic_pkt_start = f2_start_reg;
  assign ic_pkt_data = pkt_data;
  assign ic_pkt_fault_lo = (sticky_lo_reg != `DMI_FAULT_NONE) ? sticky_lo_reg :
      (tlb_fault_lo != `DMI_FAULT_NONE) ? tlb_fault_lo :
      deny_lo ? `DMI_FAULT_ACCESS : `DMI_FAULT_NONE;
  assign ic_pkt_fault_hi = !hi_needed ? `DMI_FAULT_NONE :
      (sticky_hi_reg != `DMI_FAULT_NONE) ? sticky_hi_reg :
      (tlb_fault_hi != `DMI_FAULT_NONE) ? tlb_fault_hi :
      deny_hi ? `DMI_FAULT_ACCESS : `DMI_FAULT_NONE;

  wire [1:0] touch_valid = {
    pkt_fire && hi_needed && !hi_fault && cache_hi, pkt_fire && !lo_fault && cache_lo
  };

  // PREFETCH BUFFER USES
  wire [1:0] pb_use = {pkt_fire && hi_needed && !hi_fault && pb_hi, pkt_fire && !lo_fault && pb_lo};
  wire [2*PB_ENTRY_W-1:0] pb_use_entry;

  // PREFETCH YIELD
  // A prefetch yields to F2's demand lookup, second line hit and buffer uses
  // even when a flush drops the block in F2. The terms leave the flushes out
  // to keep the redirect port off the prefetch acceptance.
  wire f2_take = f2_valid_reg && f2_ready && dl_pkt_ready;
  wire pf_yield = (f2_valid_reg && !f2_ready && !tlb_miss_any && !f2_dirty_reg) ||
      (f2_take && hi_needed && !hi_fault && (cache_hi || pb_hi)) || (f2_take && !lo_fault && pb_lo);

  // buffer lines that a waiting packet takes, kept valid until it is accepted
  wire [PB_LINES-1:0] pb_protect = {PB_LINES{f2_valid_reg && !pkt_fire}} &
      ((pb_entry[0+:PB_LINES] & {PB_LINES{pb_lo}}) |
       (pb_entry[PB_LINES+:PB_LINES] & {PB_LINES{pb_hi && f2_cross_line}}));

  // Both line buffers belong to the head block, so its packet empties them
  // even when a fault in the first line leaves the second unused or in flight.
  wire [1:0] uc_consume = {2{pkt_fire}};

  // F0 READ
  // F1 leaves in every cycle with room, so the macros may be read whenever
  // there is room, and only the blocks taken into F1 wait on the flushes. A
  // park that the registered flush drops holds no read back.
  wire f1_room = !f1_valid_reg || !f2_valid_reg || dl_pkt_ready;
  wire park_held = park_active_reg && !flush_all_reg;
  wire read_open = !fn_fencei && !park_held && f1_room && !fill_busy;
  // A read goes ahead in the cycle of an override's flush, which names only
  // older blocks than the one F0 takes from the port, unless the buffer entry
  // it would read is one of those flushed.
  assign normal_read = !redirect_read && !ftq_flush_all && !read_flushed && read_open &&
      (unread || push);
  wire read_en = redirect_read || read_open;
  wire f1_load = redirect_read || normal_read;
  wire from_port = redirect_read || !unread;
  wire [VA_W-1:0] port_start = s_redirect_valid ? s_redirect_target : ftq_f0_read_start;
  wire [VA_W-1:0] read_start = from_port ? port_start : buffer_start;
  wire [PTR_W-1:0] read_ptr = from_port ? ftq_f0_ptr : buffer_ptr;
  wire [SET_W-1:0] read_set = read_start[13:6];
  wire [SET_W-1:0] read_set_next = read_set + 1'b1;
  wire [WAYS-1:0] read_valid_a;
  wire [WAYS-1:0] read_valid_b;

  // F1 TRANSLATION
  wire f1_cross_page = f1_start_reg[5] && (f1_start_reg[4:1] != 4'd0) && (&f1_start_reg[11:6]);
  wire [VA_W-1:0] f1_next_page = {f1_start_reg[VA_W-1:12] + 1'b1, 12'd0};

  // A block that the flush names starts no walk
  wire f1_named = flushed_by(
      below(f1_ptr_reg[FTQ_IDX_W-1:0]), f1_ptr_reg[FTQ_IDX_W], ftq_partial_flush, ftq_partial_flush_ptr
  );
  wire f1_lookup = f1_valid_reg && !f1_named && !rst;

  assign ic_tlb_valid = {f1_lookup && f1_cross_page, f1_lookup};
  assign ic_tlb_vaddr = {f1_next_page, f1_start_reg};

  // WALK CANCEL
  // A walk set up by an F1 lookup reaches the port one cycle later, together
  // with the registered flushes of the lookup's cycle (the override's partial
  // flush, the flush of everything and fence.i), so the ITLB withdraws it
  // then if they drop the block. A predecode correction in the withdrawal
  // cycle withdraws it too. The terms are registers, or the partial flush,
  // which comes from D2's and the FTQ's registers, so none waits on the
  // redirect port.
  reg looked_up_reg;
  reg [PTR_W-1:0] looked_up_ptr_reg;

  always @(posedge clk) begin
    if (rst) begin
      looked_up_reg <= 1'b0;
    end else begin
      looked_up_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    looked_up_ptr_reg <= f1_ptr_reg;
  end

  assign ic_tlb_cancel = looked_up_reg && (flush_all_reg || fencei_reg || flushed_by(
      below(
          looked_up_ptr_reg[FTQ_IDX_W-1:0]
      ),
      looked_up_ptr_reg[FTQ_IDX_W],
      ftq_partial_flush,
      ftq_partial_flush_ptr
  ));

  // F2's registers take F1's block without the redirect terms, which reach
  // only the valid bits.
  wire f1_cut = fn_fencei || f1_named;
  wire f1_flushed = f1_cut || ftq_flush_all || redirect_take;
  wire f2_free = !f2_valid_reg || pkt_fire || f2_cut;
  wire f1_adv = f1_valid_reg && !f1_cut && !f2_park && f2_free;

  // a line becoming valid in a set that a block in flight has sampled
  wire [SET_W-1:0] f1_set = f1_start_reg[13:6];
  wire f1_cross_line = f1_start_reg[5] && (f1_start_reg[4:1] != 4'd0);
  wire f1_snoop = fill_valid_set && ((fill_set == f1_set) ||
                                     (f1_cross_line && (fill_set == f1_set + 1'b1)));
  wire f2_snoop = fill_valid_set && ((fill_set == f2_set_lo) ||
                                     (f2_cross_line && (fill_set == f2_set_hi)));

  wire [WAYS*WIN_W-1:0] way_window;
  wire [WAYS*TAG_W-1:0] even_tags;
  wire [WAYS*TAG_W-1:0] odd_tags;

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f1_walk_seen_reg <= 1'b0;
      f1_dirty_reg <= 1'b0;
    end else if (redirect_read || !f1_valid_reg || f1_adv || f1_flushed || f2_park) begin
      f1_valid_reg <= f1_load && !(f2_park && !redirect_read);
      f1_walk_seen_reg <= 1'b0;
      f1_dirty_reg <= 1'b0;
    end else begin
      f1_walk_seen_reg <= f1_walk_seen_reg || tlb_walk_done;
      f1_dirty_reg <= f1_dirty_reg || f1_snoop;
    end
  end

  always @(posedge clk) begin
    if (read_en) begin
      f1_ptr_reg <= read_ptr;
      f1_start_reg <= read_start;
      // A read launched with fence.i sees the valid bits before the clear
      f1_lines_valid_reg <= fn_fencei ? {2 * WAYS{1'b0}} : {read_valid_b, read_valid_a};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      f2_valid_reg <= 1'b0;
      f2_walk_seen_reg <= 1'b0;
      f2_dirty_reg <= 1'b0;
    end else if (f1_adv) begin
      f2_valid_reg <= !(ftq_flush_all || redirect_take);
      f2_walk_seen_reg <= f1_walk_seen_reg || tlb_walk_done;
      f2_dirty_reg <= f1_dirty_reg || f1_snoop;
    end else begin
      if (pkt_fire || f2_flushed || f2_park) begin
        f2_valid_reg <= 1'b0;
      end
      f2_walk_seen_reg <= f2_walk_seen_reg || tlb_walk_done;
      f2_dirty_reg <= f2_dirty_reg || f2_snoop;
    end
  end

  always @(posedge clk) begin
    if (f1_adv) begin
      f2_ptr_reg <= f1_ptr_reg;
      f2_start_reg <= f1_start_reg;
      f2_lines_valid_reg <= f1_lines_valid_reg;
      f2_tlb_hit_reg <= tlb_hit;
      f2_tlb_ppn_reg <= tlb_ppn;
      f2_tlb_fault_reg <= tlb_fault;
      f2_even_tags_reg <= even_tags;
      f2_odd_tags_reg <= odd_tags;
      f2_window_reg <= way_window;
    end
  end

  // PARK AND REPLAY
  dmi_ic_park #(
      .MSHR_COUNT(MSHR_COUNT),
      .IDX_W     (IDX_W)
  ) u_park (
      .clk              (clk),
      .rst              (rst),
      .flush_all_reg    (flush_all_reg),
      .fn_fencei        (fn_fencei),
      .head_dropped     (head_dropped),
      .pkt_fire         (pkt_fire),
      .f2_park          (f2_park),
      .tlb_miss_any     (tlb_miss_any),
      .f2_walk_seen_reg (f2_walk_seen_reg),
      .tlb_walk_done    (tlb_walk_done),
      .lk_fire          (lk_fire),
      .lk_need          (lk_need),
      .lk_alloc         (lk_alloc),
      .lk_own           (lk_own),
      .lk_move          (lk_move),
      .lk_no_room       (lk_no_room),
      .lk_idx           (lk_idx),
      .own_mask         (own_mask),
      .wait_mask        (wait_mask),
      .deny             ({deny_hi, deny_lo}),
      .uncached         ({pma_exec_hi && !pma_cache_hi, pma_exec_lo && !pma_cache_lo}),
      .mshr_live        (mshr_live),
      .mshr_busy        (mshr_busy),
      .done_error       (done_error),
      .any_freed        (any_freed),
      .move_live        (move_live),
      .park_active_reg  (park_active_reg),
      .park_any_reg     (park_any_reg),
      .park_own_reg     (park_own_reg),
      .abandon          (abandon),
      .sticky_lo_reg    (sticky_lo_reg),
      .sticky_hi_reg    (sticky_hi_reg),
      .prot_deny_reg    (prot_deny_reg),
      .prot_uncached_reg(prot_uncached_reg),
      .demand_miss_reg  (demand_miss_reg)
  );

  // A lookup or park that the registered flush drops is not counted
  assign ic_demand_miss = demand_miss_reg && !flush_all_reg;
  assign ic_miss_parked = park_held;

  // ARRAYS
  dmi_ic_valid u_valid (
      .clk       (clk),
      .rst       (rst),
      .fencei    (fn_fencei),
      .rd_set_a  (read_set),
      .rd_set_b  (read_set_next),
      .rd_valid_a(read_valid_a),
      .rd_valid_b(read_valid_b),
      .rd_set_c  (pf_probe_set),
      .rd_valid_c(ic_probe_valid),
      .clr_en    (fill_valid_clr),
      .clr_set   (fill_set),
      .clr_way   (fill_way),
      .set_en    (fill_valid_set),
      .set_set   (fill_set),
      .set_way   (fill_way)
  );

  dmi_ic_data u_data (
      .clk         (clk),
      .rd_en       (read_en),
      .rd_lower_set(read_set + {{(SET_W - 1) {1'b0}}, read_start[5]}),
      .rd_upper_set(read_set),
      .rd_offset   (f1_start_reg[5:1]),
      .way_window  (way_window),
      .wr_en       (fill_data_we),
      .wr_way      (fill_way),
      .wr_half     (fill_half),
      .wr_set      (fill_set),
      .wr_data     (fill_data)
  );

  // A tag write takes the copy's macro, so the probe read of that cycle is lost
  assign ic_probe_done = !fill_tag_wanted;

  dmi_ic_tags u_tags (
      .clk            (clk),
      .rd_en          (read_en),
      .rd_even_row    (read_set_next[SET_W-1:1]),
      .rd_odd_row     (read_set[SET_W-1:1]),
      .rd_even_tags   (even_tags),
      .rd_odd_tags    (odd_tags),
      .probe_en       (pf_probe_en),
      .probe_even_row (pf_probe_set[SET_W-1:1]),
      .probe_odd_row  (pf_probe_set[SET_W-1:1]),
      .probe_even_tags(ic_probe_even_tags),
      .probe_odd_tags (ic_probe_odd_tags),
      .wr_en          (fill_tag_we),
      .wr_way         (fill_way),
      .wr_set         (fill_set),
      .wr_tag         (fill_tag)
  );

  // MISS UNIT
  wire pf_req_valid = pf_valid;
  wire [LINE_W-1:0] pf_req_line = pf_line;
  wire [SET_W-1:0] pf_req_set = pf_set;
  wire pf_req_crit = pf_crit;
  wire pf_req_accept;
  wire pf_req_done;
  wire [1:0] pf_req_late;
  wire fill_prefetch;
  wire fill_marked;
  wire [2*WAYS-1:0] lk_marks;
  wire [WAYS-1:0] pf_marks;

  dmi_miss #(
      .VARIANT    (VARIANT),
      .MSHR_COUNT (MSHR_COUNT),
      .PF_MSHR_CAP(PF_MSHR_CAP),
      .IDX_W      (IDX_W),
      .LINE_W     (LINE_W),
      .PB_LINES   (PB_LINES),
      .PB_ENTRY_W (PB_ENTRY_W)
  ) u_miss (
      .clk            (clk),
      .rst            (rst),
      .fencei         (fn_fencei),
      .lk_fire        (lk_fire),
      .lk_need        (lk_need),
      .lk_line        ({line_hi, line_lo}),
      .lk_set         ({f2_set_hi, f2_set_lo}),
      .lk_crit        ({1'b0, f2_start_reg[5]}),
      .lk_match       (lk_match),
      .lk_wait_free   (lk_wait_free),
      .lk_alloc       (lk_alloc),
      .lk_merge       (lk_merge),
      .lk_idx         (lk_idx),
      .lk_move        (lk_move),
      .lk_drop        (flush_all_reg),
      .prot_deny      (prot_deny_reg),
      .prot_uncached  (prot_uncached_reg),
      .touch_valid    (touch_valid),
      .touch_set      ({f2_set_hi, f2_set_lo}),
      .touch_way      ({way_hi, way_lo}),
      .lk_marks       (lk_marks),
      .pf_marks       (pf_marks),
      .pf_valid       (pf_req_valid),
      .pf_line        (pf_req_line),
      .pf_set         (pf_req_set),
      .pf_crit        (pf_req_crit),
      .pf_accept      (pf_req_accept),
      .pf_match       (pf_match),
      .pf_done        (pf_req_done),
      .pf_late        (pf_req_late),
      .pf_reclaim_unused(pf_reclaim_unused),
      .abandon_valid  (abandon),
      .abandon_mask   (park_own_reg),
      .mshr_live      (mshr_live),
      .mshr_busy      (mshr_busy),
      .mshr_prefetch  (mshr_prefetch),
      .mshr_stale     (mshr_stale),
      .done_error     (done_error),
      .any_freed      (any_freed),
      .move_live      (move_live),
      .write_block    (redirect_read),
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
      .fill_prefetch  (fill_prefetch),
      .fill_marked    (fill_marked),
      .fill_move      (fill_move),
      .pb_probe_hit   (pb_probe_hit),
      .pb_room        (pb_room),
      .pb_victim      (pb_victim),
      .pb_alloc       (pb_alloc),
      .pb_held        (pb_held),
      .pb_protect     (pb_protect),
      .pf_yield       (pf_yield),
      .pb_wr_en       (pb_wr_en),
      .pb_wr_first    (pb_wr_first),
      .pb_wr_data_en  (pb_wr_data_en),
      .pb_wr_set_valid(pb_wr_set_valid),
      .pb_wr_used     (pb_wr_used),
      .pb_wr_entry    (pb_wr_entry),
      .pb_wr_half     (pb_wr_half),
      .pb_wr_line     (pb_wr_line),
      .pb_wr_data     (pb_wr_data),
      .mv_req         (pb_use),
      .mv_req_entry   (pb_use_entry),
      .mv_start       (mv_start),
      .mv_entry       (mv_entry),
      .mv_half        (mv_half),
      .mv_data        (mv_data),
      .mv_clear       (mv_clear),
      .uc_clear       (flush_all_reg || head_dropped),
      .uc_consume     (uc_consume),
      .uc_valid       (uc_valid),
      .uc_line        (uc_line),
      .uc_data        (uc_data),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // PREFETCH BUFFER
  // The one-hot hit vectors are encoded only for the use and move ports
  function [PB_ENTRY_W-1:0] encode_entry;
    input [PB_LINES-1:0] onehot;
    integer bit_index;
    begin
      encode_entry = {PB_ENTRY_W{1'b0}};
      for (bit_index = 0; bit_index < PB_LINES; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) begin
          encode_entry = encode_entry | bit_index[PB_ENTRY_W-1:0];
        end
      end
    end
  endfunction

  assign pb_use_entry = {
    encode_entry(pb_entry[PB_LINES+:PB_LINES]), encode_entry(pb_entry[0+:PB_LINES])
  };

  generate
    if (BUFFERED) begin : g_buffer
      dmi_pf_buffer #(
          .LINES  (PB_LINES),
          .ENTRY_W(PB_ENTRY_W),
          .LINE_W (LINE_W)
      ) u_pf_buffer (
          .clk         (clk),
          .rst         (rst),
          .fencei      (fn_fencei),
          .lk_line     ({line_hi, line_lo}),
          .lk_entry    (pb_entry),
          .lk_hit      (pb_hit),
          .lk_data     (pb_data),
          .use_valid   (pb_use),
          .use_entry   (pb_use_entry),
          .use_first   (pb_first_use),
          .probe_line  (pf_req_line),
          .probe_hit   (pb_probe_hit),
          .wr_en       (pb_wr_en),
          .wr_first    (pb_wr_first),
          .wr_data_en  (pb_wr_data_en),
          .wr_set_valid(pb_wr_set_valid),
          .wr_used     (pb_wr_used),
          .wr_entry    (pb_wr_entry),
          .wr_half     (pb_wr_half),
          .wr_line     (pb_wr_line),
          .wr_data     (pb_wr_data),
          .move_entry  (mv_entry),
          .move_half   (mv_half),
          .move_data   (mv_data),
          .move_clear  (mv_clear),
          .held        (pb_held),
          .room        (pb_room),
          .victim      (pb_victim),
          .alloc_valid (pb_alloc),
          .unused_count(pb_unused_count)
      );
    end else begin : g_no_buffer
      assign pb_entry = {2 * PB_LINES{1'b0}};
      assign pb_hit = 2'b00;
      assign pb_data = {4 * HALF_W{1'b0}};
      assign pb_first_use = 2'b00;
      assign pb_probe_hit = 1'b0;
      assign pb_room = 1'b0;
      assign pb_victim = {PB_ENTRY_W{1'b0}};
      assign mv_data = {HALF_W{1'b0}};
      assign pb_unused_count = 5'd0;

      // Variant F has no buffer to write or move from
      wire unused_buffer = |{pb_alloc, pb_held, pb_wr_en, pb_wr_first, pb_wr_data_en,
          pb_wr_set_valid, pb_wr_used, pb_wr_entry, pb_wr_half, pb_wr_line, pb_wr_data, mv_entry, mv_half,
          mv_clear};
    end
  endgenerate

  assign pf_accept = pf_req_accept;

  // PREFETCH EVENTS
  dmi_ic_events #(
      .VARIANT(VARIANT)
  ) u_events (
      .clk            (clk),
      .rst            (rst),
      .fn_fencei      (fn_fencei),
      .touch_valid    (touch_valid),
      .touch_set      ({f2_set_hi, f2_set_lo}),
      .touch_way      ({way_hi, way_lo}),
      .hit_lo         (hit_lo),
      .hit_hi         (hit_hi),
      .fill_valid_clr (fill_valid_clr),
      .fill_valid_set (fill_valid_set),
      .fill_prefetch  (fill_prefetch),
      .fill_marked    (fill_marked),
      .fill_set       (fill_set),
      .fill_way       (fill_way),
      .pf_set         (pf_req_set),
      .lk_marks       (lk_marks),
      .pf_marks       (pf_marks),
      .lk_fire        (lk_fire),
      .lk_drop        (flush_all_reg),
      .pf_req_late    (pf_req_late),
      .pf_req_valid   (pf_req_valid),
      .pf_req_accept  (pf_req_accept),
      .pf_req_done    (pf_req_done),
      .pb_first_use   (pb_first_use),
      .pb_unused_count(pb_unused_count + {4'd0, pf_reclaim_unused[0]} +
                       {4'd0, pf_reclaim_unused[1]}),
      .ic_pf_issued   (ic_pf_issued),
      .ic_pf_used     (ic_pf_used),
      .ic_pf_late     (ic_pf_late),
      .ic_pf_unused   (ic_pf_unused),
      .ic_pf_done     (ic_pf_done)
  );

  // Class and stale status, the buffer counts and the park cause are for the checkers
  wire unused_status = |{mshr_prefetch, mshr_stale, fill_id, lk_merge, fill_move, mv_start, count, issued,
      park_any_reg};
  wire unused_vaddr_top = |{f2_start_reg[VA_W-1:14]};

endmodule

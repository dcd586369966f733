// F2 lookup, faults, outcome, packet and park of the L1I.
`include "dmi_defs.vh"

module dmi_ic_f2 #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter MSHR_COUNT = 16,
    parameter IDX_W = 4,
    parameter PB_LINES = 16
) (
    input wire clk,
    input wire rst,

    // FLUSHES
    input wire               ftq_flush_all,
    input wire               ftq_partial_flush,
    input wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input wire               redirect_take,

    // OVERRIDE EXIT
    input wire                     ftq_ovr_valid,
    input wire [      FTQ_IDX_W:0] ftq_ovr_ptr,
    input wire [`DMI_HW_IDX_W-1:0] ftq_ovr_offset,

    // F2 REGISTERS
    input wire                                   f2_valid_reg,
    input wire [                    FTQ_IDX_W:0] f2_ptr_reg,
    input wire [                  `DMI_VA_W-1:0] f2_start_reg,
    input wire [              `DMI_HW_IDX_W-1:0] f2_exit_offset,
    input wire                                   f2_target_reg,
    input wire                                   f2_first_reg,
    input wire [                2*`DMI_WAYS-1:0] f2_lines_valid_reg,
    input wire [                            1:0] f2_dirty_reg,
    input wire [                            1:0] f2_retag_mark,  // lines marked in this first cycle
    input wire [                2*`DMI_WAYS-1:0] f2_fresh_reg,
    input wire [                2*`DMI_WAYS-1:0] f2_retag_reg,
    input wire [                            1:0] f2_tlb_hit_reg,
    input wire [               2*`DMI_PPN_W-1:0] f2_tlb_ppn_reg,
    input wire [             2*`DMI_FAULT_W-1:0] f2_tlb_fault_reg,
    input wire [       `DMI_WAYS*`DMI_TAG_W-1:0] f2_even_tags_reg,
    input wire [       `DMI_WAYS*`DMI_TAG_W-1:0] f2_odd_tags_reg,
    input wire [`DMI_WAYS*`DMI_BLOCK_DATA_W-1:0] f2_window_reg,

    // PROTECTION CONFIGURATION
    input wire [                     `DMI_PRIV_W-1:0] csr_priv,
    input wire [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,

    // LINE LOOKUP
    output wire [               `DMI_SET_W-1:0] f2_set_lo,
    output wire [               `DMI_SET_W-1:0] f2_set_hi,
    output wire                                 f2_cross_line,
    output wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] line_lo,
    output wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] line_hi,
    output reg  [                `DMI_WAYS-1:0] hit_lo,
    output reg  [                `DMI_WAYS-1:0] hit_hi,
    output wire [               `DMI_WAY_W-1:0] way_lo,
    output wire [               `DMI_WAY_W-1:0] way_hi,

    // HEAD BLOCK
    input wire flush_all_reg,
    input wire head_dropped,
    input wire f2_walk_seen_reg,
    input wire tlb_walk_done,

    // PARK STATE
    output wire                  park_active_reg,
    output wire                  park_any_reg,
    output wire [MSHR_COUNT-1:0] park_own_reg,
    output wire                  abandon,
    output wire [           1:0] prot_deny_reg,
    output wire [           1:0] prot_uncached_reg,
    output wire                  demand_miss_reg,

    // MISS UNIT STATUS
    input wire [MSHR_COUNT-1:0] mshr_live,
    input wire [MSHR_COUNT-1:0] mshr_busy,
    input wire [MSHR_COUNT-1:0] done_error,
    input wire                  any_freed,
    input wire                  move_live,

    // MISS LOOKUP
    input  wire [        1:0] lk_match,
    input  wire [        1:0] lk_wait_free,
    input  wire [        1:0] lk_alloc,
    input  wire [2*IDX_W-1:0] lk_idx,
    input  wire [        1:0] lk_move,
    output wire [        1:0] lk_need,
    output wire               lk_fire,
    output wire [        1:0] lk_replay,
    output wire               lk_drop_hi,

    // UNCACHED LINE BUFFERS
    input  wire [                              1:0] uc_valid,
    input  wire [2*(`DMI_PA_W-`DMI_LINE_OFF_W)-1:0] uc_line,
    input  wire [           4*`DMI_HALF_LINE_W-1:0] uc_data,
    output wire [                              1:0] uc_consume,

    // PREFETCH BUFFER
    input  wire [        2*PB_LINES-1:0] pb_entry,
    input  wire [                   1:0] pb_hit,
    input  wire [4*`DMI_HALF_LINE_W-1:0] pb_data,
    output wire [                   1:0] pb_use,
    output wire [          PB_LINES-1:0] pb_protect,
    output wire                          pf_yield,

    // F2 OUTCOME
    output wire       f2_cut,
    output wire       f2_flushed,
    output wire       pkt_fire,
    output wire       f2_park,
    output wire [1:0] touch_valid,

    // FETCH PACKET TO PREDECODE
    output wire                         ic_pkt_valid,
    input  wire                         dl_pkt_ready,
    output wire [          FTQ_IDX_W:0] ic_pkt_ptr,
    output wire [        `DMI_VA_W-1:0] ic_pkt_start,
    output wire [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    output wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    output wire [     `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    output wire                         ic_pkt_whole,

    // WHOLE PACKET REPORT TO THE FTQ
    output reg                  ic_whole_valid,
    output reg  [FTQ_IDX_W:0]   ic_whole_ptr
);

  localparam PTR_W = FTQ_IDX_W + 1;
  localparam WAY_W = `DMI_WAY_W;
  localparam WAYS = `DMI_WAYS;
  localparam TAG_W = `DMI_TAG_W;
  localparam PPN_W = `DMI_PPN_W;
  localparam WIN_W = `DMI_BLOCK_DATA_W;
  localparam FAULT_W = `DMI_FAULT_W;
  localparam LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam HW_W = 5;  // halfword offset in a line

  `include "dmi_ftq_age.vh"
  `include "dmi_block_end.vh"

  /* verilator lint_off UNUSEDSIGNAL */
  // way 0 is the encoding of an all-zero vector as well
  function [WAY_W-1:0] encode_way;
    input [WAYS-1:0] onehot;
    begin
      encode_way = {onehot[3] || onehot[2], onehot[3] || onehot[1]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // F2 LOOKUP
  assign f2_set_lo = f2_start_reg[13:6];
  assign f2_set_hi = f2_set_lo + 1'b1;
  wire [HW_W-1:0] f2_offset = f2_start_reg[5:1];
  assign f2_cross_line = f2_start_reg[5] && (f2_start_reg[4:1] != 4'd0);
  wire f2_cross_page = f2_cross_line && (&f2_start_reg[11:6]);
  wire f2_last_hw = &f2_offset;
  wire [PPN_W-1:0] ppn_lo = f2_tlb_ppn_reg[0+:PPN_W];
  wire [PPN_W-1:0] ppn_hi = f2_cross_page ? f2_tlb_ppn_reg[PPN_W+:PPN_W] : ppn_lo;
  assign line_lo = {ppn_lo, f2_start_reg[11:6]};
  assign line_hi = {ppn_hi, f2_start_reg[11:6] + 6'd1};
  wire [WAYS*TAG_W-1:0] tags_lo = f2_set_lo[0] ? f2_odd_tags_reg : f2_even_tags_reg;
  wire [WAYS*TAG_W-1:0] tags_hi = f2_set_lo[0] ? f2_even_tags_reg : f2_odd_tags_reg;

  integer w;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      hit_lo[w] = f2_lines_valid_reg[w] && (tags_lo[w*TAG_W+:TAG_W] == ppn_lo);
      hit_hi[w] = f2_lines_valid_reg[WAYS+w] && (tags_hi[w*TAG_W+:TAG_W] == ppn_hi);
    end
  end

  // REPLAY MARK
  // A way made valid after the read with the tag of a missing line holds that
  // line now, so the line replays instead of allocating a second copy. The
  // ways that still have the tag read at F0 are compared here, and the
  // retagged ways by the pipeline registers in F2's first cycle.
  reg [WAYS-1:0] fresh_lo;
  reg [WAYS-1:0] fresh_hi;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      fresh_lo[w] = f2_fresh_reg[w] && (tags_lo[w*TAG_W+:TAG_W] == ppn_lo);
      fresh_hi[w] = f2_fresh_reg[WAYS+w] && (tags_hi[w*TAG_W+:TAG_W] == ppn_hi);
    end
  end

  wire replay_lo = (|fresh_lo) || f2_retag_mark[0] || f2_dirty_reg[0];
  wire replay_hi = (|fresh_hi) || f2_retag_mark[1] || f2_dirty_reg[1];

  assign way_lo = encode_way(hit_lo);
  assign way_hi = encode_way(hit_hi);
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

  // BLOCK END
  // A block that starts in the line's last halfword needs the next line only
  // for a 32-bit instruction there. Its length bits are taken from every
  // source of the first line beside the hit compare. While the first line is
  // missing the length is not known, and both lines are read.
  reg [WAYS-1:0] way_long;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      way_long[w] = &f2_window_reg[w*WIN_W+:2];
    end
  end

  wire pb_long = &pb_data[31*16+:2];
  wire uc_long = uc_match_lo[0] ? (&uc_data[31*16+:2]) : (&uc_data[2*HALF_W+31*16+:2]);
  wire lo_long = (|(hit_lo & way_long)) || (pb_lo && pb_long) || (uc_lo && uc_long);
  wire first_short = (cache_lo || pb_lo || uc_lo) && !lo_long;
  wire f2_end_cross = past_line(f2_offset, f2_exit_offset) || (f2_last_hw && !first_short);
  wire f2_may_end_first = !f2_last_hw || first_short;

  // PARK STATE
  wire [FAULT_W-1:0] sticky_lo_reg;
  wire [FAULT_W-1:0] sticky_hi_reg;

  // TRANSLATION AND FAULTS PER LINE
  wire [FAULT_W-1:0] tlb_fault_lo = f2_tlb_fault_reg[0+:FAULT_W];
  wire [FAULT_W-1:0] tlb_fault_hi = f2_cross_page ? f2_tlb_fault_reg[FAULT_W+:FAULT_W] : `DMI_FAULT_NONE;
  wire tlb_hit_lo = f2_tlb_hit_reg[0];
  wire tlb_hit_hi = f2_cross_page ? f2_tlb_hit_reg[1] : tlb_hit_lo;

  wire lo_fault = (sticky_lo_reg != `DMI_FAULT_NONE) || (tlb_fault_lo != `DMI_FAULT_NONE);
  wire lo_tlb_miss = !lo_fault && !tlb_hit_lo;

  // A redirect target's second page is walked only after its exit is final,
  // so F2 does not wait for it. A target that starts in the last halfword
  // keeps its walk.
  wire hi_unwalked = f2_target_reg && !f2_last_hw && tlb_hit_lo;
  wire lo_ok = lo_fault || (tlb_hit_lo && (cache_lo || pb_lo || uc_lo));
  wire hi_needed = f2_end_cross && !lo_fault;
  wire hi_fault = (sticky_hi_reg != `DMI_FAULT_NONE) || (tlb_fault_hi != `DMI_FAULT_NONE);
  wire hi_tlb_miss = hi_needed && !hi_fault && !tlb_hit_hi;
  wire hi_ok = !hi_needed || hi_fault || (tlb_hit_hi && (cache_hi || pb_hi || uc_hi));
  wire [1:0] line_miss = {hi_needed && !hi_ok && !hi_tlb_miss, !lo_ok && !lo_tlb_miss};
  wire hi_known = hi_needed && !hi_fault && tlb_hit_hi;  // translated, no fault

  // SHORT TARGET PACKET
  // A redirect target's exit comes from P1, and P2 may still move it into the
  // first line in this cycle, so a present first line is handed over without
  // a missing or untranslated second line instead of parking on it. The
  // second line is looked up in the target's first F2 cycle all the same,
  // and the lookup is undone in the next cycle when P2 ends the block in its
  // first line. Delivery ends the block at the line end when the exit stays
  // past it. A block that no exit ends in its first line parks.
  wire lo_present = !lo_fault && tlb_hit_lo && (cache_lo || pb_lo || uc_lo);
  wire hi_short = f2_target_reg && hi_needed && lo_present && f2_may_end_first && !hi_fault;
  assign lk_replay = line_miss & {replay_hi, replay_lo};
  assign lk_need   = line_miss & ~lk_replay;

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
  // The lookup and the packet leave the backend redirect and the fences out.
  // A block that they drop here is dropped by the registered flush in the
  // next cycle.
  assign f2_cut = flushed_by(
      below(f2_ptr_reg[FTQ_IDX_W-1:0]), f2_ptr_reg[FTQ_IDX_W], ftq_partial_flush, ftq_partial_flush_ptr
  );
  assign f2_flushed = f2_cut || ftq_flush_all || redirect_take;
  wire f2_live = f2_valid_reg && !f2_cut;
  wire f2_ready = lo_ok && (hi_ok || hi_short);
  wire pkt_valid = f2_live && f2_ready;
  assign pkt_fire = pkt_valid && dl_pkt_ready;
  assign f2_park  = f2_live && !f2_ready;
  wire tlb_miss_any = lo_tlb_miss || (hi_tlb_miss && !hi_unwalked);
  wire short_lookup = f2_first_reg && hi_short && lk_need[1];
  assign lk_fire = (f2_park && !tlb_miss_any && (|lk_need)) || (f2_live && short_lookup);

  // LOOKUP UNDO
  // The second line of a lookup is not needed when the next cycle's
  // override ends its block in the first line. The miss unit then frees its
  // MSHR before the AR, or undoes its merge.
  reg lk_hi_reg;
  reg [PTR_W-1:0] lk_hi_ptr_reg;
  reg [HW_W-1:0] lk_hi_hw_reg;
  reg lk_hi_long_reg;  // a 32-bit instruction, or not known, in the last halfword

  always @(posedge clk) begin
    if (rst) begin
      lk_hi_reg <= 1'b0;
      lk_hi_ptr_reg <= {PTR_W{1'b0}};
      lk_hi_hw_reg <= {HW_W{1'b0}};
      lk_hi_long_reg <= 1'b1;
    end else begin
      lk_hi_reg <= lk_fire && lk_need[1];
      lk_hi_ptr_reg <= f2_ptr_reg;
      lk_hi_hw_reg <= f2_offset;
      lk_hi_long_reg <= !first_short;
    end
  end

  assign lk_drop_hi = lk_hi_reg && ftq_ovr_valid && (ftq_ovr_ptr == lk_hi_ptr_reg) &&
      !past_line(lk_hi_hw_reg, ftq_ovr_offset) && !((&lk_hi_hw_reg) && lk_hi_long_reg);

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
  assign ic_pkt_fault_hi = !(hi_needed && (tlb_hit_hi || hi_fault)) ? `DMI_FAULT_NONE :
      (sticky_hi_reg != `DMI_FAULT_NONE) ? sticky_hi_reg :
      (tlb_fault_hi != `DMI_FAULT_NONE) ? tlb_fault_hi :
      deny_hi ? `DMI_FAULT_ACCESS : `DMI_FAULT_NONE;

  // WHOLE PACKET
  // A packet is whole when every byte of its window up to a faulting line is
  // valid, also the second line of a block that ends in its first line when
  // that line hits. An override that extends such a block then needs no
  // refetch. A short target packet is not whole.
  wire hi_present = tlb_hit_hi && !hi_fault && !deny_hi && (cache_hi || pb_hi || uc_hi);
  wire pkt_whole = !f2_cross_line || lo_fault || hi_present || (hi_needed && hi_ok);

  assign ic_pkt_whole = pkt_whole;

  always @(posedge clk) begin
    if (rst) begin
      ic_whole_valid <= 1'b0;
    end else begin
      ic_whole_valid <= pkt_fire && pkt_whole;
    end
  end

  always @(posedge clk) begin
    ic_whole_ptr <= f2_ptr_reg;
  end

  // A hit on a way that a refill or move retagged after the read delivers the
  // old copy, but the use and the PLRU touch would land on the new line.
  wire retag_lo = |(hit_lo & f2_retag_reg[0+:WAYS]);
  wire retag_hi = |(hit_hi & f2_retag_reg[WAYS+:WAYS]);
  assign touch_valid = {
    pkt_fire && hi_known && cache_hi && !retag_hi,
    pkt_fire && !lo_fault && cache_lo && !retag_lo
  };

  // PREFETCH BUFFER USES
  assign pb_use = {pkt_fire && hi_known && pb_hi, pkt_fire && !lo_fault && pb_lo};

  // PREFETCH YIELD
  // A prefetch yields to F2's demand lookup, second line hit and buffer uses
  // even when a flush drops the block in F2. The terms leave the flushes out
  // to keep the redirect port off the prefetch acceptance.
  wire f2_take = f2_valid_reg && f2_ready && dl_pkt_ready;
  assign pf_yield = (f2_valid_reg && !f2_ready && !tlb_miss_any && (|lk_need)) ||
      (f2_valid_reg && short_lookup) || (f2_take && hi_known && (cache_hi || pb_hi)) ||
      (f2_take && !lo_fault && pb_lo);

  // Buffer lines that a waiting packet takes, kept valid until it is
  // accepted. A block that the partial flush drops holds none, and the
  // flush's cut is the last gate, as it was through the packet fire.
  assign pb_protect = {PB_LINES{f2_live && !(f2_ready && dl_pkt_ready)}} &
      ((pb_entry[0+:PB_LINES] & {PB_LINES{pb_lo}}) |
       (pb_entry[PB_LINES+:PB_LINES] & {PB_LINES{pb_hi && f2_end_cross && tlb_hit_hi}}));

  // Both line buffers belong to the head block, so its packet empties them
  // even when a fault in the first line leaves the second unused or in flight.
  assign uc_consume = {2{pkt_fire}};

  // PARK AND REPLAY
  dmi_ic_park #(
      .MSHR_COUNT(MSHR_COUNT),
      .IDX_W     (IDX_W)
  ) u_park (
      .clk              (clk),
      .rst              (rst),
      .flush_all_reg    (flush_all_reg),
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

endmodule

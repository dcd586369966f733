// Requests for the next line or page made by blocks that end in their first line.
package tb_first_line_pkg;

  // Delivered blocks whose 32 bytes cross into the next line and whose final exit is in the
  // first line, and what they asked for beyond it
  longint unsigned blocks = 0;
  longint unsigned after_f0 = 0;  // of them, given that exit by a P2 override after F0
  longint unsigned lookups = 0;  // F2 demand lookups that missed the second line
  longint unsigned ars = 0;  // ARs of MSHRs that such a lookup claimed
  longint unsigned page_misses = 0;  // ITLB lookups that missed the second page
  longint unsigned walks = 0;  // L2 TLB requests for that page
  // Blocks left out, by reason
  longint unsigned skipped[string];
  string examples[$];

  bit check = 0;  // +first_line_check fails the test on an AR or walk

  function automatic void skip(string reason);
    if (!skipped.exists(reason)) skipped[reason] = 0;
    skipped[reason]++;
  endfunction

  function automatic void report(bit complete);
    $display("  blocks that end in their first line with 32 bytes crossing into the next: %0d (%0d given that exit by P2 after F0), next-line demand lookups %0d, ARs %0d, next-page ITLB misses %0d, walks %0d",
             blocks, after_f0, lookups, ars, page_misses, walks);
    foreach (skipped[reason])
      $display("  blocks that end in their first line not counted, %s: %0d", reason, skipped[reason]);
    foreach (examples[i]) $display("    %s", examples[i]);
    if (check && ars + walks != 0)
      tb_pkg::tb_error($sformatf("%0d ARs and %0d walks for the next line or page of blocks that end in their first line",
                                 ars, walks));
  endfunction

endpackage

module tb_first_line_monitor #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W = 6,
    parameter int MSHR_COUNT = 16,
    parameter int MSHR_IDX_W = 4
) (
    input logic clk,
    input logic rst,
    // prediction
    input logic bp_p2_valid,
    input logic [FTQ_IDX_W:0] bp_p2_ptr,
    input logic ftq_rec_valid,
    // F0 and F1
    input logic ftq_f0_valid,
    input logic ic_f0_ready,
    input logic [FTQ_IDX_W:0] ftq_f0_ptr,
    input logic [63:0] ftq_f0_start,
    input logic ftq_f0_redirect,
    input logic f1_valid,
    input logic [FTQ_IDX_W:0] f1_ptr,
    input logic [1:0] ic_tlb_valid,
    input logic [127:0] ic_tlb_vaddr,
    input logic [1:0] tlb_hit,
    // F2 demand lookup
    input logic [FTQ_IDX_W:0] f2_ptr,
    input logic lk_fire,
    input logic [1:0] lk_need,
    input logic [1:0] lk_alloc,
    input logic [1:0] lk_merge,
    input logic [2*MSHR_IDX_W-1:0] lk_idx,
    input logic [MSHR_COUNT-1:0] mshr_prefetch,
    input logic [49:0] line_hi,
    input logic [49:0] line_lo,
    // ports
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [3:0] m_axi_arid,
    input logic [55:0] m_axi_araddr,
    input logic m_tlb_req_valid,
    input logic m_tlb_req_ready,
    input logic [35:0] m_tlb_req_vpn,
    input logic s_redirect_valid,
    input logic s_redirect_ready,
    input logic s_fence_valid,
    input logic s_fence_ready,
    input logic m_dec_valid,
    input logic m_dec_ready,
    input logic [7:0] m_dec_lane_valid,
    input logic [511:0] m_dec_pc,
    input logic [8*FTQ_IDX_W-1:0] m_dec_ftq_idx,
    input logic [31:0] m_dec_offset,
    input logic [7:0] m_dec_rvc,
    input logic [7:0] m_dec_pred_taken,
    input logic [15:0] m_dec_fault
);
  import tb_first_line_pkg::*;

  typedef struct {
    bit fetched;
    int generation;
    longint unsigned start;
    longint unsigned f0_cycle;
    bit p2_after_f0;
    bit first_miss;  // F2 missed the first line, so the block's length was unknown there
    bit lookup;
    bit ar;
    bit page_miss;
    bit walk;
    longint unsigned ar_cycle;
    longint unsigned walk_cycle;
    bit counted;  // delivered and counted
    longint unsigned end_address;
  } block_t;

  block_t blocks_by_idx[FTQ_ENTRIES];
  int generation = 0;
  bit corrected[FTQ_ENTRIES];

  // The last demand lookup that allocated, re-armed or merged into each MSHR, until its
  // first ARVALID
  bit claim_open[MSHR_COUNT];
  bit claim_second[MSHR_COUNT];  // for the second line of its block
  int claim_idx[MSHR_COUNT];
  int claim_generation[MSHR_COUNT];
  longint unsigned claim_line[MSHR_COUNT];

  // An AR claimed for a second line, judged in the next cycle
  bit ar_pending = 0;
  int ar_pending_id;
  int ar_pending_idx;
  int ar_pending_generation;
  longint unsigned ar_pending_cycle;

  // Second pages that missed the ITLB, until their walk request or 8 cycles
  bit miss_open;
  int miss_idx;
  int miss_generation;
  longint unsigned miss_vpn;
  longint unsigned miss_cycle;

  // The run of lanes of the block being delivered
  bit run_open = 0;
  int run_idx;
  longint unsigned run_start;
  longint unsigned run_first_pc;
  bit run_first_rvc;
  bit run_first_fault;
  int run_last_offset;
  bit run_last_taken;
  longint unsigned run_end;  // end of the last lane

  bit arvalid_before = 0;

  function automatic void note(string text);
    if (examples.size() < 8) examples.push_back(text);
  endfunction

  // a request for the line or page past the block's end, of 2**shift bytes
  function automatic void note_past_end(int idx, string request, int shift, longint unsigned at);
    block_t b = blocks_by_idx[idx];
    note($sformatf("block at %h (entry %0d, F0 in cycle %0d%s) ends at %h and %s %h in cycle %0d",
                   b.start, idx, b.f0_cycle, b.p2_after_f0 ? ", exit from P2 after F0" : "",
                   b.end_address, request, ((b.start >> shift) + 1) << shift, at));
  endfunction

  function automatic void note_ar(int idx);
    ars++;
    note_past_end(idx, "presented an AR for line", 6, blocks_by_idx[idx].ar_cycle);
  endfunction

  function automatic void note_walk(int idx);
    walks++;
    note_past_end(idx, "requested a walk of page", 12, blocks_by_idx[idx].walk_cycle);
  endfunction

  // The run ends at a lane of another entry, which may be the upper half of a 32-bit
  // instruction that starts in the block's last halfword
  function automatic void close_run(bit next_valid, longint unsigned next_pc, bit next_rvc,
                                    int next_offset, bit next_fault);
    longint unsigned block_end;
    longint unsigned line_end;
    block_t b;
    run_open = 0;
    if (run_last_taken || run_last_offset < 14) block_end = run_start + 2 * (run_last_offset + 1);
    else block_end = run_start + 32;
    if (!run_last_taken && run_last_offset < 14 && next_valid && !next_fault && !next_rvc
        && next_offset == 0 && next_pc == block_end)
      block_end += 2;
    line_end = ((run_start >> 6) + 1) << 6;
    if (((run_start + 31) >> 6) == (run_start >> 6) || block_end > line_end) return;
    b = blocks_by_idx[run_idx];
    if (corrected[run_idx]) begin
      skip("corrected by predecode after its fetch");
      return;
    end
    if (!b.fetched || b.start != run_start) begin
      skip("no fetch record of the block");
      return;
    end
    if (b.first_miss) begin
      skip("first line missed in F2");
      return;
    end
    // the L1I reads the halfword at the start, here the upper half of an instruction
    if (run_start[5:1] == 5'h1f && (run_first_fault || run_first_pc != run_start)) begin
      skip("start in the last halfword inside an instruction of the block before");
      return;
    end
    blocks_by_idx[run_idx].counted = 1;
    blocks_by_idx[run_idx].end_address = block_end;
    blocks++;
    if (b.p2_after_f0) after_f0++;
    if (b.lookup) lookups++;
    if (b.ar) note_ar(run_idx);
    if (b.page_miss) page_misses++;
    if (b.walk) note_walk(run_idx);
  endfunction

  initial if ($test$plusargs("first_line_check")) check = 1;

  always @(posedge clk) begin
    int idx;
    int id;
    longint unsigned pc;
    int offset;
    bit rvc;
    bit fault;
    if (rst) begin
      foreach (blocks_by_idx[i]) blocks_by_idx[i].fetched = 0;
      foreach (corrected[i]) corrected[i] = 0;
      foreach (claim_open[i]) claim_open[i] = 0;
      ar_pending = 0;
      miss_open = 0;
      run_open = 0;
      arvalid_before = 0;
    end else begin
      // DELIVERY
      if (m_dec_valid && m_dec_ready)
        for (int i = 0; i < 8; i++) begin
          if (!m_dec_lane_valid[i]) break;
          idx = int'(m_dec_ftq_idx[FTQ_IDX_W*i+:FTQ_IDX_W]);
          pc = m_dec_pc[64*i+:64];
          offset = int'(m_dec_offset[4*i+:4]);
          rvc = m_dec_rvc[i];
          fault = m_dec_fault[2*i+:2] != 0;
          if (run_open && idx != run_idx) close_run(1, pc, rvc, offset, fault);
          if (!run_open) begin
            run_open = 1;
            run_idx = idx;
            run_start = fault ? pc - 2 * offset : pc + (rvc ? 2 : 4) - 2 * (offset + 1);
            run_first_pc = pc;
            run_first_rvc = rvc;
            run_first_fault = fault;
          end
          run_last_offset = offset;
          run_last_taken = m_dec_pred_taken[i];
        end
      // a redirect, correction or fence cuts the block being delivered
      if ((s_redirect_valid && s_redirect_ready) || (s_fence_valid && s_fence_ready)
          || (tb_pdr_pkg::accepted && run_open && tb_pdr_pkg::ptr % FTQ_ENTRIES == run_idx))
        run_open = 0;
      if (s_redirect_valid && s_redirect_ready) foreach (corrected[i]) corrected[i] = 0;
      if (tb_pdr_pkg::accepted) corrected[tb_pdr_pkg::ptr % FTQ_ENTRIES] = 1;

      // F0
      if (ftq_f0_valid && (ic_f0_ready || ftq_f0_redirect)) begin
        idx = int'(ftq_f0_ptr) % FTQ_ENTRIES;
        generation++;
        blocks_by_idx[idx] = '{default: 0};
        blocks_by_idx[idx].fetched = 1;
        blocks_by_idx[idx].generation = generation;
        blocks_by_idx[idx].start = ftq_f0_start;
        blocks_by_idx[idx].f0_cycle = tb_pkg::cycle;
        corrected[idx] = 0;
      end

      // P2 OVERRIDES
      if (bp_p2_valid && !ftq_rec_valid) begin
        idx = int'(bp_p2_ptr) % FTQ_ENTRIES;
        if (blocks_by_idx[idx].fetched && blocks_by_idx[idx].f0_cycle <= tb_pkg::cycle)
          blocks_by_idx[idx].p2_after_f0 = 1;
      end

      // F1: the second page's lookup
      if (miss_open && tb_pkg::cycle > miss_cycle + 8) miss_open = 0;
      if (miss_open && m_tlb_req_valid && m_tlb_req_ready && longint'(m_tlb_req_vpn) == miss_vpn) begin
        miss_open = 0;
        if (blocks_by_idx[miss_idx].generation == miss_generation && !blocks_by_idx[miss_idx].walk) begin
          blocks_by_idx[miss_idx].walk = 1;
          blocks_by_idx[miss_idx].walk_cycle = tb_pkg::cycle;
          if (blocks_by_idx[miss_idx].counted) note_walk(miss_idx);
        end
      end
      if (f1_valid && ic_tlb_valid[1] && !tlb_hit[1]) begin
        idx = int'(f1_ptr) % FTQ_ENTRIES;
        if (blocks_by_idx[idx].fetched
            && (ic_tlb_vaddr[127:76] != ic_tlb_vaddr[63:12])) begin
          blocks_by_idx[idx].page_miss = 1;
          miss_open = 1;
          miss_idx = idx;
          miss_generation = blocks_by_idx[idx].generation;
          miss_vpn = longint'(ic_tlb_vaddr[64+12+:36]);
          miss_cycle = tb_pkg::cycle;
        end
      end

      // AR OF A CLAIMED MSHR
      // An override can undo a merge in the cycle of the MSHR's first ARVALID, which then
      // stays a prefetch AR, so an AR is judged in the next cycle.
      if (ar_pending) begin
        ar_pending = 0;
        if (!mshr_prefetch[ar_pending_id] && blocks_by_idx[ar_pending_idx].generation == ar_pending_generation
            && !blocks_by_idx[ar_pending_idx].ar) begin
          blocks_by_idx[ar_pending_idx].ar = 1;
          blocks_by_idx[ar_pending_idx].ar_cycle = ar_pending_cycle;
          if (blocks_by_idx[ar_pending_idx].counted) note_ar(ar_pending_idx);
        end
      end
      if (m_axi_arvalid && !arvalid_before) begin
        id = int'(m_axi_arid);
        if (claim_open[id] && claim_second[id] && (longint'(m_axi_araddr) >> 6) == claim_line[id]) begin
          ar_pending = 1;
          ar_pending_id = id;
          ar_pending_idx = claim_idx[id];
          ar_pending_generation = claim_generation[id];
          ar_pending_cycle = tb_pkg::cycle;
        end
        claim_open[id] = 0;
      end

      // F2
      if (lk_fire) begin
        idx = int'(f2_ptr) % FTQ_ENTRIES;
        if (lk_need[0]) blocks_by_idx[idx].first_miss = 1;
        if (lk_need[1] && line_hi != line_lo) blocks_by_idx[idx].lookup = 1;
        for (int half = 0; half < 2; half++)
          if (lk_need[half] && (lk_alloc[half] || lk_merge[half])) begin
            id = int'(lk_idx[MSHR_IDX_W*half+:MSHR_IDX_W]);
            claim_open[id] = 1;
            claim_second[id] = half == 1 && line_hi != line_lo;
            claim_idx[id] = idx;
            claim_generation[id] = blocks_by_idx[idx].generation;
            claim_line[id] = longint'(half == 1 ? line_hi : line_lo);
          end
      end

      arvalid_before = m_axi_arvalid && !m_axi_arready;
    end
  end

endmodule

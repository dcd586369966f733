// Reference model of the prediction unit, compared with its ports.
`include "dmi_defs.vh"

module dmi_bpu_model
  import dmi_tlm_pkg::*;
#(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter SWEEP_CYCLES = 512,
    parameter RAS_NODES = 32,
    parameter RAS_COMMITTED = 32
) (
    input logic clk,
    input logic rst,

    input logic [`DMI_VA_W-1:0] csr_boot_addr,

    input logic               ftq_alloc_ready,
    input logic [FTQ_IDX_W:0] ftq_alloc_ptr,

    input logic                     bp_p1_valid,
    input logic [`DMI_VA_W-1:0]     bp_p1_start,
    input logic                     bp_p1_taken,
    input logic [`DMI_HW_IDX_W-1:0] bp_p1_offset,
    input logic [`DMI_CFI_W-1:0]    bp_p1_cfi,
    input logic [`DMI_VA_W-1:0]     bp_p1_target,
    input logic                     bp_p1_sweep,
    input logic                     bp_p2_valid,
    input logic [FTQ_IDX_W:0]       bp_p2_ptr,
    input logic                     bp_p2_taken,
    input logic [`DMI_HW_IDX_W-1:0] bp_p2_offset,
    input logic [`DMI_CFI_W-1:0]    bp_p2_cfi,
    input logic [`DMI_VA_W-1:0]     bp_p2_target,
    input logic                     bp_p3_valid,
    input logic [FTQ_IDX_W:0]       bp_p3_ptr,
    input logic                     bp_p3_taken,
    input logic [`DMI_HW_IDX_W-1:0] bp_p3_offset,
    input logic [`DMI_CFI_W-1:0]    bp_p3_cfi,
    input logic [`DMI_VA_W-1:0]     bp_p3_target,

    input logic                     ftq_rec_valid,
    input logic [`DMI_SRC_W-1:0]    ftq_rec_src,
    input logic [FTQ_IDX_W:0]       ftq_rec_ptr,
    input logic [`DMI_HW_IDX_W-1:0] ftq_rec_offset,
    input logic [`DMI_KIND_W-1:0]   ftq_rec_kind,
    input logic [`DMI_VA_W-1:0]     ftq_rec_target,
    input logic [`DMI_VA_W-1:0]     ftq_rec_start,

    input logic                       ftq_cm_valid,
    input logic                       bp_cm_ready,
    input logic [FTQ_IDX_W:0]         ftq_cm_ptr,
    input logic [`DMI_VA_W-1:0]       ftq_cm_start,
    input logic                       ftq_cm_taken,
    input logic [`DMI_HW_IDX_W-1:0]   ftq_cm_offset,
    input logic [`DMI_CFI_W-1:0]      ftq_cm_cfi,
    input logic [`DMI_VA_W-1:0]       ftq_cm_target,
    input logic                       ftq_cm_redirected,
    input logic [`DMI_KIND_W-1:0]     ftq_cm_kind,
    input logic                       ftq_cm_sweep,
    input logic [1:0]                 ftq_cm_br_valid,
    input logic [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset,
    input logic [2*`DMI_CFI_W-1:0]    ftq_cm_br_cfi,
    input logic [2*`DMI_VA_W-1:0]     ftq_cm_br_target,
    input logic                       ftq_cm_br_more,

    input logic bp_ras_drop
);

  localparam int PtrMod = 2 * FTQ_ENTRIES;

  // ENTRY RECORDS
  logic [`DMI_VA_W-1:0] entry_start    [FTQ_ENTRIES];
  exit_t                entry_exit     [FTQ_ENTRIES];
  logic                 entry_sweep    [FTQ_ENTRIES];

  int commit_ptr;
  int predict_ptr;
  int p2_ptr_expected;  // block written by P1 in the previous cycle, -1 for none
  logic [`DMI_VA_W-1:0] expected_start;
  logic started;
  int reset_cycles = 0;
  int cycle;

  // RETURN STACK
  // Node pointers carry a wrap bit above the node index, as in the note.
  typedef struct {
    int   top;
    logic top_live;
    int   write_ptr;
    int   position;
  } ras_state_t;

  ras_state_t           spec;
  ras_state_t           checkpoint[FTQ_ENTRIES];
  int                   meta_write_ptr[FTQ_ENTRIES];
  int                   bottom_ptr;
  logic [`DMI_VA_W-1:0] node_addr     [RAS_NODES];
  int                   node_link     [RAS_NODES];
  logic                 node_link_live[RAS_NODES];
  logic [`DMI_VA_W-1:0] committed_stack[RAS_COMMITTED];
  int                   committed_position;

  // MICRO BTB
  localparam int UbtbEntries = 64;
  logic                     ubtb_valid  [UbtbEntries];
  logic [15:0]              ubtb_tag    [UbtbEntries];
  logic [1:0]               ubtb_counter[UbtbEntries];
  logic [`DMI_HW_IDX_W-1:0] ubtb_offset [UbtbEntries];
  logic [`DMI_CFI_W-1:0]    ubtb_cfi    [UbtbEntries];
  logic [`DMI_VA_W-1:0]     ubtb_target [UbtbEntries];
  int                       ubtb_next;
  logic                     train_pending;
  logic [`DMI_VA_W-1:0]     train_start;
  exit_t                    train_exit;

  // MAIN BTB, BIMODAL AND TRAINING QUEUES
  typedef struct {
    btb_entry_t entry;  // hit way's entry, zero without a hit
    logic       hit;
    logic [1:0] way;
    logic [3:0] way_valid;
    logic [3:0] counters;
  } meta_t;

  typedef struct {
    logic [9:0] set;
    logic [1:0] way;
    btb_entry_t entry;
  } btb_update_t;

  typedef struct {
    logic [11:0] row;
    logic [7:0]  value;
  } bim_update_t;

  btb_entry_t  btb[BtbSets][BtbWays];
  logic [7:0]  bim[BimRows];
  logic [1:0]  victim;
  btb_update_t btb_queue[$];
  bim_update_t bim_queue[$];
  meta_t       meta[FTQ_ENTRIES];
  logic        read_valid;  // a lookup was launched in the previous cycle
  btb_entry_t  read_ways[BtbWays];
  logic [7:0]  read_row;

  // P3 REGISTERS
  logic                 p3_known;
  int                   p3_ptr_expected;
  exit_t                p3_exit_expected;

  // WORK OF THE NEXT CYCLE
  logic                     restore_pending;
  int                       restore_ptr;
  ras_op_e                  restore_op;
  logic [`DMI_VA_W-1:0]     restore_addr;
  logic                     commit_pending;
  int                       commit_entry;
  meta_t                    commit_meta;
  int                       commit_write_ptr;
  // The rows are read at the first offer, because the FTQ can reuse the entry while it waits.
  logic                     offer_waiting;
  meta_t                    offer_meta;
  int                       offer_write_ptr;
  ras_op_e                  commit_op;
  logic [`DMI_VA_W-1:0]     commit_addr;
  logic                     commit_trains;
  logic [`DMI_VA_W-1:0]     commit_start;
  exit_t                    commit_exit;
  logic [1:0]               commit_br_valid;
  logic [`DMI_HW_IDX_W-1:0] commit_br_offset[2];
  logic [`DMI_CFI_W-1:0]    commit_br_cfi[2];
  logic [`DMI_VA_W-1:0]     commit_br_target[2];
  logic                     commit_br_more;

  // RESULTS
  int blocks_compared;
  int taken_compared;  // P1 blocks predicted taken by the micro BTB model
  int overrides_compared;
  int p2_exits_compared;
  int btb_hits;
  int btb_writes;
  int bim_writes;
  int target_copies;  // indirect targets kept from the old entry
  int bim_flips;  // bimodal writes that change a predicted direction
  int bank_conflicts;  // queue heads held by the lookup's bank
  int queue_full_cycles;  // cycles with bp_cm_ready low outside reset
  int commit_stalls;
  int returns_compared;
  int drops_seen;
  int commits_seen;
  int mismatches;

  // +tlm_bpu_trace=N prints the ports of the 40 cycles from cycle N
  int trace_from = -1;
  int trace_len = 40;
  initial void'($value$plusargs("tlm_bpu_trace_len=%d", trace_len));
  initial void'($value$plusargs("tlm_bpu_trace=%d", trace_from));

  function automatic void trace_ports();
    $display("tlm_bpu %0d: p1 %0d %h %s alloc %0d/%0d | p2 %0d %0d %s | p3 %0d %0d | rec %0d src %0d ptr %0d off %0d kind %0d tgt %h start %h | cm %0d/%0d ptr %0d start %h taken %0d off %0d cfi %0d | drop %0d",
             cycle, bp_p1_valid, bp_p1_start,
             exit_str('{bp_p1_taken, bp_p1_offset, bp_p1_cfi, bp_p1_target}), ftq_alloc_ready,
             ftq_alloc_ptr, bp_p2_valid, bp_p2_ptr,
             exit_str('{bp_p2_taken, bp_p2_offset, bp_p2_cfi, bp_p2_target}), bp_p3_valid, bp_p3_ptr,
             ftq_rec_valid, ftq_rec_src, ftq_rec_ptr, ftq_rec_offset, ftq_rec_kind, ftq_rec_target,
             ftq_rec_start, ftq_cm_valid, bp_cm_ready, ftq_cm_ptr, ftq_cm_start, ftq_cm_taken,
             ftq_cm_offset, ftq_cm_cfi, bp_ras_drop);
  endfunction

  function automatic int slot(input int ptr);
    return ptr % FTQ_ENTRIES;
  endfunction

  function automatic bit is_live(input int ptr);
    return ptr != predict_ptr && !ptr_younger(ptr, ptr_add(predict_ptr, -1, FTQ_ENTRIES), FTQ_ENTRIES)
        && !ptr_younger(commit_ptr, ptr, FTQ_ENTRIES);
  endfunction

  function automatic void report(input string what, input string expected, input string seen);
    mismatches++;
    bpu_mismatches++;
    $error("tlm_bpu mismatch at cycle %0d: %s: expected %s, seen %s", cycle, what, expected, seen);
  endfunction

  function automatic int live_nodes();
    return (spec.write_ptr - bottom_ptr + 2 * RAS_NODES) % (2 * RAS_NODES);
  endfunction

  function automatic bit node_in_range(input int ptr);
    return (ptr - bottom_ptr + 2 * RAS_NODES) % (2 * RAS_NODES) < live_nodes();
  endfunction

  function automatic logic [`DMI_VA_W-1:0] return_prediction();
    return spec.top_live ? node_addr[spec.top % RAS_NODES] : committed_stack[spec.position];
  endfunction

  // Applies one push or pop to the speculative stack and returns whether a push was dropped.
  function automatic bit ras_apply(input ras_op_e op, input logic [`DMI_VA_W-1:0] addr);
    bit dropped;
    int node;
    dropped = 1'b0;
    if (op == RAS_POP || op == RAS_POP_PUSH) begin
      if (spec.top_live) begin
        node          = spec.top % RAS_NODES;
        spec.top      = node_link[node];
        spec.top_live = node_link_live[node] && node_in_range(node_link[node]);
      end
      spec.position = (spec.position + RAS_COMMITTED - 1) % RAS_COMMITTED;
    end
    if (op == RAS_PUSH || op == RAS_POP_PUSH) begin
      if (live_nodes() >= RAS_NODES) begin
        dropped       = 1'b1;
        spec.top_live = 1'b0;
      end else begin
        node                 = spec.write_ptr % RAS_NODES;
        node_addr[node]      = addr;
        node_link[node]      = spec.top;
        node_link_live[node] = spec.top_live;
        spec.top             = spec.write_ptr;
        spec.top_live        = 1'b1;
        spec.write_ptr       = (spec.write_ptr + 1) % (2 * RAS_NODES);
      end
      spec.position = (spec.position + 1) % RAS_COMMITTED;
    end
    return dropped;
  endfunction

  function automatic logic [15:0] ubtb_hash(input logic [`DMI_VA_W-1:0] start);
    return start[16:1] ^ start[32:17];
  endfunction

  function automatic int ubtb_find(input logic [`DMI_VA_W-1:0] start);
    for (int i = 0; i < UbtbEntries; i++)
      if (ubtb_valid[i] && ubtb_tag[i] == ubtb_hash(start)) return i;
    return -1;
  endfunction

  function automatic exit_t ubtb_predict(input logic [`DMI_VA_W-1:0] start);
    int    hit;
    exit_t exit;
    hit = ubtb_find(start);
    if (hit >= 0 && ubtb_counter[hit] >= 2) begin
      exit = '{1'b1, ubtb_offset[hit], ubtb_cfi[hit], ubtb_target[hit]};
    end else begin
      exit = '{1'b0, 4'd15, `DMI_CFI_NONE, 64'd0};
      exit.target = after_offset(start, 4'd15);
    end
    return exit;
  endfunction

  function automatic void ubtb_train(input logic [`DMI_VA_W-1:0] start, input exit_t exit);
    int hit;
    hit = ubtb_find(start);
    if (exit.taken) begin
      if (hit >= 0 && ubtb_offset[hit] == exit.offset && ubtb_cfi[hit] == exit.cfi
          && ubtb_target[hit][`DMI_VA_W-1:1] == exit.target[`DMI_VA_W-1:1]) begin
        if (ubtb_counter[hit] != 2'd3) ubtb_counter[hit]++;
      end else begin
        if (hit < 0) begin
          hit       = ubtb_next;
          ubtb_next = (ubtb_next + 1) % UbtbEntries;
        end
        ubtb_valid[hit]   = 1'b1;
        ubtb_tag[hit]     = ubtb_hash(start);
        ubtb_counter[hit] = 2'd2;
        ubtb_offset[hit]  = exit.offset;
        ubtb_cfi[hit]     = exit.cfi;
        ubtb_target[hit]  = {exit.target[`DMI_VA_W-1:1], 1'b0};
      end
    end else if (hit >= 0 && ubtb_counter[hit] != 2'd0) begin
      ubtb_counter[hit]--;
    end
  endfunction

  function automatic ras_op_e exit_op(input exit_t exit);
    return exit.taken ? cfi_ras_op(exit.cfi) : RAS_NONE;
  endfunction

  // P2 EXIT
  function automatic bit slot_taken(input btb_slot_t slot, input logic [1:0] counter);
    if (!slot.valid) return 1'b0;
    if (slot.code == 2'd3 && !is_return(slot.cfi)) return 1'b0;
    if (slot.cfi == `DMI_CFI_BRANCH) return counter[1];
    return slot.cfi != `DMI_CFI_NONE;
  endfunction

  function automatic exit_t p2_predict(input logic [`DMI_VA_W-1:0] start, input exit_t p1_exit,
                                       input bit sweep, output meta_t row);
    exit_t     exit;
    btb_slot_t slot;
    int        way;
    way = -1;
    for (int w = BtbWays - 1; w >= 0; w--)
      if (read_ways[w].valid && read_ways[w].tag == btb_tag(start)) way = w;
    row.hit       = !sweep && way >= 0;
    row.way       = row.hit ? 2'(way) : 2'd0;
    row.entry     = row.hit ? read_ways[way] : '0;
    row.counters  = read_row[3:0];
    for (int w = 0; w < BtbWays; w++) row.way_valid[w] = read_ways[w].valid;

    if (!row.hit) begin
      exit = p1_exit;
      if (p1_exit.taken && is_return(p1_exit.cfi)) exit.target = return_prediction();
      return exit;
    end
    for (int k = 0; k < 2; k++) begin
      slot = entry_slot(row.entry, k);
      if (slot_taken(slot, row.counters[2*k+:2])) begin
        exit = '{1'b1, slot.offset, slot.cfi,
                 is_return(slot.cfi) ? return_prediction() : slot_target(start, slot)};
        return exit;
      end
    end
    if (row.entry.cut && row.entry.slot1.valid) begin
      exit = '{1'b0, row.entry.slot1.offset, row.entry.slot1.cfi, 64'd0};
    end else begin
      exit = '{1'b0, 4'd15, `DMI_CFI_NONE, 64'd0};
    end
    exit.target = after_offset(start, exit.offset);
    return exit;
  endfunction

  function automatic bit exits_differ(input exit_t a, input exit_t b);
    return a.taken != b.taken || a.offset != b.offset || a.cfi != b.cfi
        || (a.taken && a.target[`DMI_VA_W-1:1] != b.target[`DMI_VA_W-1:1]);
  endfunction

  // P2 of one live block: checkpoint, metadata, push or pop
  function automatic bit ras_p2(input int ptr, input exit_t exit);
    checkpoint[slot(ptr)]     = spec;
    meta_write_ptr[slot(ptr)] = spec.write_ptr;
    if (exit.taken && is_return(exit.cfi)) returns_compared++;
    return ras_apply(exit_op(exit), after_offset(entry_start[slot(ptr)], exit.offset));
  endfunction

  // TABLE UPDATES OF A COMMIT
  function automatic btb_slot_t record_slot(input int k, input meta_t old);
    btb_slot_t            slot;
    btb_slot_t            old_slot;
    logic [`DMI_VA_W-1:0] target;
    bit                   has_target;
    bit                   is_exit;
    slot        = '0;
    slot.valid  = 1'b1;
    slot.offset = commit_br_offset[k];
    slot.cfi    = commit_br_cfi[k];
    is_exit     = commit_exit.taken && commit_exit.offset == commit_br_offset[k];
    case (commit_br_cfi[k])
      `DMI_CFI_IJUMP, `DMI_CFI_ICALL: begin
        has_target = is_exit;
        target     = commit_exit.target;
      end
      `DMI_CFI_RET, `DMI_CFI_RETCALL: begin
        has_target = 1'b0;
        target     = '0;
      end
      default: begin
        has_target = 1'b1;
        target     = commit_br_target[k];
      end
    endcase

    slot.code = 2'd3;
    if (has_target) begin
      for (int code = 2; code >= 0; code--)
        if (target[63:21] == upper_candidate(commit_start, 2'(code))) slot.code = 2'(code);
      if (slot.code != 2'd3) slot.low = target[20:1];
    end

    old_slot = entry_slot(old.entry, k);
    if ((slot.cfi == `DMI_CFI_IJUMP || slot.cfi == `DMI_CFI_ICALL) && !is_exit && old.hit
        && old_slot.valid && old_slot.offset == slot.offset && old_slot.cfi == slot.cfi) begin
      slot.code = old_slot.code;
      slot.low  = old_slot.low;
      target_copies++;
    end
    return slot;
  endfunction

  function automatic bit form_btb_update(input meta_t old, output btb_update_t update);
    btb_entry_t entry;
    int         way;
    entry = '0;
    if (commit_br_valid != 2'b00) begin
      entry.valid = 1'b1;
      entry.tag   = btb_tag(commit_start);
      entry.cut   = commit_br_more;
      if (commit_br_valid[0]) entry.slot0 = record_slot(0, old);
      if (commit_br_valid[1]) entry.slot1 = record_slot(1, old);
    end
    if (!(old.hit || entry.valid) || (old.hit && entry == old.entry)) return 1'b0;

    way = -1;
    if (old.hit) way = int'(old.way);
    for (int w = BtbWays - 1; w >= 0 && !old.hit; w--) if (!old.way_valid[w]) way = w;
    if (way < 0) begin
      way    = int'(victim);
      victim = victim + 2'd1;
    end
    update = '{btb_set(commit_start), 2'(way), entry};
    return 1'b1;
  endfunction

  function automatic bit form_bim_update(input meta_t old, output bim_update_t update);
    logic [3:0] counters;
    bit         branch;
    counters = old.counters;
    branch   = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (commit_br_valid[k] && commit_br_cfi[k] == `DMI_CFI_BRANCH) begin
        branch = 1'b1;
        counters[2*k+:2] = counter_step(counters[2*k+:2],
                                        commit_exit.taken && commit_exit.offset == commit_br_offset[k]);
      end
    end
    if (!branch || counters == old.counters) return 1'b0;
    if (counters[3] != old.counters[3] || counters[1] != old.counters[1]) bim_flips++;
    update = '{bim_row(commit_start), {4'd0, counters}};
    return 1'b1;
  endfunction

  // CYCLE
  always @(posedge clk) begin
    exit_t                p1_exit;
    exit_t                p1_model;
    exit_t                p2_exit;
    exit_t                p2_model;
    exit_t                p3_exit;
    meta_t                p2_meta;
    btb_update_t          btb_formed;
    bim_update_t          bim_formed;
    bit                   btb_formed_valid;
    bit                   bim_formed_valid;
    bit                   override;
    bit                   p2_override;
    bit                   expect_drop;
    bit                   launch;
    bit                   ready_expected;
    logic [`DMI_VA_W-1:0] pc_now;
    int                   btb_count_start;
    bit                   forming;
    int                   bim_count_start;
    int                   ptr;

    p1_exit = '{bp_p1_taken, bp_p1_offset, bp_p1_cfi, bp_p1_target};
    p2_exit = '{bp_p2_taken, bp_p2_offset, bp_p2_cfi, bp_p2_target};
    p3_exit = '{bp_p3_taken, bp_p3_offset, bp_p3_cfi, bp_p3_target};

    if (rst) begin
      started            = 1'b0;
      cycle              = 0;
      commit_ptr         = 0;
      predict_ptr        = 0;
      p2_ptr_expected    = -1;
      spec               = '{0, 1'b0, 0, 0};
      bottom_ptr         = 0;
      committed_position = 0;
      restore_pending    = 1'b0;
      commit_pending     = 1'b0;
      offer_waiting      = 1'b0;
      train_pending      = 1'b0;
      ubtb_next          = 0;
      victim             = 2'd0;
      read_valid         = 1'b0;
      p3_known           = 1'b0;
      btb_queue.delete();
      bim_queue.delete();
      for (int i = 0; i < UbtbEntries; i++) ubtb_valid[i] = 1'b0;
      for (int i = 0; i < RAS_COMMITTED; i++) committed_stack[i] = '0;
      // The sweep leaves every macro row zero before the first lookup.
      for (int i = 0; i < BtbSets; i++) for (int w = 0; w < BtbWays; w++) btb[i][w] = '0;
      for (int i = 0; i < BimRows; i++) bim[i] = '0;
      // Outputs come from stage registers, which clear at the end of the first reset cycle
      if (reset_cycles > 0 && (bp_p1_valid || bp_p2_valid || bp_p3_valid || bp_ras_drop || bp_cm_ready))
        report("outputs during reset", "every valid and ready low",
               $sformatf("p1 %0d p2 %0d p3 %0d drop %0d cm_ready %0d", bp_p1_valid, bp_p2_valid,
                         bp_p3_valid, bp_ras_drop, bp_cm_ready));
      reset_cycles++;
    end else begin
      reset_cycles = 0;
      if (!started) begin
        started        = 1'b1;
        expected_start = csr_boot_addr;
        predict_ptr    = int'(ftq_alloc_ptr);
        commit_ptr     = int'(ftq_alloc_ptr);
      end
      pc_now      = expected_start;
      expect_drop = 1'b0;
      if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + trace_len) trace_ports();

      // RESTORE AFTER A RECOVERY
      if (restore_pending) begin
        spec = checkpoint[slot(restore_ptr)];
        spec.top_live = spec.top_live && node_in_range(spec.top);
        expect_drop = ras_apply(restore_op, restore_addr);
        restore_pending = 1'b0;
      end

      // P2 OF THE BLOCK WRITTEN IN THE PREVIOUS CYCLE
      override    = 1'b0;
      p2_override = 1'b0;
      if (p2_ptr_expected >= 0) begin
        ptr = p2_ptr_expected;
        if (!read_valid && !entry_sweep[slot(ptr)])
          report($sformatf("lookup of entry %0d", ptr), "launched with the P1 write", "no launch");
        p2_model    = p2_predict(entry_start[slot(ptr)], entry_exit[slot(ptr)], entry_sweep[slot(ptr)],
                                 p2_meta);
        p2_override = !entry_sweep[slot(ptr)] && exits_differ(p2_model, entry_exit[slot(ptr)]);
        if (p2_meta.hit) btb_hits++;
        if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + trace_len)
          $display("tlm_bpu %0d: model P2 entry %0d hit %0d way %0d valid %b entry %h counters %b queue %0d",
                   cycle, ptr, p2_meta.hit, p2_meta.way, p2_meta.way_valid, p2_meta.entry,
                   p2_meta.counters, btb_queue.size());
        if (bp_p2_valid !== p2_override)
          report($sformatf("P2 override of entry %0d start %h", ptr, entry_start[slot(ptr)]),
                 $sformatf("%0d (P1 %s, P2 %s)", p2_override, exit_str(entry_exit[slot(ptr)]),
                           exit_str(p2_model)), $sformatf("%0d", bp_p2_valid));
        if (bp_p2_valid && (int'(bp_p2_ptr) != ptr || p2_exit !== p2_model))
          report($sformatf("P2 exit of entry %0d start %h", ptr, entry_start[slot(ptr)]),
                 $sformatf("entry %0d %s", ptr, exit_str(p2_model)),
                 $sformatf("entry %0d %s", bp_p2_ptr, exit_str(p2_exit)));
        if (bp_p2_valid) overrides_compared++;

        if (!ftq_rec_valid) begin
          meta[slot(ptr)]       = p2_meta;
          entry_exit[slot(ptr)] = p2_model;
          expect_drop           = ras_p2(ptr, p2_model) || expect_drop;
          if (p2_override) begin
            predict_ptr    = ptr_add(ptr, 1, FTQ_ENTRIES);
            expected_start = next_start(entry_start[slot(ptr)], p2_model);
            override       = 1'b1;
          end
        end
      end else if (bp_p2_valid) begin
        report("P2 override", "no block in P2", $sformatf("entry %0d", bp_p2_ptr));
      end

      if (bp_p1_valid === p2_override)
        report("P1 valid", $sformatf("%0d", !p2_override), $sformatf("%0d", bp_p1_valid));

      // P3 REGISTERS
      if (p3_known) begin
        p2_exits_compared++;
        if (int'(bp_p3_ptr) != p3_ptr_expected || p3_exit !== p3_exit_expected)
          report("P3 block", $sformatf("entry %0d %s", p3_ptr_expected, exit_str(p3_exit_expected)),
                 $sformatf("entry %0d %s", bp_p3_ptr, exit_str(p3_exit)));
      end
      p3_known = p2_ptr_expected >= 0;
      if (p3_known) begin
        p3_ptr_expected  = p2_ptr_expected;
        p3_exit_expected = p2_model;
      end
      p2_ptr_expected = -1;

      if (bp_p3_valid)
        report("P3 override", "none before ITTAGE", $sformatf("entry %0d", bp_p3_ptr));

      if (bp_ras_drop) drops_seen++;
      if (bp_ras_drop !== expect_drop)
        report($sformatf("return stack drop with %0d live nodes", live_nodes()),
               $sformatf("%0d", expect_drop), $sformatf("%0d", bp_ras_drop));

      // COMMIT TRAINING FORMED FROM THE PREVIOUS CYCLE
      btb_formed_valid = 1'b0;
      bim_formed_valid = 1'b0;
      forming = commit_pending;
      if (commit_pending) begin
        bottom_ptr = commit_write_ptr;
        if (commit_op == RAS_POP || commit_op == RAS_POP_PUSH)
          committed_position = (committed_position + RAS_COMMITTED - 1) % RAS_COMMITTED;
        if (commit_op == RAS_PUSH || commit_op == RAS_POP_PUSH) begin
          committed_position = (committed_position + 1) % RAS_COMMITTED;
          committed_stack[committed_position] = commit_addr;
        end
        spec.top_live = spec.top_live && node_in_range(spec.top);
        if (commit_trains) begin
          btb_formed_valid = form_btb_update(commit_meta, btb_formed);
          bim_formed_valid = form_bim_update(commit_meta, bim_formed);
        end
        commit_pending = 1'b0;
      end

      // LOOKUP LAUNCH
      // Reads see the tables before this cycle's queue writes, which never touch the bank read.
      launch = cycle >= SWEEP_CYCLES && ftq_alloc_ready;
      read_valid = launch;
      if (launch) begin
        for (int w = 0; w < BtbWays; w++) read_ways[w] = btb[btb_set(pc_now)][w];
        read_row = bim[bim_row(pc_now)];
      end

      // QUEUE HEADS
      btb_count_start = btb_queue.size();
      bim_count_start = bim_queue.size();
      if (btb_queue.size() > 0) begin
        if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + trace_len)
          $display("tlm_bpu %0d: BTB head set %h way %0d entry %h, launch %0d set %h", cycle,
                   btb_queue[0].set, btb_queue[0].way, btb_queue[0].entry, launch, btb_set(pc_now));
        if (launch && btb_queue[0].set[1:0] == btb_set(pc_now)[1:0]) begin
          bank_conflicts++;
        end else begin
          if (cycle >= BtbSweepRows) btb[btb_queue[0].set][btb_queue[0].way] = btb_queue[0].entry;
          btb_writes++;
          void'(btb_queue.pop_front());
        end
      end
      if (bim_queue.size() > 0) begin
        if (launch && bim_queue[0].row[2:0] == bim_row(pc_now)[2:0]) begin
          bank_conflicts++;
        end else begin
          if (cycle >= SWEEP_CYCLES) bim[bim_queue[0].row] = bim_queue[0].value;
          bim_writes++;
          void'(bim_queue.pop_front());
        end
      end

      // COMMIT READY
      // Every commit in its formation cycle counts, also one that trains nothing or queues nothing.
      ready_expected = btb_count_start + int'(forming) < TrainQueueDepth
                    && bim_count_start + int'(forming) < TrainQueueDepth;
      if (!ready_expected) queue_full_cycles++;
      if (bp_cm_ready !== ready_expected)
        report("commit ready", $sformatf("%0d (BTB queue %0d, bimodal queue %0d, commit forming %0d)",
                                         ready_expected, btb_count_start, bim_count_start, forming),
               $sformatf("%0d", bp_cm_ready));
      if (btb_formed_valid) btb_queue.push_back(btb_formed);
      if (bim_formed_valid) bim_queue.push_back(bim_formed);

      // COMMIT
      if (ftq_cm_valid && !offer_waiting) begin
        if (!is_live(int'(ftq_cm_ptr)))
          report("commit offer", $sformatf("a live entry (commit pointer %0d)", commit_ptr),
                 $sformatf("entry %0d", ftq_cm_ptr));
        offer_meta      = meta[slot(int'(ftq_cm_ptr))];
        offer_write_ptr = meta_write_ptr[slot(int'(ftq_cm_ptr))];
      end
      offer_waiting = ftq_cm_valid && !ready_expected;
      if (ftq_cm_valid && !ready_expected) commit_stalls++;
      if (ftq_cm_valid && ready_expected) begin
        commits_seen++;
        if (int'(ftq_cm_ptr) != commit_ptr)
          report("commit order", $sformatf("entry %0d", commit_ptr), $sformatf("entry %0d", ftq_cm_ptr));
        commit_pending = 1'b1;
        commit_entry   = commit_ptr;
        commit_meta      = offer_meta;
        commit_write_ptr = offer_write_ptr;
        commit_op      = (ftq_cm_redirected && ftq_cm_kind == `DMI_KIND_EXCEPT) ? RAS_NONE
                       : exit_op('{ftq_cm_taken, ftq_cm_offset, ftq_cm_cfi, ftq_cm_target});
        commit_addr    = after_offset(ftq_cm_start, ftq_cm_offset);
        commit_trains  = !ftq_cm_sweep && !(ftq_cm_redirected && ftq_cm_kind == `DMI_KIND_EXCEPT);
        commit_start   = ftq_cm_start;
        commit_exit    = '{ftq_cm_taken, ftq_cm_offset, ftq_cm_cfi, ftq_cm_target};
        commit_br_valid = ftq_cm_br_valid;
        commit_br_more  = ftq_cm_br_more;
        for (int k = 0; k < 2; k++) begin
          commit_br_offset[k] = ftq_cm_br_offset[k*`DMI_HW_IDX_W+:`DMI_HW_IDX_W];
          commit_br_cfi[k]    = ftq_cm_br_cfi[k*`DMI_CFI_W+:`DMI_CFI_W];
          commit_br_target[k] = ftq_cm_br_target[k*`DMI_VA_W+:`DMI_VA_W];
        end
        commit_ptr     = ptr_add(commit_ptr, 1, FTQ_ENTRIES);
      end

      // RECOVERY
      if (ftq_rec_valid) begin
        ptr = int'(ftq_rec_ptr);
        if (!is_live(ptr))
          report("recovery entry", "a live entry", $sformatf("entry %0d", ptr));
        restore_pending = 1'b1;
        restore_ptr     = ptr;
        restore_op      = kind_ras_op(ftq_rec_kind);
        restore_addr    = after_offset(ftq_rec_start, ftq_rec_offset);
        entry_start[slot(ptr)] = ftq_rec_start;
        predict_ptr     = ptr_add(ptr, 1, FTQ_ENTRIES);
        expected_start  = ftq_rec_target;
        override        = 1'b1;
      end

      // P1
      if (cycle < SWEEP_CYCLES) p1_model = '{1'b0, 4'd15, `DMI_CFI_NONE, after_offset(pc_now, 4'd15)};
      else p1_model = ubtb_predict(pc_now);
      if (bp_p1_valid) begin
        if (bp_p1_start !== pc_now)
          report("P1 start", $sformatf("%h", pc_now), $sformatf("%h", bp_p1_start));
        if (bp_p1_sweep !== (cycle < SWEEP_CYCLES))
          report($sformatf("sweep flag at %h", pc_now), $sformatf("%0d", cycle < SWEEP_CYCLES),
                 $sformatf("%0d", bp_p1_sweep));
        if (p1_exit !== p1_model)
          report($sformatf("P1 exit at %h", pc_now), exit_str(p1_model), exit_str(p1_exit));
      end
      if (!override && bp_p1_valid && ftq_alloc_ready) begin
        ptr = predict_ptr;
        blocks_compared++;
        bpu_blocks_compared++;
        if (int'(ftq_alloc_ptr) != ptr)
          report("allocation pointer", $sformatf("%0d", ptr), $sformatf("%0d", ftq_alloc_ptr));
        if (p1_model.taken) taken_compared++;
        entry_start[slot(ptr)] = pc_now;
        entry_exit[slot(ptr)]  = p1_model;
        entry_sweep[slot(ptr)] = cycle < SWEEP_CYCLES;
        predict_ptr     = ptr_add(ptr, 1, FTQ_ENTRIES);
        expected_start  = next_start(pc_now, p1_model);
        p2_ptr_expected = ptr;
      end

      // MICRO BTB WRITE FORMED IN THIS CYCLE
      if (train_pending) begin
        ubtb_train(train_start, train_exit);
        train_pending = 1'b0;
      end
      if (commit_pending && commit_trains) begin
        train_pending = 1'b1;
        train_start   = commit_start;
        train_exit    = commit_exit;
      end
      cycle++;
    end
  end

  // SUMMARY
  final begin
    $display("tlm_bpu: %0d blocks compared (%0d taken in P1), %0d P2 exits compared (%0d BTB hits, %0d overrides, %0d returns), %0d commits, %0d drops, %0d mismatches",
             blocks_compared, taken_compared, p2_exits_compared, btb_hits, overrides_compared,
             returns_compared, commits_seen, drops_seen, mismatches);
    $display("tlm_bpu: %0d BTB and %0d bimodal writes, %0d kept indirect targets, %0d direction changes, %0d bank conflicts, %0d cycles with a full queue, %0d commit stalls",
             btb_writes, bim_writes, target_copies, bim_flips, bank_conflicts, queue_full_cycles, commit_stalls);
    if (blocks_compared == 0) $display("FAIL tlm_bpu: no block was compared");
  end

endmodule

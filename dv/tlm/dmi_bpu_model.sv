// Reference model of the prediction unit, compared with its ports.
`include "dmi_defs.vh"

module dmi_bpu_model
  import dmi_tlm_pkg::*;
#(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter SWEEP_CYCLES = 512,
    parameter RAS_NODES = 32,
    parameter RAS_COMMITTED = 32,
    parameter ITTAGE = 1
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

    input logic bp_ras_drop,

    // Observation signals of the unit scope
    input logic         tage_p2_valid,
    input logic [  5:0] tage_p2_provider,
    input logic [  1:0] tage_p2_direction,
    input logic [  5:0] tage_wr_fire,
    input logic [ 59:0] tage_wr_index,
    input logic [ 11:0] tage_wr_slots,
    input logic [215:0] tage_wr_entries,
    input logic [  9:0] hist_p1_pointer,
    input logic [197:0] hist_tage_folds,
    input logic [129:0] hist_ittage_folds,
    input logic [  4:0] itt_wr_fire,
    input logic [ 44:0] itt_wr_index,
    input logic [319:0] itt_wr_entry
);

  localparam int PtrMod = 2 * FTQ_ENTRIES;

  // ENTRY RECORDS
  logic [`DMI_VA_W-1:0] entry_start    [FTQ_ENTRIES];
  exit_t                entry_exit     [FTQ_ENTRIES];
  logic                 entry_sweep    [FTQ_ENTRIES];
  int                   entry_count    [FTQ_ENTRIES];  // history bits of the exit
  int                   entry_history  [FTQ_ENTRIES];  // history pointer that P1 saw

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

  // GLOBAL HISTORY
  // Folds are formed from the buffer by their definition, not stepped.
  localparam int HistBits = 1024;
  localparam int TageTables = 6;
  localparam int IttageTables = 5;
  localparam int HistLength[TageTables] = '{8, 19, 46, 111, 266, 640};

  bit g[HistBits];
  int history_ptr;

  typedef struct {
    logic [9:0]  index[TageTables];
    logic [11:0] tag[TageTables];
    logic [8:0]  itt_index[IttageTables];
    logic [8:0]  itt_tag[IttageTables];
  } hashes_t;

  typedef struct {
    int   ptr;
    logic cond[2];
    logic [3:0] offset[2];
  } history_ckpt_t;

  history_ckpt_t history_ckpt[FTQ_ENTRIES];

  // TAGGED TABLES
  localparam int TageEntries = 2048;
  localparam int TageSweepRows = 256;
  localparam int IttageEntries = 512;

  typedef struct packed {
    logic [1:0]  useful;
    logic [2:0]  counter;
    logic [11:0] tag;
    logic        valid;
  } tage_entry_t;

  typedef struct packed {
    logic [1:0]  epoch;
    logic [48:0] target;  // target bits 49:1
    logic        useful;
    logic [1:0]  counter;
    logic [8:0]  tag;
    logic        valid;
  } itt_entry_t;

  typedef struct {
    logic [9:0]  index;
    logic [1:0]  slots;
    tage_entry_t entry[2];
  } tage_update_t;

  typedef struct {
    logic [8:0] index;
    itt_entry_t entry;
  } itt_update_t;

  tage_entry_t  tage[TageTables][TageEntries];
  itt_entry_t   ittage[IttageTables][IttageEntries];
  tage_update_t tage_queue[TageTables][$];
  tage_update_t tage_last[TageTables];  // last update written from each queue
  bit           tage_last_valid[TageTables];
  itt_update_t  itt_queue[IttageTables][$];
  logic [3:0]   use_alt;
  logic [1:0]   epoch;
  logic [5:0]   alloc_failures;
  hashes_t      read_hashes;
  tage_entry_t  read_tage[TageTables][2];
  itt_entry_t   read_itt[IttageTables];
  logic [7:0]   btb_write_count;
  logic [7:0]   read_write_count;

  typedef struct {
    logic [9:0] set;
    logic [1:0] way;
    logic [19:0] tag;
    logic       valid;
  } btb_log_t;

  btb_log_t btb_log[$];

  // MICRO BTB
  localparam int UbtbEntries = 64;
  logic                     ubtb_valid  [UbtbEntries];
  logic [15:0]              ubtb_tag    [UbtbEntries];
  logic [1:0]               ubtb_counter[UbtbEntries];
  logic [`DMI_HW_IDX_W-1:0] ubtb_offset [UbtbEntries];
  logic [`DMI_CFI_W-1:0]    ubtb_cfi    [UbtbEntries];
  logic [`DMI_VA_W-1:0]     ubtb_target [UbtbEntries];  // next start
  logic                     ubtb_taken  [UbtbEntries];
  int                       ubtb_count  [UbtbEntries];
  int                       ubtb_next;
  logic                     train_pending;
  logic [`DMI_VA_W-1:0]     train_start;
  exit_t                    train_exit;
  int                       train_count;
  bit                       train_kept;

  // MAIN BTB, BIMODAL AND TRAINING QUEUES
  typedef struct {
    int   provider;
    logic alt_pred;
    logic direction;
  } tage_slot_t;

  typedef struct {
    btb_entry_t  entry;  // hit way's entry, zero without a hit
    logic        hit;
    logic [1:0]  way;
    logic [3:0]  way_valid;
    logic [3:0]  counters;
    logic [7:0]  write_count;
    hashes_t     hashes;
    tage_entry_t tage_entry[TageTables][2];
    tage_slot_t  tage_slot[2];
    itt_entry_t  itt_entry[IttageTables];
    int          itt_provider;
    logic        itt_alt_differs;
    logic        itt_p3_taken;   // P3 took the ITTAGE target for a taken indirect exit
    logic [63:0] itt_p3_target;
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
  logic                 p3_live;
  logic                 p3_fresh;  // the P3 registers loaded in the previous cycle
  int                   p3_ptr_expected;
  exit_t                p3_exit_expected;
  logic                 p3_itt_predicts;
  logic [`DMI_VA_W-1:0] p3_itt_target;
  int                   p3_count;

  // WORK OF THE NEXT CYCLE
  logic                     restore_pending;
  int                       restore_ptr;
  logic [`DMI_HW_IDX_W-1:0] restore_offset;
  logic [`DMI_KIND_W-1:0]   restore_kind;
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
  logic                     commit_redirected;
  logic [`DMI_KIND_W-1:0]   commit_kind;
  int                       commit_count;

  // RESULTS
  int blocks_compared;
  int taken_compared;  // P1 blocks predicted taken by the micro BTB model
  int overrides_compared;
  int p2_exits_compared;
  int btb_hits;
  int btb_writes;
  int bim_writes;
  int target_copies;  // indirect targets kept from the old entry
  int tage_providers;  // P2 slots with a tagged provider
  int tage_writes;
  int tage_repeats;  // updates dropped as equal to the one before
  int tage_allocations;
  int tage_useful_resets;
  int tage_conflicts;
  int itt_predictions;
  int p3_overrides;
  int itt_writes;
  int itt_far_commits;  // committed indirect exits out of the main BTB's reach
  int itt_far_correct;  // of which ITTAGE predicted the target at P3
  int itt_allocations;
  int epoch_changes;
  int alloc_failure_peak;  // highest ITTAGE failure count reached
  int tage_table_allocations[TageTables];
  int itt_table_providers[IttageTables];  // ITTAGE predictions by provider table
  int itt_table_allocations[IttageTables];
  int itt_provider_writes[IttageTables];
  bit summary_done;
  int history_restores;
  int stale_btb_skips;  // missed blocks whose snapshot is older than the write log
  int first_cycle_blocks;  // blocks written in the first cycle after a reset
  int sweep_redirects;
  int btb_bank_held[BtbBanks];
  int bim_bank_held[BimBanks];
  int tage_bank_held[TageTables][4];
  int itt_bank_held[IttageTables][2];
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

  function automatic string banks_not_held();
    string missing;
    missing = "";
    for (int b = 0; b < BtbBanks; b++) if (btb_bank_held[b] == 0) missing = {missing, $sformatf(" BTB bank %0d", b)};
    for (int b = 0; b < BimBanks; b++) if (bim_bank_held[b] == 0) missing = {missing, $sformatf(" bimodal bank %0d", b)};
    for (int t = 0; t < TageTables; t++)
      for (int b = 0; b < 4; b++)
        if (tage_bank_held[t][b] == 0) missing = {missing, $sformatf(" TAGE table %0d bank pair %0d", t + 1, b)};
    for (int k = 0; k < IttageTables; k++)
      for (int b = 0; b < 2; b++)
        if (ITTAGE && itt_bank_held[k][b] == 0) missing = {missing, $sformatf(" ITTAGE table %0d bank %0d", k + 1, b)};
    return missing;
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

  function automatic exit_t ubtb_predict(input logic [`DMI_VA_W-1:0] start, output int count);
    int    hit;
    exit_t exit;
    hit = ubtb_find(start);
    if (hit >= 0 && ubtb_counter[hit][1]) begin
      exit  = '{ubtb_taken[hit], ubtb_offset[hit], ubtb_cfi[hit], {ubtb_target[hit][`DMI_VA_W-1:1], 1'b0}};
      count = ubtb_count[hit];
    end else begin
      exit  = '{1'b0, 4'd15, `DMI_CFI_NONE, 64'd0};
      exit.target = after_offset(start, 4'd15);
      count = 0;
    end
    return exit;
  endfunction

  // The exit carries its next start in the target field.
  function automatic void ubtb_train(input logic [`DMI_VA_W-1:0] start, input exit_t exit,
                                     input int count, input bit kept);
    int hit;
    hit  = ubtb_find(start);
    if (kept) begin
      if (hit >= 0 && ubtb_taken[hit] == exit.taken && ubtb_offset[hit] == exit.offset
          && ubtb_cfi[hit] == exit.cfi && ubtb_count[hit] == count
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
        ubtb_taken[hit]   = exit.taken;
        ubtb_offset[hit]  = exit.offset;
        ubtb_cfi[hit]     = exit.cfi;
        ubtb_count[hit]   = count;
        ubtb_target[hit]  = {exit.target[`DMI_VA_W-1:1], 1'b0};
      end
    end else if (hit >= 0 && ubtb_counter[hit] != 2'd0) begin
      ubtb_counter[hit]--;
    end
  endfunction

  // HISTORY
  function automatic bit exit_last_bit(input exit_t exit);
    return exit.taken && exit.cfi == `DMI_CFI_BRANCH;
  endfunction

  function automatic void history_add(input int count, input bit last);
    for (int b = 0; b < count; b++) begin
      g[history_ptr] = (b == count - 1) ? last : 1'b0;
      history_ptr    = (history_ptr + 1) % HistBits;
    end
  endfunction

  function automatic logic [11:0] fold(input int length, input int width);
    logic [11:0] folded;
    folded = '0;
    for (int i = 0; i < length; i++)
      folded[i%width] ^= g[(history_ptr - 1 - i + 2 * HistBits) % HistBits];
    return folded;
  endfunction

  // Folds that P1 sees, in the layout of the history unit's buses
  function automatic void expected_folds(output logic [197:0] tage_folds, output logic [129:0] itt_folds);
    logic [11:0] folded;
    for (int t = 0; t < TageTables; t++) begin
      folded = fold(HistLength[t], 10);
      tage_folds[33*t+:10] = folded[9:0];
      folded = fold(HistLength[t], 12);
      tage_folds[33*t+10+:12] = folded;
      folded = fold(HistLength[t], 11);
      tage_folds[33*t+22+:11] = folded[10:0];
    end
    for (int k = 0; k < IttageTables; k++) begin
      folded = fold(HistLength[k], 9);
      itt_folds[26*k+:9]   = folded[8:0];
      itt_folds[26*k+9+:9] = folded[8:0];
      folded = fold(HistLength[k], 8);
      itt_folds[26*k+18+:8] = folded[7:0];
    end
  endfunction

  function automatic hashes_t block_hashes(input logic [`DMI_VA_W-1:0] s);
    hashes_t     h;
    logic [11:0] index_fold;
    logic [11:0] tag_fold;
    logic [11:0] tag_fold2;
    for (int t = 0; t < TageTables; t++) begin
      index_fold  = fold(HistLength[t], 10);
      tag_fold    = fold(HistLength[t], 12);
      tag_fold2   = fold(HistLength[t], 11);
      h.index[t]  = s[14:5] ^ s[24:15] ^ {6'b0, s[4:1]} ^ index_fold[9:0];
      h.tag[t]    = s[12:1] ^ s[24:13] ^ tag_fold ^ {tag_fold2[10:0], 1'b0};
    end
    for (int k = 0; k < IttageTables; k++) begin
      index_fold     = fold(HistLength[k], 9);
      tag_fold2      = fold(HistLength[k], 8);
      h.itt_index[k] = s[9:1] ^ s[18:10] ^ index_fold[8:0];
      h.itt_tag[k]   = s[18:10] ^ s[27:19] ^ index_fold[8:0] ^ {tag_fold2[7:0], 1'b0};
    end
    return h;
  endfunction

  // TAGE DIRECTION OF ONE SLOT
  function automatic bit tage_taken(input tage_entry_t entry);
    return !entry.counter[2];
  endfunction

  function automatic bit tage_weak(input tage_entry_t entry);
    return entry.counter == 3'd0 || entry.counter == 3'b111;
  endfunction

  function automatic tage_slot_t tage_resolve(input int k, input tage_entry_t entries[TageTables][2],
                                              input logic [11:0] tags[TageTables],
                                              input logic [1:0] counter);
    tage_slot_t result;
    int         alternate;
    bit         provider_new;
    result.provider = 0;
    alternate       = 0;
    for (int t = 1; t <= TageTables; t++) begin
      if (entries[t-1][k].valid && entries[t-1][k].tag == tags[t-1]) begin
        alternate       = result.provider;
        result.provider = t;
      end
    end
    result.alt_pred = alternate > 0 ? tage_taken(entries[alternate-1][k]) : counter[1];
    if (result.provider == 0) begin
      result.direction = counter[1];
    end else begin
      provider_new = entries[result.provider-1][k].useful == 2'd0
                  && tage_weak(entries[result.provider-1][k]);
      result.direction = (provider_new && use_alt >= 4'd8) ? result.alt_pred
                       : tage_taken(entries[result.provider-1][k]);
    end
    return result;
  endfunction

  // ITTAGE TARGET
  function automatic logic [`DMI_VA_W-1:0] itt_target(input logic [`DMI_VA_W-1:0] start,
                                                      input itt_entry_t entry);
    return {start[63:50], entry.target, 1'b0};
  endfunction

  function automatic ras_op_e exit_op(input exit_t exit);
    return exit.taken ? cfi_ras_op(exit.cfi) : RAS_NONE;
  endfunction

  // P2 EXIT
  function automatic bit far_indirect(input btb_slot_t slot);
    return slot.code == 2'd3 && (slot.cfi == `DMI_CFI_IJUMP || slot.cfi == `DMI_CFI_ICALL);
  endfunction

  // A far indirect slot keeps P1's next start when P1 predicted the same taken exit, and
  // goes to its own fall-through otherwise, until ITTAGE at P3.
  function automatic logic [`DMI_VA_W-1:0] far_target(input logic [`DMI_VA_W-1:0] start,
                                                     input btb_slot_t slot, input exit_t p1_exit);
    if (p1_exit.taken && p1_exit.offset == slot.offset && p1_exit.cfi == slot.cfi) return p1_exit.target;
    return after_offset(start, slot.offset);
  endfunction

  function automatic bit slot_taken(input btb_slot_t slot, input logic [1:0] counter);
    if (!slot.valid) return 1'b0;
    if (slot.code == 2'd3 && !is_return(slot.cfi) && !far_indirect(slot)) return 1'b0;
    if (slot.cfi == `DMI_CFI_BRANCH) return counter[1];
    return slot.cfi != `DMI_CFI_NONE;
  endfunction

  function automatic exit_t p2_predict(input logic [`DMI_VA_W-1:0] start, input exit_t p1_exit,
                                       input int p1_count, input bit sweep, output meta_t row,
                                       output int count);
    exit_t     exit;
    btb_slot_t slot;
    int        way;
    logic [1:0] direction;
    way = -1;
    for (int w = BtbWays - 1; w >= 0; w--)
      if (read_ways[w].valid && read_ways[w].tag == btb_tag(start)) way = w;
    row.hit       = !sweep && way >= 0;
    row.way       = row.hit ? 2'(way) : 2'd0;
    row.entry     = row.hit ? read_ways[way] : '0;
    row.counters  = read_row[3:0];
    for (int w = 0; w < BtbWays; w++) row.way_valid[w] = read_ways[w].valid;
    row.write_count = read_write_count;
    row.hashes      = read_hashes;
    row.tage_entry  = read_tage;
    row.itt_entry   = read_itt;
    for (int k = 0; k < 2; k++) begin
      row.tage_slot[k] = tage_resolve(k, read_tage, read_hashes.tag, row.counters[2*k+:2]);
      direction[k]     = row.tage_slot[k].direction;
    end

    if (!row.hit) begin
      exit  = p1_exit;
      count = p1_count;
      if (p1_exit.taken && is_return(p1_exit.cfi)) exit.target = return_prediction();
      if (!p1_exit.taken) exit.target = after_offset(start, p1_exit.offset);
      return exit;
    end
    count = 0;
    for (int k = 0; k < 2; k++) begin
      slot = entry_slot(row.entry, k);
      if (slot.valid && slot.cfi == `DMI_CFI_BRANCH) count++;
      if (slot_taken(slot, {direction[k], 1'b0})) begin
        exit = '{1'b1, slot.offset, slot.cfi,
                 is_return(slot.cfi) ? return_prediction()
                 : far_indirect(slot) ? far_target(start, slot, p1_exit) : slot_target(start, slot)};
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

  function automatic bit exits_differ(input exit_t a, input exit_t b, input int a_count,
                                      input int b_count);
    return a.taken != b.taken || a.offset != b.offset || a.cfi != b.cfi || a_count != b_count
        || a.target != b.target;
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
      entry.cut   = commit_br_more || (commit_br_valid[1] && !commit_exit.taken
                                        && commit_exit.offset == commit_br_offset[1]
                                        && commit_exit.offset != 4'd15);
      if (commit_br_valid[0]) entry.slot0 = record_slot(0, old);
      if (commit_br_valid[1]) entry.slot1 = record_slot(1, old);
    end
    if (!(old.hit || entry.valid) || (old.hit && entry == old.entry)) return 1'b0;

    // Queued and recently written copies of the block come before the snapshot.
    way = -1;
    foreach (btb_queue[i])
      if (btb_queue[i].set == btb_set(commit_start) && btb_queue[i].entry.valid
          && btb_queue[i].entry.tag == btb_tag(commit_start))
        way = int'(btb_queue[i].way);
    for (int i = btb_log.size() - 1; i >= 0 && way < 0; i--)
      if (btb_log[i].set == btb_set(commit_start) && btb_log[i].valid
          && btb_log[i].tag == btb_tag(commit_start))
        way = int'(btb_log[i].way);
    if (way < 0 && !old.hit && 8'(btb_write_count - old.write_count) > 8'd8) begin
      stale_btb_skips++;
      return 1'b0;
    end
    if (way < 0 && old.hit) way = int'(old.way);
    if (way < 0) begin
      for (int w = BtbWays - 1; w >= 0; w--) if (!old.way_valid[w]) way = w;
    end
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

  function automatic tage_entry_t tage_step(input tage_entry_t entry, input bit up);
    if (up && entry.counter != 3'd3) entry.counter = entry.counter + 3'd1;
    if (!up && entry.counter != 3'b100) entry.counter = entry.counter - 3'd1;
    return entry;
  endfunction

  function automatic bit same_update(input tage_update_t a, input tage_update_t b);
    return a.index == b.index && a.slots == b.slots && a.entry[0] == b.entry[0] && a.entry[1] == b.entry[1];
  endfunction

  // Forms every tagged table's update of a commit and moves the use-alternate counter.
  function automatic void form_tage_updates(input meta_t old, output bit valid[TageTables],
                                            output tage_update_t updates[TageTables]);
    tage_entry_t entries[TageTables][2];
    bit          outcome;
    bit          provider_pred;
    int          provider;
    int          target_table;
    entries = old.tage_entry;
    for (int k = 0; k < 2; k++) begin
      if (!(commit_br_valid[k] && commit_br_cfi[k] == `DMI_CFI_BRANCH)) continue;
      outcome  = commit_exit.taken && commit_exit.offset == commit_br_offset[k];
      provider = old.tage_slot[k].provider;

      if (provider > 0) begin
        provider_pred = tage_taken(old.tage_entry[provider-1][k]);
        entries[provider-1][k] = tage_step(entries[provider-1][k], outcome);
        if (provider_pred != old.tage_slot[k].alt_pred) begin
          if (provider_pred == outcome && entries[provider-1][k].useful != 2'd3)
            entries[provider-1][k].useful++;
          if (provider_pred != outcome && entries[provider-1][k].useful != 2'd0)
            entries[provider-1][k].useful--;
          if (old.tage_entry[provider-1][k].useful == 2'd0 && tage_weak(old.tage_entry[provider-1][k])) begin
            if (old.tage_slot[k].alt_pred == outcome && use_alt != 4'd15) use_alt++;
            if (old.tage_slot[k].alt_pred != outcome && use_alt != 4'd0) use_alt--;
          end
        end
      end

      if (old.tage_slot[k].direction != outcome && provider < TageTables) begin
        target_table = 0;
        for (int t = TageTables; t > provider; t--)
          if (old.tage_entry[t-1][k].useful == 2'd0) target_table = t;
        if (target_table > 0) begin
          entries[target_table-1][k] = '{2'd0, outcome ? 3'd0 : 3'b111, old.hashes.tag[target_table-1], 1'b1};
          tage_allocations++;
          tage_table_allocations[target_table-1]++;
        end else begin
          for (int t = provider + 1; t <= TageTables; t++) entries[t-1][k].useful--;
          tage_useful_resets++;
        end
      end
    end

    // An update equal to the one before it in its queue is dropped.
    for (int t = 0; t < TageTables; t++) begin
      updates[t].index = old.hashes.index[t];
      updates[t].entry = entries[t];
      for (int k = 0; k < 2; k++) updates[t].slots[k] = entries[t][k] != old.tage_entry[t][k];
      valid[t] = updates[t].slots != 2'b00;
      if (valid[t] && tage_queue[t].size() > 0 && same_update(tage_queue[t][$], updates[t])) valid[t] = 1'b0;
      else if (valid[t] && tage_queue[t].size() == 0 && tage_last_valid[t] && same_update(tage_last[t], updates[t]))
        valid[t] = 1'b0;
      if (updates[t].slots != 2'b00 && !valid[t]) tage_repeats++;
    end
  endfunction

  // Forms the ITTAGE writes of a commit and moves the epoch.
  function automatic void form_itt_updates(input meta_t old, output bit valid[IttageTables],
                                           output itt_update_t updates[IttageTables]);
    itt_entry_t entry;
    bit         correct;
    bit         old_useful;
    bit         mispredicted;
    int         provider;
    int         candidate;
    bit         far;
    for (int k = 0; k < IttageTables; k++) valid[k] = 1'b0;
    if (!commit_exit.taken || !(commit_exit.cfi == `DMI_CFI_IJUMP || commit_exit.cfi == `DMI_CFI_ICALL))
      return;
    provider     = old.itt_provider;
    mispredicted = commit_redirected && (commit_kind == `DMI_KIND_IJUMP || commit_kind == `DMI_KIND_ICALL);

    // far targets that ITTAGE predicted at P3
    far = 1'b1;
    for (int code = 0; code < 3; code++)
      if (commit_exit.target[63:21] == upper_candidate(commit_start, 2'(code))) far = 1'b0;
    if (far) begin
      itt_far_commits++;
      if (old.itt_p3_taken && old.itt_p3_target[`DMI_VA_W-1:1] == commit_exit.target[`DMI_VA_W-1:1])
        itt_far_correct++;
    end

    if (provider > 0) begin
      entry      = old.itt_entry[provider-1];
      correct    = itt_target(commit_start, entry) == {commit_exit.target[`DMI_VA_W-1:1], 1'b0};
      old_useful = entry.useful && entry.epoch == epoch;
      entry.valid = 1'b1;
      entry.tag   = old.hashes.itt_tag[provider-1];
      if (correct && entry.counter != 2'd3) entry.counter++;
      if (!correct && entry.counter != 2'd0) entry.counter--;
      if (!correct && old.itt_entry[provider-1].counter == 2'd0) entry.target = commit_exit.target[49:1];
      entry.useful = old.itt_alt_differs ? correct : old_useful;
      entry.epoch  = epoch;
      if (entry.counter != old.itt_entry[provider-1].counter
          || entry.target != old.itt_entry[provider-1].target || entry.useful != old_useful) begin
        valid[provider-1]   = 1'b1;
        updates[provider-1] = '{old.hashes.itt_index[provider-1], entry};
        itt_provider_writes[provider-1]++;
      end
    end

    if (mispredicted && provider < IttageTables) begin
      candidate = 0;
      for (int k = IttageTables; k > provider; k--)
        if (!(old.itt_entry[k-1].useful && old.itt_entry[k-1].epoch == epoch)) candidate = k;
      if (candidate > 0) begin
        valid[candidate-1]   = 1'b1;
        updates[candidate-1] = '{old.hashes.itt_index[candidate-1],
                                 '{epoch, commit_exit.target[49:1], 1'b0, 2'd1,
                                   old.hashes.itt_tag[candidate-1], 1'b1}};
        itt_allocations++;
        itt_table_allocations[candidate-1]++;
        if (alloc_failures != 6'd0) alloc_failures--;
      end else if (alloc_failures == 6'd63) begin
        alloc_failures = 6'd0;
        epoch          = epoch + 2'd1;
        epoch_changes++;
      end else begin
        alloc_failures++;
        if (int'(alloc_failures) > alloc_failure_peak) alloc_failure_peak = int'(alloc_failures);
      end
    end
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
    tage_update_t         tage_formed[TageTables];
    itt_update_t          itt_formed[IttageTables];
    bit                   btb_formed_valid;
    bit                   bim_formed_valid;
    bit                   tage_formed_valid[TageTables];
    bit                   itt_formed_valid[IttageTables];
    bit                   override;
    bit                   p2_override;
    bit                   p3_override;
    bit                   p2_live;
    bit                   p1_written;
    bit                   expect_drop;
    bit                   launch;
    bit                   ready_expected;
    bit                   restoring;
    bit                   head_written;
    logic [`DMI_VA_W-1:0] pc_now;
    logic [`DMI_VA_W-1:0] p3_target_expected;
    hashes_t              hashes_now;
    int                   btb_count_start;
    int                   bim_count_start;
    int                   tage_count_start[TageTables];
    int                   itt_count_start[IttageTables];
    bit                   itt_head_leaves[IttageTables];
    bit                   forming;
    int                   ptr;
    int                   p1_count;
    int                   p2_count;
    int                   provider;
    int                   alternate;
    logic [5:0]           provider_seen;
    logic [1:0]           direction_seen;
    int                   own_bits[$];
    int                   p1_history;
    bit                   history_set;
    bit                   itt_predicts;
    logic [197:0]         tage_folds_expected;
    logic [129:0]         itt_folds_expected;
    logic [`DMI_VA_W-1:0] itt_predicted;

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
      p3_live            = 1'b0;
      history_ptr        = 0;
      use_alt            = 4'd8;
      epoch              = 2'd0;
      alloc_failures     = 6'd0;
      btb_write_count    = 8'd0;
      btb_log.delete();
      btb_queue.delete();
      bim_queue.delete();
      for (int t = 0; t < TageTables; t++) begin
        tage_queue[t].delete();
        tage_last_valid[t] = 1'b0;
      end
      for (int k = 0; k < IttageTables; k++) itt_queue[k].delete();
      for (int i = 0; i < HistBits; i++) g[i] = 1'b0;
      for (int i = 0; i < UbtbEntries; i++) ubtb_valid[i] = 1'b0;
      for (int i = 0; i < RAS_COMMITTED; i++) committed_stack[i] = '0;
      // The sweep leaves every macro row zero before the first lookup.
      for (int i = 0; i < BtbSets; i++) for (int w = 0; w < BtbWays; w++) btb[i][w] = '0;
      for (int i = 0; i < BimRows; i++) bim[i] = '0;
      for (int t = 0; t < TageTables; t++) for (int i = 0; i < TageEntries; i++) tage[t][i] = '0;
      for (int k = 0; k < IttageTables; k++) for (int i = 0; i < IttageEntries; i++) ittage[k][i] = '0;
      // Reset gates no output. The stages clear at the end of the first reset cycle, and
      // bp_p1_valid and bp_cm_ready can stay high because the FTQ clears at the same edge.
      if (reset_cycles > 0 && (bp_p2_valid || bp_p3_valid || bp_ras_drop))
        report("outputs during reset", "P2, P3 and drop low",
               $sformatf("p2 %0d p3 %0d drop %0d", bp_p2_valid, bp_p3_valid, bp_ras_drop));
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
      restoring   = restore_pending;
      if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + trace_len) trace_ports();

      // RESTORE AFTER A RECOVERY
      // The history restarts at the checkpoint plus the redirecting instruction's own bits.
      if (restore_pending) begin
        spec = checkpoint[slot(restore_ptr)];
        spec.top_live = spec.top_live && node_in_range(spec.top);
        expect_drop = ras_apply(restore_op, restore_addr);
        history_ptr = history_ckpt[slot(restore_ptr)].ptr;
        own_bits.delete();
        for (int k = 0; k < 2; k++)
          if (history_ckpt[slot(restore_ptr)].cond[k] && history_ckpt[slot(restore_ptr)].offset[k] < restore_offset)
            own_bits.push_back(0);
        if (restore_kind == `DMI_KIND_BRANCH_T) own_bits.push_back(1);
        if (restore_kind == `DMI_KIND_BRANCH_NT) own_bits.push_back(0);
        if (own_bits.size() == 3) void'(own_bits.pop_front());
        foreach (own_bits[i]) begin
          g[history_ptr] = own_bits[i][0];
          history_ptr    = (history_ptr + 1) % HistBits;
        end
        history_restores++;
        restore_pending = 1'b0;
      end
      if (hist_p1_pointer !== 10'(history_ptr))
        report("history pointer seen by P1", $sformatf("%0d", history_ptr), $sformatf("%0d", hist_p1_pointer));
      expected_folds(tage_folds_expected, itt_folds_expected);
      if (hist_tage_folds !== tage_folds_expected || (ITTAGE && hist_ittage_folds !== itt_folds_expected))
        report($sformatf("folded histories seen by P1 at pointer %0d", history_ptr),
               $sformatf("TAGE %h ITTAGE %h", tage_folds_expected, itt_folds_expected),
               $sformatf("TAGE %h ITTAGE %h", hist_tage_folds, hist_ittage_folds));
      history_set = 1'b0;
      p1_history  = history_ptr;
      hashes_now  = block_hashes(pc_now);

      // P3 OF THE BLOCK LIVE IN P2 IN THE PREVIOUS CYCLE
      p3_override = 1'b0;
      if (p3_known) begin
        if (p3_fresh) p2_exits_compared++;
        p3_target_expected = p3_exit_expected.target;
        if (p3_exit_expected.taken && p3_itt_predicts
            && (p3_exit_expected.cfi == `DMI_CFI_IJUMP || p3_exit_expected.cfi == `DMI_CFI_ICALL)) begin
          p3_target_expected = p3_itt_target;
          p3_override = p3_live && p3_itt_target[`DMI_VA_W-1:1] != p3_exit_expected.target[`DMI_VA_W-1:1];
          if (p3_live) begin
            meta[slot(p3_ptr_expected)].itt_p3_taken  = 1'b1;
            meta[slot(p3_ptr_expected)].itt_p3_target = p3_itt_target;
          end
        end
        if (int'(bp_p3_ptr) != p3_ptr_expected || p3_exit !== {p3_exit_expected.taken,
            p3_exit_expected.offset, p3_exit_expected.cfi, p3_target_expected})
          report("P3 block", $sformatf("entry %0d %s", p3_ptr_expected, exit_str(
                 '{p3_exit_expected.taken, p3_exit_expected.offset, p3_exit_expected.cfi, p3_target_expected})),
                 $sformatf("entry %0d %s", bp_p3_ptr, exit_str(p3_exit)));
      end
      if (bp_p3_valid !== p3_override)
        report($sformatf("P3 override of entry %0d", p3_ptr_expected), $sformatf("%0d", p3_override),
               $sformatf("%0d", bp_p3_valid));
      if (p3_override) begin
        p3_overrides++;
        entry_exit[slot(p3_ptr_expected)].target = p3_target_expected;
        if (!ftq_rec_valid) begin
          predict_ptr    = ptr_add(p3_ptr_expected, 1, FTQ_ENTRIES);
          expected_start = p3_target_expected;
          history_ptr    = entry_history[slot(p3_ptr_expected)];
          history_add(p3_count, exit_last_bit(p3_exit_expected));
          history_set    = 1'b1;
        end
      end

      // P2 OF THE BLOCK WRITTEN IN THE PREVIOUS CYCLE
      override = p3_override;
      p2_override = 1'b0;
      p2_live     = 1'b0;
      if (tage_p2_valid !== (p2_ptr_expected >= 0))
        report("TAGE P2 valid", $sformatf("%0d", p2_ptr_expected >= 0), $sformatf("%0d", tage_p2_valid));
      if (p2_ptr_expected >= 0) begin
        ptr = p2_ptr_expected;
        if (!read_valid && !entry_sweep[slot(ptr)])
          report($sformatf("lookup of entry %0d", ptr), "launched with the P1 write", "no launch");
        p2_model    = p2_predict(entry_start[slot(ptr)], entry_exit[slot(ptr)], entry_count[slot(ptr)],
                                 entry_sweep[slot(ptr)], p2_meta, p2_count);
        p2_override = !p3_override && !entry_sweep[slot(ptr)]
                   && exits_differ(p2_model, entry_exit[slot(ptr)], p2_count, entry_count[slot(ptr)]);
        if (p2_meta.hit) btb_hits++;

        // TAGE provider and direction of both slots
        if (!entry_sweep[slot(ptr)]) begin
          for (int k = 0; k < 2; k++) begin
            provider_seen[3*k+:3] = 3'(p2_meta.tage_slot[k].provider);
            direction_seen[k]     = p2_meta.tage_slot[k].direction;
            if (p2_meta.tage_slot[k].provider > 0) tage_providers++;
          end
          if (tage_p2_provider !== provider_seen || tage_p2_direction !== direction_seen)
            report($sformatf("TAGE of entry %0d start %h", ptr, entry_start[slot(ptr)]),
                   $sformatf("providers %0d %0d directions %b", provider_seen[2:0], provider_seen[5:3], direction_seen),
                   $sformatf("providers %0d %0d directions %b", tage_p2_provider[2:0], tage_p2_provider[5:3],
                             tage_p2_direction));
        end

        // ITTAGE provider and target
        provider  = 0;
        alternate = 0;
        if (ITTAGE && !entry_sweep[slot(ptr)])
          for (int k = 1; k <= IttageTables; k++)
            if (read_itt[k-1].valid && read_itt[k-1].tag == read_hashes.itt_tag[k-1]) begin
              alternate = provider;
              provider  = k;
            end
        p2_meta.itt_provider    = provider;
        p2_meta.itt_alt_differs = 1'b0;
        p2_meta.itt_p3_taken    = 1'b0;
        p2_meta.itt_p3_target   = '0;
        itt_predicts            = provider > 0;
        itt_predicted           = '0;
        if (provider > 0) begin
          itt_predicted = (read_itt[provider-1].counter == 2'd0 && alternate > 0)
                        ? itt_target(entry_start[slot(ptr)], read_itt[alternate-1])
                        : itt_target(entry_start[slot(ptr)], read_itt[provider-1]);
          p2_meta.itt_alt_differs = itt_target(entry_start[slot(ptr)], read_itt[provider-1])
                                 != (alternate > 0 ? itt_target(entry_start[slot(ptr)], read_itt[alternate-1])
                                                   : {p2_model.target[`DMI_VA_W-1:1], 1'b0});
          itt_predictions++;
          itt_table_providers[provider-1]++;
        end

        if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + trace_len)
          $display("tlm_bpu %0d: model P2 entry %0d hit %0d way %0d valid %b entry %h counters %b count %0d",
                   cycle, ptr, p2_meta.hit, p2_meta.way, p2_meta.way_valid, p2_meta.entry,
                   p2_meta.counters, p2_count);
        if (bp_p2_valid !== p2_override)
          report($sformatf("P2 override of entry %0d start %h", ptr, entry_start[slot(ptr)]),
                 $sformatf("%0d (P1 %s count %0d, P2 %s count %0d)", p2_override,
                           exit_str(entry_exit[slot(ptr)]), entry_count[slot(ptr)], exit_str(p2_model),
                           p2_count), $sformatf("%0d", bp_p2_valid));
        if (bp_p2_valid && (int'(bp_p2_ptr) != ptr || p2_exit !== p2_model))
          report($sformatf("P2 exit of entry %0d start %h", ptr, entry_start[slot(ptr)]),
                 $sformatf("entry %0d %s", ptr, exit_str(p2_model)),
                 $sformatf("entry %0d %s", bp_p2_ptr, exit_str(p2_exit)));
        if (bp_p2_valid) overrides_compared++;

        p2_live = !ftq_rec_valid && !p3_override;
        if (p2_live) begin
          meta[slot(ptr)]        = p2_meta;
          entry_exit[slot(ptr)]  = p2_model;
          entry_count[slot(ptr)] = p2_count;
          history_ckpt[slot(ptr)].ptr = entry_history[slot(ptr)];
          for (int k = 0; k < 2; k++) begin
            history_ckpt[slot(ptr)].cond[k]   = p2_meta.hit && entry_slot(p2_meta.entry, k).valid
                                             && entry_slot(p2_meta.entry, k).cfi == `DMI_CFI_BRANCH;
            history_ckpt[slot(ptr)].offset[k] = p2_meta.hit ? entry_slot(p2_meta.entry, k).offset : 4'd0;
          end
          expect_drop = ras_p2(ptr, p2_model) || expect_drop;
          if (p2_override) begin
            predict_ptr    = ptr_add(ptr, 1, FTQ_ENTRIES);
            expected_start = p2_model.target;
            override       = 1'b1;
            history_ptr = entry_history[slot(ptr)];
            history_add(p2_count, exit_last_bit(p2_model));
            history_set = 1'b1;
          end
        end
      end else if (bp_p2_valid) begin
        report("P2 override", "no block in P2", $sformatf("entry %0d", bp_p2_ptr));
      end

      // P1 offers its block in an override cycle too, and the FTQ drops it
      if (bp_p1_valid !== 1'b1) report("P1 valid", "1", $sformatf("%0d", bp_p1_valid));

      // P3 REGISTERS
      // They load from every block held in P2, one dropped by a redirect or squashed by P3 included,
      // and only a live block is in P3.
      if (p2_ptr_expected >= 0) begin
        p3_known         = 1'b1;
        p3_fresh         = 1'b1;
        p3_live          = p2_live;
        p3_ptr_expected  = p2_ptr_expected;
        p3_exit_expected = p2_model;
        p3_count         = p2_count;
        p3_itt_predicts  = itt_predicts;
        p3_itt_target    = itt_predicted;
      end else begin
        p3_live  = 1'b0;
        p3_fresh = 1'b0;
      end
      p2_ptr_expected = -1;

      if (bp_ras_drop) drops_seen++;
      if (bp_ras_drop !== expect_drop)
        report($sformatf("return stack drop with %0d live nodes", live_nodes()),
               $sformatf("%0d", expect_drop), $sformatf("%0d", bp_ras_drop));

      // COMMIT TRAINING FORMED FROM THE PREVIOUS CYCLE
      btb_formed_valid = 1'b0;
      bim_formed_valid = 1'b0;
      for (int t = 0; t < TageTables; t++) tage_formed_valid[t] = 1'b0;
      for (int k = 0; k < IttageTables; k++) itt_formed_valid[k] = 1'b0;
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
          form_tage_updates(commit_meta, tage_formed_valid, tage_formed);
          if (ITTAGE) form_itt_updates(commit_meta, itt_formed_valid, itt_formed);
        end
        commit_pending = 1'b0;
      end

      // LOOKUP LAUNCH
      // Reads see the tables before this cycle's queue writes, which never touch the bank read.
      launch = cycle >= SWEEP_CYCLES && ftq_alloc_ready;
      read_valid = launch;
      if (launch) begin
        for (int w = 0; w < BtbWays; w++) read_ways[w] = btb[btb_set(pc_now)][w];
        read_row         = bim[bim_row(pc_now)];
        read_hashes      = hashes_now;
        read_write_count = btb_write_count;
        for (int t = 0; t < TageTables; t++)
          for (int k = 0; k < 2; k++) read_tage[t][k] = tage[t][{hashes_now.index[t], 1'(k)}];
        for (int k = 0; k < IttageTables; k++) read_itt[k] = ittage[k][hashes_now.itt_index[k]];
      end

      if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + trace_len)
        $display("tlm_bpu %0d: launch %0d at %h, TAGE indices %h %h %h %h %h %h", cycle, launch, pc_now,
                 hashes_now.index[0], hashes_now.index[1], hashes_now.index[2], hashes_now.index[3],
                 hashes_now.index[4], hashes_now.index[5]);

      // QUEUE HEADS
      btb_count_start = btb_queue.size();
      bim_count_start = bim_queue.size();
      if (btb_queue.size() > 0) begin
        if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + trace_len)
          $display("tlm_bpu %0d: BTB head set %h way %0d entry %h, launch %0d set %h", cycle,
                   btb_queue[0].set, btb_queue[0].way, btb_queue[0].entry, launch, btb_set(pc_now));
        if (launch && btb_queue[0].set[1:0] == btb_set(pc_now)[1:0]) begin
          bank_conflicts++;
          btb_bank_held[btb_queue[0].set[1:0]]++;
        end else begin
          if (cycle >= BtbSweepRows) begin
            btb[btb_queue[0].set][btb_queue[0].way] = btb_queue[0].entry;
            btb_write_count++;
            btb_log.push_back('{btb_queue[0].set, btb_queue[0].way, btb_queue[0].entry.tag,
                                btb_queue[0].entry.valid});
            if (btb_log.size() > 8) void'(btb_log.pop_front());
          end
          btb_writes++;
          void'(btb_queue.pop_front());
        end
      end
      if (bim_queue.size() > 0) begin
        if (launch && bim_queue[0].row[2:0] == bim_row(pc_now)[2:0]) begin
          bank_conflicts++;
          bim_bank_held[bim_queue[0].row[2:0]]++;
        end else begin
          if (cycle >= SWEEP_CYCLES) bim[bim_queue[0].row] = bim_queue[0].value;
          bim_writes++;
          void'(bim_queue.pop_front());
        end
      end
      for (int t = 0; t < TageTables; t++) begin
        tage_count_start[t] = tage_queue[t].size();
        head_written = 1'b0;
        if (tage_queue[t].size() > 0) begin
          if (launch && tage_queue[t][0].index[1:0] == hashes_now.index[t][1:0]) begin
            tage_conflicts++;
            tage_bank_held[t][tage_queue[t][0].index[1:0]]++;
          end else begin
            head_written = 1'b1;
            if (cycle >= TageSweepRows) begin
              for (int k = 0; k < 2; k++)
                if (tage_queue[t][0].slots[k])
                  tage[t][{tage_queue[t][0].index, 1'(k)}] = tage_queue[t][0].entry[k];
              tage_last[t]       = tage_queue[t][0];
              tage_last_valid[t] = 1'b1;
            end
          end
        end
        if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + trace_len && tage_queue[t].size() > 0)
          $display("tlm_bpu %0d: TAGE %0d head index %h slots %b, launch %0d index %h, fire %b index %h", cycle,
                   t + 1, tage_queue[t][0].index, tage_queue[t][0].slots, launch, hashes_now.index[t],
                   tage_wr_fire[t], tage_wr_index[10*t+:10]);
        if (tage_wr_fire[t] !== head_written)
          report($sformatf("TAGE table %0d write", t + 1), $sformatf("%0d (queue %0d)", head_written,
                 tage_queue[t].size()), $sformatf("%0d", tage_wr_fire[t]));
        else if (head_written) begin
          if (tage_wr_index[10*t+:10] !== tage_queue[t][0].index || tage_wr_slots[2*t+:2] !== tage_queue[t][0].slots
              || (tage_queue[t][0].slots[0] && tage_wr_entries[36*t+:18] !== tage_queue[t][0].entry[0])
              || (tage_queue[t][0].slots[1] && tage_wr_entries[36*t+18+:18] !== tage_queue[t][0].entry[1]))
            report($sformatf("TAGE table %0d write", t + 1),
                   $sformatf("index %h slots %b entries %h %h", tage_queue[t][0].index, tage_queue[t][0].slots,
                             tage_queue[t][0].entry[0], tage_queue[t][0].entry[1]),
                   $sformatf("index %h slots %b entries %h %h", tage_wr_index[10*t+:10], tage_wr_slots[2*t+:2],
                             tage_wr_entries[36*t+:18], tage_wr_entries[36*t+18+:18]));
        end
        if (head_written) begin
          tage_writes++;
          void'(tage_queue[t].pop_front());
        end
      end
      for (int k = 0; k < IttageTables; k++) begin
        itt_count_start[k] = itt_queue[k].size();
        itt_head_leaves[k] = 1'b0;
        if (itt_queue[k].size() > 0) begin
          if (launch && itt_queue[k][0].index[0] == hashes_now.itt_index[k][0]) begin
            tage_conflicts++;
            itt_bank_held[k][itt_queue[k][0].index[0]]++;
          end else begin
            itt_head_leaves[k] = 1'b1;
            if (cycle >= TageSweepRows) ittage[k][itt_queue[k][0].index] = itt_queue[k][0].entry;
          end
        end
        if (ITTAGE && itt_wr_fire[k] !== itt_head_leaves[k])
          report($sformatf("ITTAGE table %0d write", k + 1), $sformatf("%0d (queue %0d)", itt_head_leaves[k],
                 itt_queue[k].size()), $sformatf("%0d", itt_wr_fire[k]));
        else if (ITTAGE && itt_head_leaves[k]
                 && (itt_wr_index[9*k+:9] !== itt_queue[k][0].index || itt_wr_entry[64*k+:64] !== itt_queue[k][0].entry))
          report($sformatf("ITTAGE table %0d write", k + 1),
                 $sformatf("index %h entry %h", itt_queue[k][0].index, itt_queue[k][0].entry),
                 $sformatf("index %h entry %h", itt_wr_index[9*k+:9], itt_wr_entry[64*k+:64]));
        if (itt_head_leaves[k]) begin
          itt_writes++;
          void'(itt_queue[k].pop_front());
        end
      end

      // COMMIT READY
      // Every commit in its formation cycle counts, also one that trains nothing or queues nothing.
      ready_expected = btb_count_start + int'(forming) < TrainQueueDepth
                    && bim_count_start + int'(forming) < TrainQueueDepth;
      for (int t = 0; t < TageTables; t++)
        if (tage_count_start[t] + int'(forming) >= TrainQueueDepth) ready_expected = 1'b0;
      for (int k = 0; k < IttageTables; k++)
        if (itt_count_start[k] + int'(forming) >= TrainQueueDepth) ready_expected = 1'b0;
      if (!ready_expected) queue_full_cycles++;
      if (bp_cm_ready !== ready_expected)
        report("commit ready", $sformatf("%0d (BTB queue %0d, bimodal queue %0d, commit forming %0d)",
                                         ready_expected, btb_count_start, bim_count_start, forming),
               $sformatf("%0d", bp_cm_ready));
      if (btb_formed_valid) btb_queue.push_back(btb_formed);
      if (bim_formed_valid) bim_queue.push_back(bim_formed);
      for (int t = 0; t < TageTables; t++) if (tage_formed_valid[t]) tage_queue[t].push_back(tage_formed[t]);
      for (int k = 0; k < IttageTables; k++) if (itt_formed_valid[k]) itt_queue[k].push_back(itt_formed[k]);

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
        commit_redirected = ftq_cm_redirected;
        commit_kind    = ftq_cm_kind;
        commit_br_valid = ftq_cm_br_valid;
        commit_br_more  = ftq_cm_br_more;
        commit_count    = 0;
        for (int k = 0; k < 2; k++) begin
          commit_br_offset[k] = ftq_cm_br_offset[k*`DMI_HW_IDX_W+:`DMI_HW_IDX_W];
          commit_br_cfi[k]    = ftq_cm_br_cfi[k*`DMI_CFI_W+:`DMI_CFI_W];
          commit_br_target[k] = ftq_cm_br_target[k*`DMI_VA_W+:`DMI_VA_W];
          if (commit_br_valid[k] && commit_br_cfi[k] == `DMI_CFI_BRANCH && commit_br_offset[k] <= ftq_cm_offset)
            commit_count++;
        end
        commit_ptr     = ptr_add(commit_ptr, 1, FTQ_ENTRIES);
      end

      // RECOVERY
      if (ftq_rec_valid) begin
        ptr = int'(ftq_rec_ptr);
        if (!is_live(ptr))
          report("recovery entry", "a live entry", $sformatf("entry %0d", ptr));
        restore_pending = 1'b1;
        if (cycle < SWEEP_CYCLES) sweep_redirects++;
        restore_ptr     = ptr;
        restore_offset  = ftq_rec_offset;
        restore_kind    = ftq_rec_kind;
        restore_op      = kind_ras_op(ftq_rec_kind);
        restore_addr    = after_offset(ftq_rec_start, ftq_rec_offset);
        entry_start[slot(ptr)] = ftq_rec_start;
        predict_ptr     = ptr_add(ptr, 1, FTQ_ENTRIES);
        expected_start  = ftq_rec_target;
        override        = 1'b1;
      end

      // P1
      if (cycle < SWEEP_CYCLES) begin
        p1_model = '{1'b0, 4'd15, `DMI_CFI_NONE, after_offset(pc_now, 4'd15)};
        p1_count = 0;
      end else begin
        p1_model = ubtb_predict(pc_now, p1_count);
      end
      if (bp_p1_valid) begin
        if (bp_p1_start !== pc_now)
          report("P1 start", $sformatf("%h", pc_now), $sformatf("%h", bp_p1_start));
        if (bp_p1_sweep !== (cycle < SWEEP_CYCLES))
          report($sformatf("sweep flag at %h", pc_now), $sformatf("%0d", cycle < SWEEP_CYCLES),
                 $sformatf("%0d", bp_p1_sweep));
        if (p1_exit !== p1_model)
          report($sformatf("P1 exit at %h", pc_now), exit_str(p1_model), exit_str(p1_exit));
      end
      p1_written = !override && bp_p1_valid && ftq_alloc_ready;
      if (p1_written) begin
        ptr = predict_ptr;
        if (cycle == 0) first_cycle_blocks++;
        blocks_compared++;
        bpu_blocks_compared++;
        if (int'(ftq_alloc_ptr) != ptr)
          report("allocation pointer", $sformatf("%0d", ptr), $sformatf("%0d", ftq_alloc_ptr));
        if (p1_model.taken) taken_compared++;
        entry_start[slot(ptr)]   = pc_now;
        entry_exit[slot(ptr)]    = p1_model;
        entry_count[slot(ptr)]   = p1_count;
        entry_history[slot(ptr)] = p1_history;
        entry_sweep[slot(ptr)]   = cycle < SWEEP_CYCLES;
        predict_ptr     = ptr_add(ptr, 1, FTQ_ENTRIES);
        expected_start  = p1_model.target;  // the stored next start, also for a not-taken exit
        p2_ptr_expected = ptr;
      end

      // NEXT HISTORY
      // A redirect holds the history, the restore cycle adds the target block's bits after the
      // restored ones, and an override restarts from its block's entering state.
      if (ftq_rec_valid) history_ptr = p1_history;
      else if (!history_set && p1_written) history_add(p1_count, exit_last_bit(p1_model));

      // MICRO BTB WRITE FORMED IN THIS CYCLE
      if (train_pending) begin
        ubtb_train(train_start, train_exit, train_count, train_kept);
        train_pending = 1'b0;
      end
      if (commit_pending && commit_trains) begin
        train_pending = 1'b1;
        train_start   = commit_start;
        train_exit    = commit_exit;
        if (!commit_exit.taken) train_exit.target = after_offset(commit_start, commit_exit.offset);
        train_count   = commit_count;
        // A not-taken exit is kept for a block cut at its second branch or a full block with branches.
        train_kept    = commit_exit.taken
                     || (commit_br_valid[1] && commit_exit.offset == commit_br_offset[1] && commit_exit.offset != 4'd15)
                     || (commit_exit.offset == 4'd15 && commit_count > 0);
      end
      cycle++;
    end
  end

  // SUMMARY
  function automatic string table_counts(input int counts[], input int tables);
    string text;
    text = "";
    for (int t = 0; t < tables; t++) text = {text, $sformatf("%s%0d", t == 0 ? "" : " ", counts[t])};
    return text;
  endfunction

  function automatic void summary();
    int tage_counts[];
    int itt_providers[];
    int itt_allocs[];
    int itt_writes_by_table[];
    if (summary_done) return;
    summary_done = 1'b1;
    tage_counts         = new[TageTables];
    itt_providers       = new[IttageTables];
    itt_allocs          = new[IttageTables];
    itt_writes_by_table = new[IttageTables];
    foreach (tage_counts[t]) tage_counts[t] = tage_table_allocations[t];
    foreach (itt_providers[k]) begin
      itt_providers[k]       = itt_table_providers[k];
      itt_allocs[k]          = itt_table_allocations[k];
      itt_writes_by_table[k] = itt_provider_writes[k];
    end
    $display("tlm_bpu: %0d blocks compared (%0d taken in P1), %0d P2 exits compared (%0d BTB hits, %0d overrides, %0d returns), %0d commits, %0d drops, %0d mismatches",
             blocks_compared, taken_compared, p2_exits_compared, btb_hits, overrides_compared,
             returns_compared, commits_seen, drops_seen, mismatches);
    $display("tlm_bpu: %0d BTB and %0d bimodal writes, %0d kept indirect targets, %0d direction changes, %0d bank conflicts, %0d cycles with a full queue, %0d commit stalls",
             btb_writes, bim_writes, target_copies, bim_flips, bank_conflicts, queue_full_cycles, commit_stalls);
    $display("tlm_bpu: TAGE %0d providers, %0d writes, %0d allocations, %0d useful resets, %0d held writes, use-alternate %0d; ITTAGE %0d predictions, %0d P3 overrides, %0d writes, %0d allocations, %0d epoch changes; %0d history restores, %0d stale BTB snapshots",
             tage_providers, tage_writes, tage_allocations, tage_useful_resets, tage_conflicts, use_alt,
             itt_predictions, p3_overrides, itt_writes, itt_allocations, epoch_changes, history_restores,
             stale_btb_skips);
    $display("tlm_bpu: ITTAGE targets out of the main BTB's reach: %0d committed, %0d predicted by ITTAGE",
             itt_far_commits, itt_far_correct);
    $display("tlm_bpu: TAGE allocations by table %s; ITTAGE providers by table %s, provider writes by table %s, allocations by table %s, highest failure count %0d",
             table_counts(tage_counts, TageTables), table_counts(itt_providers, IttageTables),
             table_counts(itt_writes_by_table, IttageTables), table_counts(itt_allocs, IttageTables),
             alloc_failure_peak);
  endfunction

  final begin
    summary();
    if (blocks_compared == 0) $display("FAIL tlm_bpu: no block was compared");
  end

endmodule

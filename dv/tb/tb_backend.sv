// Backend model that replays a commit trace, checks decode lanes and drives the backend ports.
module tb_backend
  import tb_pkg::*;
#(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6
) (
    input wire clk,
    input wire rst,

    // REDIRECT, COMMIT AND FENCE
    output wire                  s_redirect_valid,
    input  wire                  s_redirect_ready,
    output logic [FTQ_IDX_W-1:0] s_redirect_idx,
    output logic [          3:0] s_redirect_offset,
    output logic [          3:0] s_redirect_kind,
    output logic [         63:0] s_redirect_target,
    output logic                 s_commit_valid,
    input  wire                  s_commit_ready,
    output logic [FTQ_IDX_W-1:0] s_commit_idx,
    output logic                 s_fence_valid,
    input  wire                  s_fence_ready,
    output logic                 s_fence_kind,
    output logic [         63:0] s_fence_vaddr,
    output logic [         15:0] s_fence_asid,
    output logic                 s_fence_vaddr_valid,
    output logic                 s_fence_asid_valid,

    // CSR STATE
    output logic [  1:0] csr_priv,
    output logic [ 63:0] csr_satp,
    output logic [127:0] csr_pmpcfg,
    output logic [863:0] csr_pmpaddr,
    output logic [351:0] csr_pma_base,
    output logic [351:0] csr_pma_limit,
    output logic [ 23:0] csr_pma_attr,
    output logic [ 63:0] csr_boot_addr,

    // DECODE
    input  wire                              m_dec_valid,
    output logic                             m_dec_ready,
    input  wire  [                      7:0] m_dec_lane_valid,
    input  wire  [                    255:0] m_dec_inst,
    input  wire  [                      7:0] m_dec_rvc,
    input  wire  [                    127:0] m_dec_raw,
    input  wire  [                    511:0] m_dec_pc,
    input  wire  [          8*FTQ_IDX_W-1:0] m_dec_ftq_idx,
    input  wire  [                     31:0] m_dec_offset,
    input  wire  [                     23:0] m_dec_cfi,
    input  wire  [                      7:0] m_dec_pred_taken,
    input  wire  [                    511:0] m_dec_pred_target,
    input  wire  [                     15:0] m_dec_fault,
    input  wire  [                      7:0] m_dec_fault_upper,

    output logic redirect_pending,
    output logic done
);

  localparam logic [3:0] KIND_BRANCH_NT = 4'd0;
  localparam logic [3:0] KIND_BRANCH_T = 4'd1;
  localparam logic [3:0] KIND_JUMP = 4'd2;
  localparam logic [3:0] KIND_CALL = 4'd3;
  localparam logic [3:0] KIND_IJUMP = 4'd4;
  localparam logic [3:0] KIND_ICALL = 4'd5;
  localparam logic [3:0] KIND_RET = 4'd6;
  localparam logic [3:0] KIND_RETCALL = 4'd7;
  localparam logic [3:0] KIND_EXCEPT = 4'd8;
  localparam logic [3:0] KIND_REFETCH = 4'd9;
  localparam int HISTORY = 24;
  localparam int FILL_SETTLE = 8;  // cycles after the last beat until a line counts as filled

  // REFERENCE RECORDS
  typedef struct {
    bit exception;
    logic [1:0] priv;
    longint unsigned pc;
    logic [31:0] bits;
    int length;
    int cause;
    longint unsigned tval;
    longint unsigned handler;
    bit set_priv;
    logic [1:0] new_priv;
    bit set_satp;
    logic [63:0] new_satp;
  } record_t;

  typedef struct {
    longint unsigned pc;
    logic [31:0] inst;
    bit rvc;
    logic [15:0] raw;
    int idx;
    int offset;
    int cfi;
    bit pred_taken;
    longint unsigned pred_target;
    int fault;
    bit fault_upper;
  } lane_t;

  typedef struct {
    int idx;
    bit complete;
  } entry_t;

  typedef struct {
    longint unsigned position;
    int idx;
    int offset;
  } taken_t;

  typedef struct {
    bit has_fence;
    bit fence_kind;
    longint unsigned fence_vaddr;
    bit fence_vaddr_valid;
    logic [15:0] fence_asid;
    bit fence_asid_valid;
    int idx;
    int offset;
    logic [3:0] kind;
    longint unsigned target;
    bit set_priv;
    logic [1:0] new_priv;
    bit set_satp;
    logic [63:0] new_satp;
    bit set_pmp;
    int delay;
    int fence_gap;
    bit older;  // names an older instruction in the cycle after an F2 redirect
    bit rewrite;  // the fence.i of a code rewrite
    bit fill_set;  // held for an L1I valid-bit write, target picked in the written set
    string reason;
  } action_t;

  record_t records[$];
  longint unsigned position;  // next record to retire
  longint pmp_record;  // last PMP CSR write of the trace, where the .cfg values apply
  bit synthetic;
  string program_name;
  longint unsigned synth_pc;

  // SETTINGS
  longint unsigned seed = 1;
  longint unsigned max_instr = 0;
  int unsigned dec_ready_pct = 80;
  int unsigned dec_stall_permille = 5;
  int unsigned dec_ready_after_redirect = 0;  // cycles of decode ready forced after each redirect
  int unsigned commit_pct = 70;
  int unsigned refetch_pct = 0;
  int unsigned delay_min = 10;
  int unsigned delay_max = 30;
  int unsigned ftq_fill_count = 0;
  int unsigned fence_same_cycle_pct = 50;  // fence and its redirect in one cycle
  int unsigned smc_count = 0;
  int unsigned smc_pct = 2;  // chance of a code rewrite after each correct-path instruction
  int unsigned smc_after = 0;  // instructions retired before the first code rewrite
  int unsigned f2_redirect_pct = 0;  // redirects held for the next F2 demand miss
  int unsigned f2_wait_max = 300;  // cycles a held redirect waits before it goes out anyway
  int unsigned f2_twice_pct = 0;  // followed by one on an older instruction in the next cycle
  int f2_wait;
  bit fence_align = 0;  // hold each self-modifying-code fence.i for a refill or move start
  bit align_moves = 0;  // every other aligned fence.i waits for a move (variant B)
  int unsigned fence_set_lines = 0;  // hold a code rewrite's fence.i for this many lines of one set
  bit fence_window = 0;  // tb_top raises each held fence.i on the case it aims at
  bit code_from_trace = 0;  // the program rewrites its code, which the image takes at each fence.i
  longint unsigned f2_cycle;  // the latest F2 redirect accepted
  bit f2_keep;  // the entry before the pending redirect's stays live for an older one
  int unsigned remap_count = 0;
  int unsigned fill_set_pct = 0;  // redirects held for an L1I valid-bit write
  int unsigned fill_wait_max = 300;
  int fill_wait;
  longint unsigned fill_raised = 0;
  longint unsigned fill_timeouts = 0;
  longint unsigned except_target = 0;  // exceptions from the code below it to this address
  int unsigned except_pct = 0;
  int unsigned except_span = 1;  // targets at except_target and the halfwords after it
  int unsigned except_lines = 1;  // and at except_stride apart, taken in turn
  longint unsigned except_stride = 0;
  longint unsigned except_serial = 0;
  longint unsigned except_sfence = 0;  // sfence.vma of this address with each of them
  longint unsigned except_forbid = 0;  // line that a block at except_target must not fetch
  longint unsigned except_count = 0;  // redirects to except_target delivered
  longint unsigned except_taken = 0;  // of them, first lane predicted taken
  longint unsigned except_fetches = 0;  // of them, with an AR or walk for except_forbid
  bit except_trained = 0;
  longint unsigned except_trained_cycle = 0;
  bit except_loop_trained = 0;  // the jump at except_target predicted taken in a longer block
  longint unsigned except_loop_cycle = 0;
  bit corrected_entries[int];  // live entries that a predecode correction truncated
  bit except_flagged = 0;
  longint unsigned boot_addr = 64'h8000_0000;
  bit verbose = 0;
  tb_random random;

  // A redirect armed for an F2 demand miss is raised by the tap in the miss unit
  logic redirect_valid_reg;
  assign s_redirect_valid = redirect_valid_reg || f2_redirect_now || fill_redirect_now;

  // STATE
  bit finished;
  bit presenting;  // a redirect is driven at this edge
  bit waiting;  // a divergence was found, the action is pending
  action_t action;
  bit fence_sent;
  bit align_waiting;  // the fence.i waits for tb_top to see a refill or move start
  bit align_move;
  int align_wait;
  int set_wait;
  bit fence_idle;  // decode must stay idle until the redirect
  bit redirect_sent;
  int countdown;
  entry_t live[$];
  taken_t taken[$];  // correct-path instructions of the live entries, oldest first
  bit oldest_known;
  int oldest_idx;
  bit sequence_valid;
  lane_t previous_lane;
  bit expect_start;
  longint unsigned expect_pc;
  bit expect_idx_valid;
  int expect_idx;
  bit entry_open;
  int entry_idx;
  longint unsigned entry_start;
  int entry_offset;
  bit hold_valid;
  lane_t held_lanes[8];
  int held_count;
  int stall_left;
  int ready_hold_left;
  bit commit_hold;
  int fill_episodes;
  int fill_quiet;
  int fill_release;
  bit pmp_applied;
  lane_t history[$];

  // STATISTICS
  longint unsigned retired = 0;
  longint unsigned lanes_seen = 0;
  longint unsigned wrong_path_lanes = 0;
  longint unsigned bundles = 0;
  longint unsigned commits = 0;
  longint unsigned redirects[10];
  longint unsigned conditional_retired = 0;
  longint unsigned fences = 0;
  longint unsigned transient_faults = 0;
  longint unsigned fill_redirects = 0;
  longint unsigned ready_low_cycles = 0;
  longint unsigned smc_done = 0;
  longint unsigned align_hits = 0;
  longint unsigned align_move_hits = 0;
  longint unsigned align_timeouts = 0;
  longint unsigned set_hold_hits = 0;
  longint unsigned set_hold_timeouts = 0;
  longint unsigned t4_stale_count = 0;  // measured redirects to a line with a stale burst out
  int t4_stale_worst = 0;
  longint unsigned remap_done = 0;
  longint unsigned taken_not_cfi = 0;
  longint unsigned branches = 0;  // conditional branches retired outside traps and fences
  longint unsigned branch_misses = 0;
  longint unsigned indirects = 0;  // indirect jumps and calls, returns excluded
  longint unsigned indirect_misses = 0;
  longint unsigned returns = 0;
  longint unsigned return_misses = 0;
  longint unsigned return_stack_misses = 0;  // predicted taken to a wrong address

  // TARGET 1 AND TARGET 4 MEASUREMENT
  bit latency_open;
  bit m_dec_ready_window;
  longint unsigned latency_start;
  longint unsigned latency_target;
  string latency_reason;
  bit t4_open;
  bit t4_stale;  // the line had only bursts from before the last fence.i outstanding
  longint unsigned t4_start;
  longint unsigned t4_line;
  longint unsigned t4_target;
  string t4_examples[$];
  longint unsigned t4_blocked;
  longint unsigned latency_count = 0;
  longint unsigned latency_qualified = 0;
  int latency_worst = 0;
  longint unsigned latency_histogram[16];
  int unqualified[string];
  string unqualified_examples[$];
  longint unsigned latency_over = 0;
  bit offset_seen[int];
  bit page_end_seen = 0;
  longint unsigned t4_count = 0;
  int t4_worst = 0;
  longint unsigned t4_blocked_total = 0;
  longint unsigned t4_histogram[16];
  longint unsigned t4_missing = 0;
  bit t4_full;  // every prefetch MSHR was busy between the redirect and the demand AR
  longint unsigned t4_full_count = 0;
  int t4_full_worst = 0;
  // target 4 with an L1I valid-bit write in the target's sets in cycles 0 to 2, from tb_top
  longint unsigned fill_note_start = 0;
  int fill_note_cycle = -1;  // first such write, -1 for none
  bit fill_note_free = 0;  // a free MSHR in cycle 2
  longint unsigned t4_fill_count = 0;
  longint unsigned t4_fill_free = 0;
  int t4_fill_worst = 0;
  int t4_fill_worst_free = 0;
  longint unsigned t4_fill_cycles[3];
  string t4_fill_examples[$];

  // EXIT OF A MEASURED BLOCK
  // Known from its decode lanes: a lane predicted taken, or the first lane of the next entry.
  // A 32-bit instruction at offset 0 of the next entry that starts right after the block's
  // last lane has its first halfword in the block, which then ends one halfword later.
  typedef struct {
    bit active;
    bit known;
    bit seen;
    int idx;
    longint unsigned start;
    int last_offset;
    longint unsigned block_end;
  } exit_t;

  function automatic exit_t exit_open(int idx, longint unsigned start);
    exit_t e;
    e = '{default: 0};
    e.active = 1;
    e.idx = idx;
    e.start = start;
    return e;
  endfunction

  function automatic exit_t exit_step(exit_t e, lane_t lane);
    if (!e.active || e.known) return e;
    if (lane.idx == e.idx) begin
      if (lane.fault != 0) begin
        e.active = 0;
        return e;
      end
      e.seen = 1;
      e.last_offset = lane.offset;
      if (lane.pred_taken) begin
        e.known = 1;
        e.block_end = e.start + 2 * (lane.offset + 1);
      end
    end else if (e.seen) begin
      e.known = 1;
      e.block_end = e.start + 2 * (e.last_offset + 1);
      if (lane.fault == 0 && !lane.rvc && lane.offset == 0 && lane.pc == e.block_end)
        e.block_end += 2;
    end
    return e;
  endfunction

  function automatic exit_t exit_bundle(exit_t e);
    if (!m_dec_valid) return e;
    for (int i = 0; i < 8; i++) begin
      if (!m_dec_lane_valid[i]) break;
      e = exit_step(e, get_lane(i));
    end
    return e;
  endfunction

  // Lines of the 32 bytes from the start that the block uses, 2 while its exit is unknown. A
  // 16-bit exit in a line's last halfword uses one line, a 32-bit instruction there two.
  function automatic int lines_used(exit_t e);
    if (!e.known) return 2;
    return ((e.start ^ (e.block_end - 1)) >> 6) == 0 ? 1 : 2;
  endfunction

  exit_t latency_exit;
  bit latency_pending;
  int latency_value;
  string latency_line_reason[2];
  string latency_window_reason[2];
  string latency_other_reason;
  exit_t pdr_exit;
  bit pdr_pending;
  bit latency_second_absent;  // the L1I model held neither the second line nor a buffer copy
  bit pdr_second_absent;
  int pdr_value;
  bit pdr_pending_long;
  string pdr_line_reason[2];
  string pdr_window_reason[2];
  string pdr_other_reason;

  // TARGET 1 FROM PREDECODE CORRECTIONS
  bit pdr_open;
  bit pdr_ready_window;
  bit pdr_drained;  // buffer and decode port empty in some cycle before the target's D2
  longint unsigned pdr_start;
  longint unsigned pdr_target;
  int pdr_idx;
  string pdr_reason;
  int pdr_last_ptr = -1;
  longint unsigned pdr_last_cycle;
  longint unsigned pdr_last_serial;
  int run_idx = -1;  // entry of the latest lane taken by decode, and its lanes so far
  int run_lanes = 0;
  longint unsigned pdr_count = 0;
  longint unsigned pdr_measured = 0;
  longint unsigned pdr_qualified = 0;
  longint unsigned pdr_long = 0;  // corrected blocks of more than 8 lanes
  longint unsigned pdr_long_qualified = 0;
  longint unsigned pdr_repeats = 0;
  int pdr_worst = 0;
  longint unsigned pdr_over = 0;
  longint unsigned pdr_histogram[16];
  int pdr_unqualified[string];
  string pdr_examples[$];
  longint unsigned pdr_lines[2];
  longint unsigned pdr_vpns[2];
  bit pdr_translated;
  longint unsigned saved_lines[2];
  longint unsigned saved_vpns[2];
  bit saved_translated;
  longint unsigned saved_start;

  // TARGET 1 AFTER A P2 OVERRIDE INTO THE FIRST LINE
  // Index 0 counts backend redirects and index 1 predecode corrections.
  longint unsigned moved_seen[2] = '{0, 0};
  longint unsigned moved_qualified[2] = '{0, 0};
  int moved_worst = 0;
  longint unsigned moved_histogram[16];

  // TARGET 2 MEASUREMENT
  longint unsigned taken_seen = 0;
  longint unsigned taken_window_first = 0;
  longint unsigned taken_window_last = 0;
  longint unsigned taken_window_count = 0;
  longint unsigned window_redirects = 0;
  int unsigned taken_warmup = 0;
  int unsigned taken_window = 0;

  // REFERENCE SOURCE
  function automatic int load_trace(string path);
    int fd;
    string line;
    string kind;
    record_t record;
    int priv;
    longint unsigned pc;
    longint unsigned value;
    logic [31:0] bits;
    int cause;
    longint unsigned tval;
    longint unsigned handler;
    string bits_text;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(line, fd)) begin
      if (line.len() < 3) continue;
      case (line[0])
        "I": begin
          if ($sscanf(line, "%s %d %h %s", kind, priv, pc, bits_text) != 4) begin
            $fclose(fd);
            return -records.size() - 2;
          end
          void'($sscanf(bits_text, "%h", bits));
          record = '{default: 0};
          record.priv = priv[1:0];
          record.pc = pc;
          record.bits = bits;
          record.length = bits_text.len() == 4 ? 2 : 4;
          records.push_back(record);
        end
        "X": begin
          if ($sscanf(line, "%s %d %h %s %h %h %h", kind, priv, pc, bits_text, cause, tval,
                      handler) != 7) begin
            $fclose(fd);
            return -records.size() - 2;
          end
          void'($sscanf(bits_text, "%h", bits));
          record = '{default: 0};
          record.exception = 1;
          record.priv = priv[1:0];
          record.pc = pc;
          record.bits = bits;
          record.length = bits_text.len() == 4 ? 2 : 4;
          record.cause = cause;
          record.tval = tval;
          record.handler = handler;
          records.push_back(record);
        end
        "P": begin
          if ($sscanf(line, "%s %d", kind, priv) != 2 || records.size() == 0) begin
            $fclose(fd);
            return -records.size() - 2;
          end
          records[$].set_priv = 1;
          records[$].new_priv = priv[1:0];
        end
        "S": begin
          if ($sscanf(line, "%s %h", kind, value) != 2 || records.size() == 0) begin
            $fclose(fd);
            return -records.size() - 2;
          end
          records[$].set_satp = 1;
          records[$].new_satp = value;
        end
        default: begin
          $fclose(fd);
          return -records.size() - 2;
        end
      endcase
    end
    $fclose(fd);
    return records.size();
  endfunction

  // Next record of a directed program: straight-line code, jumps and always-taken
  // branches, read from memory through the current translation.
  function automatic void synth_append();
    record_t record;
    translation_t translation;
    logic [31:0] bits;
    logic [12:0] branch_offset;
    record = '{default: 0};
    record.pc = synth_pc;
    record.priv = csr_priv;
    translation = translate(synth_pc, csr_satp, csr_priv);
    bits = {mem_read16(translation.paddr + 2), mem_read16(translation.paddr)};
    record.length = bits[1:0] == 2'b11 ? 4 : 2;
    record.bits = record.length == 2 ? {16'd0, bits[15:0]} : bits;
    records.push_back(record);
    if (record.length == 4 && bits[6:0] == 7'b1101111) synth_pc = synth_pc + jal_offset(bits);
    else if (record.length == 4 && bits[6:0] == 7'b1100011 && bits[24:12] == 0) begin
      branch_offset = {bits[31], bits[7], bits[30:25], bits[11:8], 1'b0};
      synth_pc = synth_pc + longint'(signed'({{51{branch_offset[12]}}, branch_offset}));
    end else synth_pc = synth_pc + record.length;
  endfunction

  function automatic bit have_record(longint unsigned index);
    if (synthetic) while (records.size() <= index) synth_append();
    return index < records.size();
  endfunction

  // Bits of a directed program are read again when they retire, because the test may
  // have rewritten the code or its mapping since the record was made.
  function automatic void refresh_record(longint unsigned index);
    translation_t translation;
    logic [31:0] bits;
    if (!synthetic) return;
    translation = translate(records[index].pc, csr_satp, csr_priv);
    bits = {mem_read16(translation.paddr + 2), mem_read16(translation.paddr)};
    records[index].bits = records[index].length == 2 ? {16'd0, bits[15:0]} : bits;
  endfunction

  // HELPERS
  function automatic lane_t get_lane(int i);
    lane_t lane;
    lane.pc = m_dec_pc[64*i+:64];
    lane.inst = m_dec_inst[32*i+:32];
    lane.rvc = m_dec_rvc[i];
    lane.raw = m_dec_raw[16*i+:16];
    lane.idx = int'(m_dec_ftq_idx[FTQ_IDX_W*i+:FTQ_IDX_W]);
    lane.offset = int'(m_dec_offset[4*i+:4]);
    lane.cfi = int'(m_dec_cfi[3*i+:3]);
    lane.pred_taken = m_dec_pred_taken[i];
    lane.pred_target = m_dec_pred_target[64*i+:64];
    lane.fault = int'(m_dec_fault[2*i+:2]);
    lane.fault_upper = m_dec_fault_upper[i];
    return lane;
  endfunction

  function automatic string lane_text(lane_t lane);
    if (lane.fault != 0)
      return $sformatf("pc %h fault %0d upper %0d idx %0d off %0d", lane.pc, lane.fault,
                       lane.fault_upper, lane.idx, lane.offset);
    return $sformatf("pc %h %s %h idx %0d off %0d cfi %0d taken %0d target %h", lane.pc,
                     lane.rvc ? "rvc" : "inst", lane.rvc ? {16'd0, lane.raw} : lane.inst,
                     lane.idx, lane.offset, lane.cfi, lane.pred_taken, lane.pred_target);
  endfunction

  function automatic bit same_lane(lane_t a, lane_t b);
    return a.pc == b.pc && a.inst == b.inst && a.rvc == b.rvc && (!a.rvc || a.raw == b.raw)
        && a.idx == b.idx && a.offset == b.offset && a.cfi == b.cfi
        && a.pred_taken == b.pred_taken && (!a.pred_taken || a.pred_target == b.pred_target)
        && a.fault == b.fault && a.fault_upper == b.fault_upper;
  endfunction

  function automatic int next_idx(int idx);
    return (idx + 1) % FTQ_ENTRIES;
  endfunction

  function automatic longint unsigned physical(longint unsigned vaddr);
    translation_t translation;
    translation = translate(vaddr, csr_satp, csr_priv);
    return translation.paddr;
  endfunction

  function automatic logic [3:0] resolved_kind(record_t record, longint unsigned next_pc);
    logic [31:0] inst;
    inst = record.length == 2 ? rvc_expand(record.bits[15:0]) : record.bits;
    case (cfi_type(inst))
      CFI_BRANCH: return next_pc != record.pc + record.length ? KIND_BRANCH_T : KIND_BRANCH_NT;
      CFI_JUMP: return KIND_JUMP;
      CFI_CALL: return KIND_CALL;
      CFI_IJUMP: return KIND_IJUMP;
      CFI_ICALL: return KIND_ICALL;
      CFI_RET: return KIND_RET;
      CFI_RETCALL: return KIND_RETCALL;
      default: return KIND_REFETCH;
    endcase
  endfunction

  function automatic void dump_history();
    $display("recent decode lanes, oldest first:");
    foreach (history[i]) $display("  %s", lane_text(history[i]));
    if (have_record(position))
      $display("next expected record: pc %h bits %h%s", records[position].pc,
               records[position].bits, records[position].exception ? " (exception)" : "");
    $display("live entries %0d, waiting %0d, redirect sent %0d, fence sent %0d", live.size(),
             waiting, redirect_sent, fence_sent);
  endfunction

  function automatic void lane_error(string message, lane_t lane);
    tb_error($sformatf("%s: %s", message, lane_text(lane)));
    if (stop_request) dump_history();
  endfunction

  // ACTIONS
  function automatic void schedule(action_t next);
    f2_keep = f2_redirect_pct != 0 && !next.older && !next.has_fence
        && random.chance(f2_twice_pct);
    waiting = 1;
    action = next;
    countdown = next.delay;
    fence_sent = 0;
    redirect_sent = 0;
    align_waiting = 0;
    align_wait = 0;
    set_wait = 0;
  endfunction

  function automatic action_t new_action(lane_t lane, logic [3:0] kind, longint unsigned target,
                                         string reason);
    action_t next;
    next = '{default: 0};
    next.idx = lane.idx;
    next.offset = lane.offset;
    next.kind = kind;
    next.target = target;
    next.delay = random.range(delay_min, delay_max);
    next.fence_gap = random.chance(fence_same_cycle_pct) ? 0 : random.range(1, 4);
    next.reason = reason;
    return next;
  endfunction

  // Self-modifying code: rewrite the whole loop, so that any line that survives the
  // fence.i shows up as old code, including the lines whose misses are in flight.
  function automatic void rewrite_code();
    tb_synth_pkg::next_generation();
    for (longint unsigned line = tb_synth_pkg::LOOP_BASE;
         line < tb_synth_pkg::LOOP_BASE + tb_synth_pkg::LOOP_BYTES; line += 64)
      tb_synth_pkg::rewrite_line(line);
  endfunction

  // A program that rewrites its own code: when a fence.i goes out, the image takes the bits
  // that the trace executes up to the next fence.i. Bursts requested before then carry the old
  // code, which fence.i allows.
  function automatic void apply_trace_code();
    if (synthetic || !code_from_trace) return;
    for (longint unsigned i = position; i < records.size(); i++) begin
      if (records[i].length == 4 && (records[i].bits & 32'h707f) == 32'h100f) break;
      if (records[i].exception) continue;
      if (records[i].length == 2) mem_write16(physical(records[i].pc), records[i].bits[15:0]);
      else begin
        mem_write16(physical(records[i].pc), records[i].bits[15:0]);
        mem_write16(physical(records[i].pc + 2), records[i].bits[31:16]);
      end
    end
  endfunction

  // CORRECT-PATH ENTRY TRACKING
  function automatic void note_entry(lane_t lane);
    if (live.size() != 0 && live[$].idx == lane.idx) return;
    if (live.size() != 0) begin
      live[$].complete = 1;
      if (lane.idx != next_idx(live[$].idx))
        lane_error($sformatf("FTQ index skips from %0d", live[$].idx), lane);
    end else if (oldest_known && lane.idx != oldest_idx) begin
      lane_error($sformatf("FTQ index is not the oldest live entry %0d", oldest_idx), lane);
    end
    if (live.size() >= FTQ_ENTRIES)
      lane_error($sformatf("more than %0d uncommitted entries", FTQ_ENTRIES), lane);
    live.push_back('{lane.idx, 0});
    if (!oldest_known) begin
      oldest_known = 1;
      oldest_idx = lane.idx;
    end
  endfunction

  // PREDICTED-PATH CONSISTENCY
  task automatic check_sequence(lane_t lane);
    longint unsigned start;
    longint unsigned predicted;
    int length;
    if (lane.rvc && lane.fault == 0 && lane.inst != rvc_expand(lane.raw))
      lane_error($sformatf("RVC expansion differs from %h", rvc_expand(lane.raw)), lane);
    if (lane.fault == 0 && lane.cfi != cfi_type(lane.inst))
      lane_error($sformatf("control-flow type differs from %0d", cfi_type(lane.inst)), lane);
    if (expect_start) begin
      if (lane.pc != expect_pc)
        lane_error($sformatf("first lane is not at %h", expect_pc), lane);
      if (expect_idx_valid && lane.idx != expect_idx)
        lane_error($sformatf("first lane is not in FTQ entry %0d", expect_idx), lane);
    end else if (sequence_valid) begin
      predicted = previous_lane.pred_taken ? previous_lane.pred_target
                : previous_lane.pc + (previous_lane.rvc ? 2 : 4);
      if (lane.pc != predicted)
        lane_error($sformatf("lane does not follow the predicted path at %h", predicted), lane);
      if (previous_lane.pred_taken && lane.idx != next_idx(previous_lane.idx))
        lane_error("lane after a predicted-taken exit is not in the next entry", lane);
      if (lane.idx != previous_lane.idx && lane.idx != next_idx(previous_lane.idx))
        lane_error($sformatf("FTQ index jumps from %0d", previous_lane.idx), lane);
    end
    if (lane.fault != 0) begin
      entry_open = 0;
      sequence_valid = 0;
    end else begin
      length = lane.rvc ? 2 : 4;
      start = lane.pc + length - 2 - 2 * lane.offset;
      if (entry_open && lane.idx == entry_idx && !expect_start) begin
        if (start != entry_start || lane.offset <= entry_offset)
          lane_error($sformatf("offset inconsistent with entry start %h", entry_start), lane);
      end else begin
        if (expect_start || (sequence_valid && previous_lane.pred_taken)) begin
          if (start != lane.pc)
            lane_error("first lane of a target block does not start its entry", lane);
        end else if (!(start == lane.pc || (length == 4 && lane.offset == 0))) begin
          lane_error("first lane of an entry has an impossible offset", lane);
        end
        if (entry_open && sequence_valid && !previous_lane.pred_taken && !expect_start
            && start - entry_start > 32)
          lane_error($sformatf("entry at %h covers more than 32 bytes", entry_start), lane);
        entry_open = 1;
        entry_idx = lane.idx;
        entry_start = start;
      end
      entry_offset = lane.offset;
      sequence_valid = 1;
    end
    previous_lane = lane;
    expect_start = 0;
  endtask

  // CORRECT-PATH CHECK
  task automatic retire_lane(lane_t lane);
    record_t record;
    logic [31:0] expected;
    longint unsigned next_pc;
    longint unsigned predicted;
    action_t next;
    bit fetch_fault;
    bit last;
    int expected_fault;
    longint unsigned first_line;
    longint unsigned second_line;
    if (!have_record(position)) begin
      lane_error("lane after the end of the trace", lane);
      return;
    end
    refresh_record(position);
    record = records[position];
    if (lane.pc != record.pc) begin
      lane_error($sformatf("expected pc %h", record.pc), lane);
      return;
    end
    fetch_fault = record.exception && (record.cause == 1 || record.cause == 12);

    // fault lanes
    if (lane.fault != 0) begin
      note_entry(lane);
      if (fetch_fault) begin
        expected_fault = record.cause == 12 ? 1 : 2;
        if (lane.fault != expected_fault || lane.fault_upper != (record.tval != record.pc))
          lane_error($sformatf("expected fault %0d upper %0d", expected_fault,
                               record.tval != record.pc), lane);
        taken.push_back('{position, lane.idx, lane.offset});
        position++;
        next = new_action(lane, KIND_EXCEPT, record.handler, "fetch fault");
        next.set_priv = record.set_priv;
        next.new_priv = record.new_priv;
        schedule(next);
        return;
      end
      first_line = physical(record.pc) >> 6;
      second_line = physical(record.pc + record.length - 1) >> 6;
      if (lane.fault == 2 && (line_failed.exists(first_line) || line_failed.exists(second_line)))
      begin
        // an injected L2 error: the handler returns to the same instruction
        transient_faults++;
        schedule(new_action(lane, KIND_EXCEPT, record.pc, "retry after an L2 error"));
        return;
      end
      lane_error($sformatf("unexpected fault, trace has bits %h", record.bits), lane);
      return;
    end
    if (fetch_fault) begin
      lane_error($sformatf("expected a fetch fault with cause %0d", record.cause), lane);
      return;
    end

    // instruction bits
    if (record.length == 2) begin
      expected = rvc_expand(record.bits[15:0]);
      if (!lane.rvc || lane.raw != record.bits[15:0] || lane.inst != expected)
        lane_error($sformatf("expected rvc %h expanded to %h", record.bits[15:0], expected), lane);
    end else begin
      expected = record.bits;
      if (lane.rvc || lane.inst != expected)
        lane_error($sformatf("expected inst %h", expected), lane);
    end
    if (lane.cfi != cfi_type(expected))
      lane_error($sformatf("expected control-flow type %0d", cfi_type(expected)), lane);
    note_entry(lane);
    taken.push_back('{position, lane.idx, lane.offset});
    position++;
    retired++;
    if ((record.length == 4 && record.bits[6:0] == 7'b1100011) ||
        (record.length == 2 && record.bits[1:0] == 2'b01 && record.bits[15:14] == 2'b11))
      conditional_retired++;

    last = !have_record(position) || (max_instr != 0 && retired >= max_instr);
    if (last) begin
      done <= 1;
      finished = 1;
      return;
    end
    next_pc = records[position].pc;

    // target 2 window
    if (next_pc != record.pc + record.length) begin
      taken_seen++;
      if (taken_window != 0 && taken_seen > taken_warmup
          && taken_window_count < taken_window) begin
        if (taken_window_count == 0) taken_window_first = cycle;
        taken_window_last = cycle;
        taken_window_count++;
      end
    end

    // what the backend does after this instruction
    if (record.exception) begin
      next = new_action(lane, KIND_EXCEPT, record.handler, "exception");
    end else if (record.bits == 32'h3020_0073 || record.bits == 32'h1020_0073) begin
      next = new_action(lane, KIND_EXCEPT, next_pc, "trap return");
    end else if (record.length == 4 && record.bits[6:0] == 7'b0001111
                 && record.bits[14:12] == 3'b001) begin
      next = new_action(lane, KIND_REFETCH, next_pc, "fence.i");
      next.has_fence = 1;
      next.fence_kind = 0;
    end else if (record.length == 4 && (record.bits & 32'hfe00_7fff) == 32'h1200_0073) begin
      // the trace has no register values, so the model flushes every translation
      next = new_action(lane, KIND_REFETCH, next_pc, "sfence.vma");
      next.has_fence = 1;
      next.fence_kind = 1;
    end else if (record.set_satp || record.set_priv || longint'(position - 1) == pmp_record) begin
      next = new_action(lane, KIND_REFETCH, next_pc, "CSR write");
    end else begin
      predicted = lane.pred_taken ? lane.pred_target : lane.pc + record.length;
      if (lane.pred_taken && cfi_type(expected) == CFI_NONE) taken_not_cfi++;
      count_prediction(cfi_type(expected), predicted != next_pc, lane.pred_taken);
      if (predicted != next_pc) begin
        next = new_action(lane, resolved_kind(record, next_pc), next_pc, "misprediction");
      end else if (smc_done < smc_count && retired > smc_after && axi_outstanding > 0
                   && random.chance(smc_pct)) begin
        next = new_action(lane, KIND_REFETCH, next_pc, "self-modifying code");
        next.has_fence = 1;
        next.fence_kind = 0;
        next.delay = 0;
        next.rewrite = 1;
        if (fence_set_lines == 0) rewrite_code();
        smc_done++;
      end else if (remap_done < remap_count && random.chance(tlb_busy ? 50 : 1)) begin
        next = remap_action(lane, next_pc);
        remap_done++;
      end else if (fill_set_pct != 0 && synthetic && random.chance(fill_set_pct)) begin
        next = new_action(lane, KIND_EXCEPT, next_pc, "redirect on an L1I fill");
        next.fill_set = 1;
      end else if (except_pct != 0 && synthetic && record.pc + 64 <= except_target
                   && cfi_type(expected) == CFI_NONE && random.chance(except_pct)) begin
        next = new_action(lane, KIND_EXCEPT, except_pick(), "exception");
        if (except_sfence != 0) begin
          next.has_fence = 1;
          next.fence_kind = 1;
          next.fence_vaddr = except_sfence;
          next.fence_vaddr_valid = 1;
        end
        restart_synthetic(next.target);
      end else if (refetch_pct != 0 && random.chance(refetch_pct)) begin
        next = new_action(lane, resolved_kind(record, next_pc), next_pc, "refetch");
      end else begin
        return;
      end
    end
    next.set_priv = record.set_priv;
    next.new_priv = record.new_priv;
    next.set_satp = record.set_satp;
    next.new_satp = record.new_satp;
    next.set_pmp = longint'(position - 1) == pmp_record;
    schedule(next);
  endtask

  function automatic void count_prediction(int cfi, bit missed, bit taken);
    case (cfi)
      CFI_BRANCH: begin
        branches++;
        if (missed) branch_misses++;
      end
      CFI_IJUMP, CFI_ICALL: begin
        indirects++;
        if (missed) indirect_misses++;
      end
      CFI_RET, CFI_RETCALL: begin
        returns++;
        if (missed) return_misses++;
        if (missed && taken) return_stack_misses++;
      end
      default: ;
    endcase
  endfunction

  // Remaps the page being walked, or a random page of the loop, then sfence.vma.
  function automatic action_t remap_action(lane_t lane, longint unsigned next_pc);
    action_t next;
    longint unsigned vpn;
    longint unsigned first;
    int flavour;
    first = tb_synth_pkg::LOOP_BASE >> 12;
    vpn = tlb_busy ? tlb_walk_vpn : first + random.range(0, 31);
    if (vpn < first || vpn >= first + 32) vpn = first + random.range(0, 31);
    tb_synth_pkg::remap_page(vpn);
    next = new_action(lane, KIND_REFETCH, next_pc, "remap and sfence.vma");
    next.delay = 0;
    next.has_fence = 1;
    next.fence_kind = 1;
    flavour = random.range(0, 3);
    next.fence_vaddr = vpn << 12 | random.range(0, 4095);
    next.fence_vaddr_valid = flavour[0];
    next.fence_asid = tb_synth_pkg::ASID;
    next.fence_asid_valid = flavour[1];
    return next;
  endfunction

  // BUNDLE
  task automatic take_bundle();
    lane_t lane;
    bit gap;
    int count;
    bundles++;
    gap = 0;
    count = 0;
    for (int i = 0; i < 8; i++) begin
      if (!m_dec_lane_valid[i]) begin
        gap = 1;
        continue;
      end
      if (gap) tb_error($sformatf("decode lane %0d valid after an invalid lane", i));
      count++;
      lane = get_lane(i);
      lanes_seen++;
      history.push_back(lane);
      if (history.size() > HISTORY) void'(history.pop_front());
      if (verbose) $display("@%0d lane %0d %s%s", cycle, i, lane_text(lane),
                            waiting ? " (wrong path)" : "");
      check_sequence(lane);
      check_except_loop(lane);
      if (waiting) wrong_path_lanes++;
      else retire_lane(lane);
      if (stop_request || finished) return;
    end
    if (count == 0) tb_error("decode bundle with no valid lane");
  endtask

  // MEASUREMENT AT A REDIRECT
  longint unsigned latency_lines[2];
  longint unsigned latency_vpns[2];
  bit latency_translated;

  string block_line_reason[2];
  string window_line_reason[2];

  // Whether each line of the 32 bytes from the target hits in the L1I (or in variant B the
  // prefetch buffer, which bursts of the prefetch class fill) and its page in the ITLB, from
  // what the ports showed. Only the lines up to the block's exit count, once it is known.
  function automatic void block_misses(longint unsigned target);
    latency_lines[0] = physical(target) >> 6;
    latency_lines[1] = physical(target + 31) >> 6;
    latency_vpns[0] = (target >> 12) & 64'hf_ffff_ffff;
    latency_vpns[1] = ((target + 31) >> 12) & 64'hf_ffff_ffff;
    latency_translated = csr_priv != 2'd3 && csr_satp[63:60] != 0;
    for (int i = 0; i < 2; i++) begin
      block_line_reason[i] = "";
      if (line_outstanding.exists(latency_lines[i]) && line_outstanding[latency_lines[i]] > 0)
        block_line_reason[i] = "line in flight";
      else if (!line_resident.exists(latency_lines[i]))
        block_line_reason[i] = "line not filled since the last fence";
      // the fill still has to pass the beat buffer and the macro write
      else if (line_resident[latency_lines[i]] + FILL_SETTLE > latency_start)
        block_line_reason[i] = "line filled just before the redirect";
      else if (latency_translated && !(page_walked.exists(page_key(0, latency_vpns[i]))
          || page_walked.exists(page_key(1, latency_vpns[i]))
          || page_walked.exists(page_key(2, latency_vpns[i]))
          || page_walked.exists(page_key(3, latency_vpns[i]))))
        block_line_reason[i] = "page not walked since the last fence";
    end
  endfunction

  // A line or page requested after the redirect shows that the block missed after all.
  function automatic void window_misses();
    for (int i = 0; i < 2; i++) begin
      window_line_reason[i] = "";
      if (line_last_ar.exists(latency_lines[i]) && line_last_ar[latency_lines[i]] >= latency_start)
        window_line_reason[i] = "line requested again";
      else if (line_first_arvalid.exists(latency_lines[i])
          && line_first_arvalid[latency_lines[i]] >= latency_start)
        window_line_reason[i] = "line requested again";
      else if (latency_translated && page_last_request.exists(page_key(0, latency_vpns[i]))
          && page_last_request[page_key(0, latency_vpns[i])] >= latency_start)
        window_line_reason[i] = "page walked again";
    end
  endfunction

  function automatic string used_lines_reason(exit_t e, string line_reason[2],
                                              string window_reason[2]);
    for (int i = 0; i < lines_used(e); i++) if (line_reason[i] != "") return line_reason[i];
    for (int i = 0; i < lines_used(e); i++) if (window_reason[i] != "") return window_reason[i];
    return "";
  endfunction

  // The bound L1I model stands in for the ports here, because they do not show an eviction
  function automatic bit model_holds(longint unsigned vaddr, longint unsigned line);
`ifdef TB_SELFTEST
    return 1;
`else
    int set;
    set = int'((vaddr >> 6) & 255);
    for (int way = 0; way < 4; way++)
      if (tb_top.dut.u_icache.u_tlm_icache.valid_array[set][way]
          && tb_top.dut.u_icache.u_tlm_icache.tag_array[set][way] == (line >> 6))
        return 1;
    for (int entry = 0; entry < 16; entry++)
      if (tb_top.dut.u_icache.u_tlm_icache.buffer[entry].valid
          && tb_top.dut.u_icache.u_tlm_icache.buffer[entry].line == line)
        return 1;
    return 0;
`endif
  endfunction

  // A block across two lines whose second line was missing at its lookup, whose exit P2 moved
  // into the first line in cycle 2, and whose lanes end it in that line
  function automatic bit exit_moved(longint unsigned start, exit_t e, longint unsigned lines[2],
                                    bit second_absent);
    return lines[0] != lines[1] && second_absent && e.known && lines_used(e) == 1
        && tb_override_pkg::exit_moved.exists(start);
  endfunction

  function automatic void count_moved(int source, bit qualified, int latency);
    moved_seen[source]++;
    if (!qualified) return;
    moved_qualified[source]++;
    moved_histogram[latency > 15 ? 15 : latency]++;
    if (latency > moved_worst) moved_worst = latency;
  endfunction

  task automatic open_measurements(longint unsigned target);
    longint unsigned line;
    if (latency_pending) finish_latency();
    latency_open = 1;
    latency_start = cycle;
    latency_target = target;
    block_misses(target);
    latency_line_reason = block_line_reason;
    latency_second_absent = 0;
    latency_exit = exit_open(next_idx(int'(s_redirect_idx)), target);
    line = physical(target) >> 6;
    // A line whose bursts were all requested before the last fence.i has only a stale miss,
    // which the demand re-arms, so target 4 is measured for it too.
    t4_stale = line_outstanding.exists(line) && line_outstanding[line] > 0
        && line_ar_epoch.exists(line) && line_ar_epoch[line] != axi_epoch;
    t4_open = !line_resident.exists(line)
        && !(line_outstanding.exists(line) && line_outstanding[line] > 0 && !t4_stale)
        && (csr_priv == 2'd3 || csr_satp[63:60] == 0
            || page_walked.exists(page_key(0, (target >> 12) & 64'hf_ffff_ffff)));
    t4_start = cycle;
    t4_full = prefetch_mshrs >= prefetch_cap;
    t4_line = line;
    t4_target = target;
    t4_blocked = ar_blocked_cycles;
  endtask

  // The first bundle gives the latency, and the block's exit, from this bundle or a later
  // one, the lines that decide whether it counts.
  task automatic close_latency();
    latency_value = int'(cycle - latency_start);
    latency_open = 0;
    latency_count++;
    window_misses();
    latency_window_reason = window_line_reason;
    latency_other_reason = m_dec_ready_window ? "" : "decode ready low after the redirect";
    latency_pending = 1;
    check_except();
    track_latency_exit();
  endtask

  task automatic track_latency_exit();
    if (!latency_pending) return;
    latency_exit = exit_bundle(latency_exit);
    if (latency_exit.known || !latency_exit.active) finish_latency();
  endtask

  task automatic finish_latency();
    int latency;
    latency = latency_value;
    latency_pending = 0;
    latency_reason = latency_other_reason;
    if (latency_reason == "")
      latency_reason = used_lines_reason(latency_exit, latency_line_reason, latency_window_reason);
    if (exit_moved(latency_start, latency_exit, latency_lines, latency_second_absent))
      count_moved(0, latency_reason == "", latency);
    tb_override_pkg::exit_moved.delete(latency_start);
    if (latency_reason != "") begin
      if (!unqualified.exists(latency_reason)) unqualified[latency_reason] = 0;
      unqualified[latency_reason]++;
      if (unqualified_examples.size() < 8)
        unqualified_examples.push_back($sformatf("target %h took %0d cycles (%s)",
                                                 latency_target, latency, latency_reason));
      return;
    end
    latency_qualified++;
    offset_seen[int'(latency_target[5:1])] = 1;
    if (latency_target[11:0] == 12'hffe) page_end_seen = 1;
    latency_histogram[latency > 15 ? 15 : latency]++;
    if (latency > latency_worst) latency_worst = latency;
    if (latency > 5) begin
      latency_over++;
      tb_error($sformatf("target 1: redirect to %h hit in the L1I and ITLB and took %0d cycles",
                         latency_target, latency));
    end
  endtask

  // A correction in cycle 0 reads its target in cycle 0, as a backend redirect does, so the
  // target's first lane must be on the decode port by cycle 5. Older lanes still in the buffer
  // go first, so the bound applies only when the buffer and decode port ran empty before the
  // target reached D2 (cycles 1 to 4).
  task automatic open_correction();
    pdr_count++;
    if (pdr_last_ptr == tb_pdr_pkg::ptr && redirect_serial == pdr_last_serial
        && cycle - pdr_last_cycle < 32)
      begin
        pdr_repeats++;
        tb_error($sformatf("predecode correction of entry %0d taken twice, in cycles %0d and %0d",
                           tb_pdr_pkg::ptr % FTQ_ENTRIES, pdr_last_cycle, cycle));
      end
    pdr_last_ptr = tb_pdr_pkg::ptr;
    pdr_last_cycle = cycle;
    pdr_last_serial = redirect_serial;
    if (pdr_open) close_correction(-1, 0, "next correction before the target");
    if (pdr_pending) finish_correction();
    pdr_open = 1;
    pdr_start = cycle;
    pdr_target = tb_pdr_pkg::target;
    pdr_idx = tb_pdr_pkg::ptr % FTQ_ENTRIES;
    pdr_ready_window = 1;
    pdr_drained = 0;
    save_latency();
    latency_start = cycle;
    pdr_reason = waiting || fence_idle ? "on a wrong path" : "";
    block_misses(pdr_target);
    pdr_line_reason = block_line_reason;
    pdr_second_absent = 0;
    pdr_lines = latency_lines;
    pdr_vpns = latency_vpns;
    pdr_translated = latency_translated;
    restore_latency();
  endtask

  // The line checks share their state with the measurement of backend redirects
  function automatic void save_latency();
    saved_lines = latency_lines;
    saved_vpns = latency_vpns;
    saved_translated = latency_translated;
    saved_start = latency_start;
  endfunction

  function automatic void restore_latency();
    latency_lines = saved_lines;
    latency_vpns = saved_vpns;
    latency_translated = saved_translated;
    latency_start = saved_start;
  endfunction

  task automatic close_correction(int latency, bit long_block, string reason);
    pdr_open = 0;
    pdr_measured++;
    if (long_block) pdr_long++;
    if (reason == "") reason = pdr_reason;
    if (reason == "" && latency >= 0) begin
      save_latency();
      latency_start = pdr_start;
      latency_lines = pdr_lines;
      latency_vpns = pdr_vpns;
      latency_translated = pdr_translated;
      window_misses();
      pdr_window_reason = window_line_reason;
      restore_latency();
    end
    if (reason == "" && !pdr_ready_window) reason = "decode ready low after the correction";
    if (reason == "" && !pdr_drained) reason = "older lanes in the buffer";
    if (reason != "") begin
      if (!pdr_unqualified.exists(reason)) pdr_unqualified[reason] = 0;
      pdr_unqualified[reason]++;
      return;
    end
    pdr_pending = 1;
    pdr_value = latency;
    pdr_pending_long = long_block;
    pdr_exit = exit_bundle(pdr_exit);
    if (pdr_exit.known || !pdr_exit.active) finish_correction();
  endtask

  task automatic finish_correction();
    string reason;
    int latency;
    bit long_block;
    pdr_pending = 0;
    latency = pdr_value;
    long_block = pdr_pending_long;
    reason = used_lines_reason(pdr_exit, pdr_line_reason, pdr_window_reason);
    if (exit_moved(pdr_start, pdr_exit, pdr_lines, pdr_second_absent))
      count_moved(1, reason == "", latency);
    tb_override_pkg::exit_moved.delete(pdr_start);
    if (reason != "") begin
      if (!pdr_unqualified.exists(reason)) pdr_unqualified[reason] = 0;
      pdr_unqualified[reason]++;
      return;
    end
    pdr_qualified++;
    if (long_block) pdr_long_qualified++;
    pdr_histogram[latency > 15 ? 15 : latency]++;
    if (latency > pdr_worst) pdr_worst = latency;
    if (latency > 5) begin
      pdr_over++;
      if (pdr_examples.size() < 8)
        pdr_examples.push_back($sformatf("correction of entry %0d to %h in cycle %0d took %0d cycles",
                                         (pdr_idx + FTQ_ENTRIES - 1) % FTQ_ENTRIES, pdr_target,
                                         pdr_start, latency));
      tb_error($sformatf("target 1: predecode correction to %h hit in the L1I and ITLB and took %0d cycles",
                         pdr_target, latency));
    end
  endtask

  task automatic track_correction(bit redirect_accepted, bit fence_accepted);
    int last_idx;
    int last_lanes;
    lane_t lane;
    if (pdr_open) begin
      longint unsigned age = cycle - pdr_start;
      if (age >= 1 && age <= 4 && tb_pdr_pkg::ibuf_empty) pdr_drained = 1;
      last_idx = run_idx;
      last_lanes = run_lanes;
      if (m_dec_valid)
        for (int i = 0; i < 8 && pdr_open; i++) begin
          if (!m_dec_lane_valid[i]) break;
          lane = get_lane(i);
          if (lane.pc == pdr_target && lane.idx == pdr_idx) begin
            close_correction(int'(age), last_idx == (pdr_idx + FTQ_ENTRIES - 1) % FTQ_ENTRIES
                             && last_lanes > 8, "");
          end else if (lane.idx == last_idx) begin
            last_lanes++;
          end else begin
            last_idx = lane.idx;
            last_lanes = 1;
          end
        end
      if (pdr_open && !m_dec_ready) pdr_ready_window = 0;
      if (pdr_open && (redirect_accepted || fence_accepted))
        close_correction(-1, 0, "backend redirect or fence before the target");
      if (pdr_open && age > 64) close_correction(-1, 0, "target not delivered within 64 cycles");
    end

    // lane runs of the entries taken by decode
    if (m_dec_valid && m_dec_ready)
      for (int i = 0; i < 8; i++) begin
        if (!m_dec_lane_valid[i]) break;
        lane = get_lane(i);
        if (lane.idx == run_idx) run_lanes++;
        else begin
          run_idx = lane.idx;
          run_lanes = 1;
        end
      end

    // The entry after the corrected one holds the target
    if (pdr_pending) begin
      pdr_exit = exit_bundle(pdr_exit);
      if (pdr_exit.known || !pdr_exit.active || redirect_accepted || fence_accepted)
        finish_correction();
    end
    if (tb_pdr_pkg::accepted && !redirect_accepted && !fence_accepted) begin
      open_correction();
      pdr_idx = (pdr_idx + 1) % FTQ_ENTRIES;
      pdr_exit = exit_open(pdr_idx, pdr_target);
    end
  endtask

  task automatic track_t4();
    int latency;
    longint unsigned blocked;
    if (!t4_open) return;
    if (prefetch_mshrs >= prefetch_cap) t4_full = 1;
    if (line_first_arvalid.exists(t4_line) && line_first_arvalid[t4_line] >= t4_start) begin
      blocked = line_blocked_snapshot[t4_line] - t4_blocked;
      latency = int'(line_first_arvalid[t4_line] - t4_start - blocked);
      t4_open = 0;
      t4_count++;
      t4_blocked_total += blocked;
      t4_histogram[latency > 15 ? 15 : latency]++;
      if (latency > t4_worst) t4_worst = latency;
      if (t4_stale) begin
        t4_stale_count++;
        if (latency > t4_stale_worst) t4_stale_worst = latency;
      end
      if (t4_full) begin
        t4_full_count++;
        if (latency > t4_full_worst) t4_full_worst = latency;
      end
      if (fill_note_start == t4_start && fill_note_cycle >= 0) begin
        t4_fill_count++;
        t4_fill_cycles[fill_note_cycle]++;
        if (latency > t4_fill_worst) t4_fill_worst = latency;
        if (fill_note_free) begin
          t4_fill_free++;
          if (latency > t4_fill_worst_free) t4_fill_worst_free = latency;
        end
        if (latency > 4 && t4_fill_examples.size() < 8)
          t4_fill_examples.push_back($sformatf("redirect at cycle %0d to %h, L1I valid-bit write in its set in cycle %0d, MSHR free %0d, ARVALID for line %h after %0d cycles",
                                               t4_start, t4_target, fill_note_cycle, fill_note_free,
                                               t4_line << 6, latency));
      end
      if (latency > 4 && t4_examples.size() < 8)
        t4_examples.push_back($sformatf("redirect at cycle %0d to %h, ARVALID for line %h after %0d cycles",
                                        t4_start, t4_target, t4_line << 6, latency));
    end else if (cycle > t4_start + 200) begin
      t4_open = 0;
      t4_missing++;
    end
  endtask

  function automatic longint unsigned except_pick();
    longint unsigned target;
    target = except_target;
    if (except_lines > 1) target += except_stride * (except_serial++ % except_lines);
    if (except_span > 1) target += 2 * longint'(random.range(0, int'(except_span) - 1));
    return target;
  endfunction

  // A directed program continues at a target that the backend picks itself.
  function automatic void restart_synthetic(longint unsigned target);
    while (records.size() > position) void'(records.pop_back());
    synth_pc = target;
  endfunction

  // REDIRECT ON AN L1I FILL
  // Called by tb_top at the falling edge of a cycle with an L1I valid-bit write to a set. The
  // redirect goes out in that cycle to a line of the set that is neither filled nor in flight,
  // so that its read holds the write back into cycle 1. Lines of the straight-line program only.
  function automatic bit raise_fill_redirect(int set);
    longint unsigned base;
    longint unsigned line;
    longint unsigned target;
    int rows;
    int first;
    bit found;
    base = tb_synth_pkg::STRAIGHT_BASE;
    rows = int'(tb_synth_pkg::STRAIGHT_BYTES / 64'h4000);
    first = random.range(0, rows - 1);
    found = 0;
    for (int k = 0; k < rows && !found; k++) begin
      line = base + 64'h4000 * ((first + k) % rows) + 64 * set;
      if (line + 128 > base + tb_synth_pkg::STRAIGHT_BYTES) continue;
      if (line_resident.exists(line >> 6) || line_resident.exists((line >> 6) + 1)) continue;
      if (line_outstanding.exists(line >> 6) && line_outstanding[line >> 6] > 0) continue;
      if (line_outstanding.exists((line >> 6) + 1) && line_outstanding[(line >> 6) + 1] > 0)
        continue;
      found = 1;
    end
    if (!found) return 0;
    target = line + 4 * random.range(0, 15);
    action.target = target;
    restart_synthetic(target);
    s_redirect_idx = FTQ_IDX_W'(action.idx);
    s_redirect_offset = 4'(action.offset);
    s_redirect_kind = action.kind;
    s_redirect_target = target;
    fill_redirect_now = 1;
    fill_redirect_armed = 0;
    fill_raised++;
    if (verbose)
      $display("@%0d redirect entry %0d offset %0d target %h raised on a fill of set %h", cycle,
               action.idx, action.offset, target, set);
    return 1;
  endfunction

  // TARGET 4 AFTER A FILL IN THE TARGET'S SET
  // tb_top notes, two cycles after each redirect, the first L1I valid-bit write in either set
  // of the target's 32 bytes in cycles 0 to 2 and whether an MSHR was free in cycle 2.
  function automatic void note_fill(longint unsigned start, int first_write, bit free);
    fill_note_start = start;
    fill_note_cycle = first_write;
    fill_note_free = free;
  endfunction

  // REDIRECTS TO A BLOCK THAT EXITS IN ITS FIRST LINE
  task automatic check_except();
    lane_t lane;
    longint unsigned line;
    longint unsigned vpn;
    if (except_target == 0 || latency_target != except_target || !m_dec_lane_valid[0]) return;
    lane = get_lane(0);
    if (lane.pc != except_target) return;
    except_count++;
    // a lane that a predecode correction of the block made taken was not predicted
    if (!lane.pred_taken || !latency_exit.active) return;
    except_taken++;
    if (!except_trained) except_trained_cycle = latency_start;
    except_trained = 1;
    if (except_forbid == 0) return;
    line = physical(except_forbid) >> 6;
    vpn = (except_forbid >> 12) & 64'hf_ffff_ffff;
    if (page_last_request.exists(page_key(0, vpn))
        && page_last_request[page_key(0, vpn)] >= latency_start) begin
      except_fetches++;
      tb_error($sformatf("redirect of cycle %0d to %h, whose first lane is predicted taken, requested a walk of %h in cycle %0d",
                         latency_start, except_target, except_forbid,
                         page_last_request[page_key(0, vpn)]));
    end else if ((line_last_ar.exists(line) && line_last_ar[line] >= latency_start)
                 || (line_first_arvalid.exists(line)
                     && line_first_arvalid[line] >= latency_start)) begin
      except_fetches++;
      tb_error($sformatf("redirect of cycle %0d to %h, whose first lane is predicted taken, presented an AR for %h in cycle %0d",
                         latency_start, except_target, except_forbid,
                         line_first_arvalid.exists(line) ? line_first_arvalid[line] : 0));
    end
  endtask

  // The block of the code below that holds the jump at except_target falls through to the
  // forbidden line until the predictor learns the jump, so that path fetches the line as well.
  function automatic void check_except_loop(lane_t lane);
    longint unsigned start;
    if (except_target == 0 || except_loop_trained || lane.pc != except_target || !lane.pred_taken
        || corrected_entries.exists(lane.idx))
      return;
    start = lane.pc + (lane.rvc ? 2 : 4) - 2 * longint'(lane.offset + 1);
    if (start == except_target) return;
    except_loop_trained = 1;
    except_loop_cycle = cycle;
  endfunction

  // Once both blocks that hold the jump predict it taken, nothing fetches or walks the
  // forbidden line
  function automatic void check_forbidden();
    longint unsigned line;
    longint unsigned vpn;
    longint unsigned since;
    if (!except_trained || !except_loop_trained || except_forbid == 0 || except_flagged) return;
    line = physical(except_forbid) >> 6;
    vpn = (except_forbid >> 12) & 64'hf_ffff_ffff;
    since = (except_trained_cycle > except_loop_cycle ? except_trained_cycle : except_loop_cycle) + 8;
    if ((line_first_arvalid.exists(line) && line_first_arvalid[line] > since)
        || (page_last_request.exists(page_key(0, vpn))
            && page_last_request[page_key(0, vpn)] > since)) begin
      except_flagged = 1;
      tb_error($sformatf("AR or L2 TLB request for %h after the block at %h was predicted to exit in its first line",
                         except_forbid, except_target));
    end
  endfunction

  // ALIGNED FENCE.I
  // Called by tb_top at the falling edge of a cycle in which F2 allocates an MSHR or starts a
  // move, so that the fence.i is accepted in that same cycle.
  function automatic void raise_aligned_fence();
    if (action.fence_kind == 0) apply_trace_code();
    s_fence_valid = 1;
    s_fence_kind = action.fence_kind;
    s_fence_vaddr = action.fence_vaddr;
    s_fence_vaddr_valid = action.fence_vaddr_valid;
    s_fence_asid = action.fence_asid;
    s_fence_asid_valid = action.fence_asid_valid;
    fence_sent = 1;
    countdown = action.fence_gap;
    align_waiting = 0;
    align_hits++;
    if (align_move) align_move_hits++;
  endfunction

  // RESET
  task automatic reset_state();
    finished = 0;
    done <= 0;
    waiting = 0;
    fence_sent = 0;
    fence_idle = 0;
    align_waiting = 0;
    align_wait = 0;
    set_wait = 0;
    redirect_sent = 0;
    live.delete();
    corrected_entries.delete();
    oldest_known = 0;
    sequence_valid = 0;
    expect_start = 1;
    expect_pc = boot_addr;
    expect_idx_valid = 0;
    entry_open = 0;
    hold_valid = 0;
    stall_left = 0;
    ready_hold_left = 0;
    commit_hold = 0;
    fill_quiet = 0;
    fill_release = -1;
    latency_open = 0;
    latency_pending = 0;
    pdr_open = 0;
    pdr_pending = 0;
    t4_open = 0;
    fill_redirect_armed = 0;
    fill_redirect_now = 0;
    f2_redirect_armed = 0;
    taken.delete();
    position = 0;
    pmp_applied = 0;
    if (synthetic) begin
      records.delete();
      synth_pc = boot_addr;
    end
  endtask

  function automatic void apply_pmp();
    for (int i = 0; i < 16; i++) begin
      csr_pmpcfg[8*i+:8] <= pmp_cfg[i];
      csr_pmpaddr[54*i+:54] <= pmp_addr[i];
    end
  endfunction

  function automatic void drive_reset_csrs();
    csr_priv <= synthetic ? tb_synth_pkg::start_priv : 2'd3;
    csr_satp <= synthetic ? tb_synth_pkg::start_satp : 64'd0;
    csr_pmpcfg <= 0;
    csr_pmpaddr <= 0;
    if (synthetic && tb_synth_pkg::translated) apply_pmp();
    for (int i = 0; i < 8; i++) begin
      csr_pma_base[44*i+:44] <= pma_base[i];
      csr_pma_limit[44*i+:44] <= pma_limit[i];
      csr_pma_attr[3*i+:3] <= pma_attr[i];
    end
    csr_boot_addr <= boot_addr;
  endfunction

  // SETUP
  initial begin
    string path;
    int count;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_instr=%d", max_instr));
    void'($value$plusargs("dec_ready_pct=%d", dec_ready_pct));
    void'($value$plusargs("dec_stall_permille=%d", dec_stall_permille));
    void'($value$plusargs("dec_ready_after_redirect=%d", dec_ready_after_redirect));
    void'($value$plusargs("commit_pct=%d", commit_pct));
    void'($value$plusargs("refetch_pct=%d", refetch_pct));
    void'($value$plusargs("delay_min=%d", delay_min));
    void'($value$plusargs("delay_max=%d", delay_max));
    void'($value$plusargs("ftq_fill=%d", ftq_fill_count));
    void'($value$plusargs("fence_same_cycle_pct=%d", fence_same_cycle_pct));
    void'($value$plusargs("smc=%d", smc_count));
    void'($value$plusargs("smc_pct=%d", smc_pct));
    void'($value$plusargs("smc_after=%d", smc_after));
    void'($value$plusargs("f2_redirect=%d", f2_redirect_pct));
    void'($value$plusargs("f2_wait_max=%d", f2_wait_max));
    void'($value$plusargs("f2_twice=%d", f2_twice_pct));
    if ($test$plusargs("fence_align")) fence_align = 1;
    void'($value$plusargs("fence_set_lines=%d", fence_set_lines));
    if ($test$plusargs("fence_window")) fence_window = 1;
    if ($test$plusargs("code_from_trace")) code_from_trace = 1;
    void'($value$plusargs("remap=%d", remap_count));
    void'($value$plusargs("fill_set=%d", fill_set_pct));
    void'($value$plusargs("fill_wait_max=%d", fill_wait_max));
    void'($value$plusargs("except_target=%h", except_target));
    void'($value$plusargs("except_pct=%d", except_pct));
    void'($value$plusargs("except_span=%d", except_span));
    void'($value$plusargs("except_lines=%d", except_lines));
    void'($value$plusargs("except_stride=%h", except_stride));
    void'($value$plusargs("except_sfence=%h", except_sfence));
    void'($value$plusargs("except_forbid=%h", except_forbid));
    void'($value$plusargs("taken_warmup=%d", taken_warmup));
    void'($value$plusargs("taken_window=%d", taken_window));
    if ($test$plusargs("verbose")) verbose = 1;
    random = new(seed, 3);
    done = 0;
    finished = 0;
    pmp_record = -1;
    synthetic = 0;
    if ($value$plusargs("synth=%s", program_name)) begin
      synthetic = 1;
      if (tb_synth_pkg::build(program_name, random) != 0)
        tb_error($sformatf("unknown directed program %s", program_name));
    end else if ($value$plusargs("program=%s", path)) begin
      program_name = path;
      count = mem_load_hex({path, ".hex"});
      if (count <= 0) tb_error($sformatf("cannot read the image %s.hex", path));
      if (config_load({path, ".cfg"}) < 1) tb_error($sformatf("cannot read %s.cfg", path));
      count = load_trace({path, ".trace"});
      if (count <= 0) tb_error($sformatf("cannot read the trace %s.trace (line %0d)", path, -count - 1));
      else if (records[0].pc != boot_addr) tb_error("the trace does not start at the boot address");
      pmp_record = -1;
      foreach (records[i])
        if (records[i].bits[6:0] == 7'b1110011 && records[i].bits[13:12] != 2'b00
            && records[i].bits[31:20] >= 12'h3a0 && records[i].bits[31:20] <= 12'h3ef)
          pmp_record = i;
    end else begin
      tb_error("neither +program nor +synth is given");
    end
    for (int i = 0; i < 10; i++) redirects[i] = 0;
    for (int i = 0; i < 16; i++) begin
      latency_histogram[i] = 0;
      pdr_histogram[i] = 0;
      moved_histogram[i] = 0;
      t4_histogram[i] = 0;
    end
    reset_state();
    redirect_valid_reg = 0;
    s_redirect_idx = 0;
    s_redirect_offset = 0;
    s_redirect_kind = 0;
    s_redirect_target = 0;
    s_commit_valid = 0;
    s_commit_idx = 0;
    s_fence_valid = 0;
    s_fence_kind = 0;
    s_fence_vaddr = 0;
    s_fence_asid = 0;
    s_fence_vaddr_valid = 0;
    s_fence_asid_valid = 0;
    m_dec_ready = 0;
    redirect_pending = 0;
  end

  // CYCLE
  always @(posedge clk) begin
    bit redirect_accepted;
    bit fence_accepted;
    bit commit_accepted;
    lane_t lane;
    if (rst) begin
      reset_state();
      redirect_valid_reg <= 0;
      s_commit_valid <= 0;
      s_fence_valid <= 0;
      m_dec_ready <= random.chance(dec_ready_pct);
      redirect_pending <= 0;
      drive_reset_csrs();
    end else if (finished || stop_request) begin
      // the run is over, so nothing more is offered to the IFU
      redirect_valid_reg <= 0;
      s_commit_valid <= 0;
      s_fence_valid <= 0;
      redirect_pending <= 0;
    end else begin
      presenting = 0;
      redirect_accepted = s_redirect_valid && s_redirect_ready;
      fence_accepted = s_fence_valid && s_fence_ready;
      commit_accepted = s_commit_valid && s_commit_ready;

      // ready rules
      if (!s_fence_ready) tb_error("s_fence_ready low outside reset");
      if (s_redirect_valid && oldest_known) begin
        if (s_redirect_ready != (live.size() == 0 || int'(s_redirect_idx) != (oldest_idx + FTQ_ENTRIES - 1) % FTQ_ENTRIES))
          tb_error($sformatf("s_redirect_ready %0d for entry %0d with oldest entry %0d",
                             s_redirect_ready, s_redirect_idx, oldest_idx));
      end else if (!s_redirect_valid && !s_redirect_ready && live.size() != 0
                   && !f2_redirect_armed) begin
        tb_error("s_redirect_ready low with no redirect naming the youngest entry");
      end

      // decode held until taken
      if (hold_valid) begin
        if (!m_dec_valid) tb_error("m_dec_valid dropped before m_dec_ready");
        else
          for (int i = 0; i < 8; i++) begin
            if (i >= held_count) begin
              if (m_dec_lane_valid[i]) tb_error("decode lanes changed before m_dec_ready");
            end else if (!m_dec_lane_valid[i] || !same_lane(get_lane(i), held_lanes[i])) begin
              tb_error($sformatf("decode lane %0d changed before m_dec_ready: %s", i,
                                 lane_text(held_lanes[i])));
            end
          end
      end
      hold_valid = m_dec_valid && !m_dec_ready && !redirect_accepted && !fence_accepted;
      held_count = 0;
      for (int i = 0; i < 8; i++)
        if (m_dec_lane_valid[i]) begin
          held_lanes[i] = get_lane(i);
          held_count = i + 1;
        end
      if (fence_idle && m_dec_valid) tb_error("decode port active after a fence, before its redirect");

      // commit
      if (commit_accepted) begin
        if (live.size() == 0 || live[0].idx != int'(s_commit_idx))
          tb_error($sformatf("commit of entry %0d accepted, not the oldest", s_commit_idx));
        else void'(live.pop_front());
        while (taken.size() != 0 && taken[0].idx == int'(s_commit_idx)) void'(taken.pop_front());
        oldest_idx = next_idx(int'(s_commit_idx));
        commits++;
        last_progress = cycle;
        if (verbose) $display("@%0d commit entry %0d", cycle, s_commit_idx);
      end

      // A correction of the measured block shows its corrected exit on the lanes, not the
      // predicted one that fetch used, so the block is taken to use both lines. The lanes
      // carry the corrected exit also when the FTQ refuses the correction.
      // A corrected entry delivers its new exit as taken, which is no prediction. Its lanes
      // are all delivered before its commit or a backend redirect, which is never in a bundle.
      if (redirect_accepted) corrected_entries.delete();
      if (commit_accepted) corrected_entries.delete(int'(s_commit_idx));
      if (tb_pdr_pkg::accepted) corrected_entries[tb_pdr_pkg::ptr % FTQ_ENTRIES] = 1;
      if (tb_pdr_pkg::offered) begin
        if (latency_exit.idx == tb_pdr_pkg::ptr % FTQ_ENTRIES && !latency_exit.known)
          latency_exit.active = 0;
        if (pdr_exit.idx == tb_pdr_pkg::ptr % FTQ_ENTRIES && !pdr_exit.known)
          pdr_exit.active = 0;
      end

      // second lines at the targets' F2 lookup
      if (latency_open && cycle == latency_start + 1)
        latency_second_absent = !model_holds(latency_target + 31, latency_lines[1]);
      if (pdr_open && cycle == pdr_start + 1)
        pdr_second_absent = !model_holds(pdr_target + 31, pdr_lines[1]);

      // target 1 closes on the first bundle after the redirect
      if (latency_open && m_dec_valid) close_latency();
      else if (latency_pending) track_latency_exit();
      check_forbidden();
      if (latency_open && !m_dec_ready) m_dec_ready_window = 0;
      track_t4();
      track_correction(redirect_accepted, fence_accepted);

      // bundle, dropped when a redirect is accepted in the same cycle
      if (m_dec_valid && m_dec_ready) last_progress = cycle;
      if (m_dec_valid && m_dec_ready && !redirect_accepted && !fence_idle) take_bundle();

      // fence
      if (fence_accepted) begin
        s_fence_valid <= 0;
        fences++;
        if (verbose) $display("@%0d fence %0d accepted%s", cycle, s_fence_kind,
                              redirect_accepted ? " with its redirect" : "");
        if (s_fence_kind == 0) scoreboard_fence_i();
        else if (s_fence_vaddr_valid) scoreboard_sfence_page(s_fence_vaddr);
        else scoreboard_sfence();
        fence_idle = !redirect_accepted;
        sequence_valid = 0;
      end

      // redirect
      if (redirect_accepted) begin
        redirect_valid_reg <= 0;
        redirect_pending <= 0;
        if (f2_redirect_now) f2_redirect_accepted = cycle + 1;
        redirect_serial++;
        f2_redirect_armed = 0;
        if (action.older && cycle == f2_cycle + 1) begin
          f2_older_next_cycle++;
          f2_older_serial = redirect_serial;
        end
        redirects[s_redirect_kind > 9 ? 9 : s_redirect_kind]++;
        if (taken_window_count > 0 && taken_window_count < taken_window) window_redirects++;
        if (live.size() != 0) live[$].complete = 1;
        waiting = 0;
        fence_idle = 0;
        expect_start = 1;
        expect_pc = s_redirect_target;
        expect_idx_valid = 1;
        expect_idx = next_idx(int'(s_redirect_idx));
        entry_open = 0;
        sequence_valid = 0;
        if (action.set_satp) scoreboard_sfence();
        open_measurements(s_redirect_target);
        m_dec_ready_window = 1;
        if (dec_ready_after_redirect != 0) begin
          ready_hold_left = dec_ready_after_redirect;
          stall_left = 0;
        end
        if (f2_redirect_now) begin
          f2_cycle = cycle;
          if (!synthetic && random.chance(f2_twice_pct))
            present_older(s_commit_valid && !commit_accepted ? int'(s_commit_idx) : -1);
        end
      end

      // pending action
      if (waiting && !redirect_accepted) begin
        if (countdown > 0) begin
          countdown--;
          redirect_pending <= 1;
        end else if (action.has_fence && !fence_sent && fence_align && action.fence_kind == 0
                     && align_wait < 200) begin
          if (!align_waiting) align_move = align_moves && align_hits % 2 == 1;
          align_waiting = 1;
          align_wait++;
          if (align_wait == 200) begin
            align_waiting = 0;
            align_timeouts++;
          end
        end else if (action.has_fence && !fence_sent && action.rewrite && fence_set_lines != 0
                     && set_wait < 200 && most_lines_in_one_set() < fence_set_lines) begin
          // The rewrite's fence.i waits until enough lines of one set have bursts outstanding,
          // so that it finds that many stale records in the set. The code is rewritten only
          // when the fence.i goes out, so that every line requested during the wait still
          // carries old code.
          set_wait++;
          if (set_wait == 200) set_hold_timeouts++;
        end else if (action.has_fence && !fence_sent) begin
          if (action.rewrite && fence_set_lines != 0) begin
            if (set_wait < 200) set_hold_hits++;
            rewrite_code();
          end
          if (action.fence_kind == 0) apply_trace_code();
          s_fence_valid <= 1;
          s_fence_kind <= action.fence_kind;
          s_fence_vaddr <= action.fence_vaddr;
          s_fence_vaddr_valid <= action.fence_vaddr_valid;
          s_fence_asid <= action.fence_asid;
          s_fence_asid_valid <= action.fence_asid_valid;
          fence_sent = 1;
          countdown = action.fence_gap;
          if (countdown == 0) begin
            redirect_sent = 1;
            present_redirect();
          end
        end else if (!redirect_sent && action.fill_set) begin
          redirect_sent = 1;
          fill_redirect_armed = 1;
          fill_wait = 0;
          redirect_pending <= 1;
        end else if (!redirect_sent) begin
          redirect_sent = 1;
          if (f2_redirect_pct != 0 && !action.has_fence && !action.set_priv && !action.set_satp
              && !action.set_pmp && random.chance(f2_redirect_pct)) begin
            f2_redirect_armed = 1;
            f2_wait = 0;
            s_redirect_idx <= FTQ_IDX_W'(action.idx);
            s_redirect_offset <= 4'(action.offset);
            s_redirect_kind <= action.kind;
            s_redirect_target <= action.target;
            redirect_pending <= 1;
          end else begin
            present_redirect();
          end
        end else if (fill_redirect_armed) begin
          // no fill in time: an ordinary redirect to the trace's next instruction
          fill_wait++;
          if (fill_wait > fill_wait_max) begin
            fill_redirect_armed = 0;
            fill_timeouts++;
            present_redirect();
          end
        end else if (f2_redirect_armed) begin
          // raised and refused, or no miss in time: an ordinary redirect from the next cycle
          f2_wait++;
          if (f2_redirect_now || f2_wait > f2_wait_max) begin
            f2_redirect_armed = 0;
            present_redirect();
          end
        end
      end

      // FTQ fill: stop committing, then redirect on the youngest entry
      fill_control();

      // commit presentation
      if (!(s_commit_valid && !commit_accepted)) begin
        if (live.size() != 0 && live[0].complete && !commit_hold
            && !(waiting && action.older && live[0].idx == action.idx)
            && !(waiting && f2_keep && live.size() == 2)
            && random.chance(commit_pct)) begin
          s_commit_valid <= 1;
          s_commit_idx <= FTQ_IDX_W'(live[0].idx);
        end else begin
          s_commit_valid <= 0;
        end
      end

      // idle redirect index names the oldest entry, which never holds redirect ready low
      // raised at the falling edge and refused: an ordinary redirect from the next cycle
      if (fill_redirect_now) begin
        if (!redirect_accepted) present_redirect();
        fill_redirect_now <= 0;
      end

      if ((!s_redirect_valid || redirect_accepted) && !presenting && !f2_redirect_armed)
        s_redirect_idx <= FTQ_IDX_W'(oldest_idx);

      // decode ready
      if (ready_hold_left > 0) begin
        ready_hold_left--;
        m_dec_ready <= 1;
      end else if (stall_left > 0) begin
        stall_left--;
        m_dec_ready <= 0;
      end else if (dec_stall_permille != 0 && random.range(0, 999) < dec_stall_permille) begin
        stall_left = random.range(10, 60);
        m_dec_ready <= 0;
      end else begin
        m_dec_ready <= random.chance(dec_ready_pct);
      end
    end
  end

  task automatic present_redirect();
    presenting = 1;
    redirect_valid_reg <= 1;
    s_redirect_idx <= FTQ_IDX_W'(action.idx);
    s_redirect_offset <= 4'(action.offset);
    s_redirect_kind <= action.kind;
    s_redirect_target <= action.target;
    redirect_pending <= 1;
    if (action.set_pmp || (action.set_priv && action.new_priv != 2'd3 && pmp_record < 0
                           && !pmp_applied)) begin
      apply_pmp();
      pmp_applied = 1;
    end
    if (action.set_priv) csr_priv <= action.new_priv;
    if (action.set_satp) csr_satp <= action.new_satp;
    if (verbose)
      $display("@%0d redirect entry %0d offset %0d kind %0d target %h (%s)", cycle, action.idx,
               action.offset, action.kind, action.target, action.reason);
  endtask

  // A redirect on an instruction older than the F2 redirect just accepted, in the next cycle.
  // Everything after that instruction is dropped and replayed from the trace. The entry of
  // a commit still presented is left alone, because the commit can be accepted beside it.
  task automatic present_older(int busy_idx);
    int first;
    int pick;
    int dropped;
    action_t next;
    if (taken.size() < 2 || taken[$].idx != int'(s_redirect_idx)
        || taken[$].offset != int'(s_redirect_offset))
      return;
    first = 0;
    while (first < taken.size() - 1 && taken[first].idx == busy_idx) first++;
    if (first >= taken.size() - 1) return;
    pick = int'(random.range(first, taken.size() - 2));

    if (taken[pick].idx != taken[$].idx) f2_older_entry++;

    // rewind to the instruction after the named one
    dropped = int'(position - taken[pick].position - 1);
    retired -= dropped;
    position = taken[pick].position + 1;
    while (taken.size() > pick + 1) void'(taken.pop_back());
    while (live.size() != 0 && live[$].idx != taken[pick].idx) void'(live.pop_back());

    next = '{default: 0};
    next.idx = taken[pick].idx;
    next.offset = taken[pick].offset;
    next.kind = resolved_kind(records[position - 1], records[position].pc);
    next.target = records[position].pc;
    next.older = 1;
    next.reason = $sformatf("older than the F2 redirect, %0d instructions replayed", dropped);
    schedule(next);
    redirect_sent = 1;
    f2_older_presented++;
    present_redirect();
  endtask

  task automatic fill_control();
    lane_t lane;
    action_t next;
    if (s_redirect_valid && !s_redirect_ready) ready_low_cycles++;
    if (fill_release >= 0) begin
      if (redirect_sent && fill_release > 0) fill_release--;
      if (fill_release == 0 || !waiting) begin
        fill_release = -1;
        commit_hold = 0;
        fill_episodes++;
      end
      return;
    end
    if (fill_episodes >= ftq_fill_count) begin
      commit_hold = 0;
      return;
    end
    if (!commit_hold) begin
      if (retired > 200 && !waiting && random.chance(1)) begin
        commit_hold = 1;
        fill_quiet = 0;
      end
      return;
    end
    if (waiting) begin
      // a misprediction on the youngest entry of a full FTQ waits for a commit
      if (redirect_sent && s_redirect_valid && !s_redirect_ready) begin
        fill_release = random.range(5, 30);
        fill_redirects++;
      end
      return;
    end
    if (live.size() == FTQ_ENTRIES && have_record(position)) begin
      lane = history[$];
      next = new_action(lane, KIND_REFETCH, records[position].pc, "FTQ full");
      next.delay = 0;
      schedule(next);
      fill_release = random.range(5, 30);
      fill_redirects++;
      return;
    end
    if (m_dec_valid) fill_quiet = 0;
    else fill_quiet++;
    if (fill_quiet > 500)
      tb_error($sformatf("commit held: decode idle with only %0d of %0d entries delivered",
                         live.size(), FTQ_ENTRIES));
  endtask

endmodule

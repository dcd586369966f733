// Standalone run of the prediction unit beside its reference model.
`include "dmi_defs.vh"

module tb_tlm_bpu;
  import dmi_tlm_pkg::*;

  localparam int FtqEntries = 64;
  localparam int FtqIdxW = 6;
  localparam logic [`DMI_VA_W-1:0] CodeBase = 64'h0000_0000_8000_0000;
  localparam int CodeHalfwords = 2048;
  localparam int TrueStackMax = 200;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [`DMI_VA_W-1:0]     csr_boot_addr;
  logic                     ftq_alloc_ready;
  logic [FtqIdxW:0]         ftq_alloc_ptr;
  wire                      bp_p1_valid;
  wire  [`DMI_VA_W-1:0]     bp_p1_start;
  wire                      bp_p1_taken;
  wire  [`DMI_HW_IDX_W-1:0] bp_p1_offset;
  wire  [`DMI_CFI_W-1:0]    bp_p1_cfi;
  wire  [`DMI_VA_W-1:0]     bp_p1_target;
  wire                      bp_p1_sweep;
  wire                      bp_p2_valid;
  wire  [FtqIdxW:0]         bp_p2_ptr;
  wire                      bp_p2_taken;
  wire  [`DMI_HW_IDX_W-1:0] bp_p2_offset;
  wire  [`DMI_CFI_W-1:0]    bp_p2_cfi;
  wire  [`DMI_VA_W-1:0]     bp_p2_target;
  wire                      bp_p3_valid;
  wire  [FtqIdxW:0]         bp_p3_ptr;
  wire                      bp_p3_taken;
  wire  [`DMI_HW_IDX_W-1:0] bp_p3_offset;
  wire  [`DMI_CFI_W-1:0]    bp_p3_cfi;
  wire  [`DMI_VA_W-1:0]     bp_p3_target;
  logic                     ftq_rec_valid;
  logic [`DMI_SRC_W-1:0]    ftq_rec_src;
  logic [FtqIdxW:0]         ftq_rec_ptr;
  logic [`DMI_HW_IDX_W-1:0] ftq_rec_offset;
  logic [`DMI_KIND_W-1:0]   ftq_rec_kind;
  logic [`DMI_VA_W-1:0]     ftq_rec_target;
  logic [`DMI_VA_W-1:0]     ftq_rec_start;
  logic                     ftq_cm_valid;
  wire                      bp_cm_ready;
  logic [FtqIdxW:0]         ftq_cm_ptr;
  logic [`DMI_VA_W-1:0]     ftq_cm_start;
  logic                     ftq_cm_taken;
  logic [`DMI_HW_IDX_W-1:0] ftq_cm_offset;
  logic [`DMI_CFI_W-1:0]    ftq_cm_cfi;
  logic [`DMI_VA_W-1:0]     ftq_cm_target;
  logic                     ftq_cm_redirected;
  logic [`DMI_KIND_W-1:0]   ftq_cm_kind;
  logic                     ftq_cm_sweep;
  logic [1:0]               ftq_cm_br_valid;
  logic [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset;
  logic [2*`DMI_CFI_W-1:0]  ftq_cm_br_cfi;
  logic [2*`DMI_VA_W-1:0]   ftq_cm_br_target;
  logic                     ftq_cm_br_more;
  wire                      bp_ras_drop;

  dmi_bpu #(
      .FTQ_ENTRIES(FtqEntries),
      .FTQ_IDX_W  (FtqIdxW)
  ) u_bpu (
      .clk              (clk),
      .rst              (rst),
      .csr_boot_addr    (csr_boot_addr),
      .ftq_alloc_ready  (ftq_alloc_ready),
      .ftq_alloc_ptr    (ftq_alloc_ptr),
      .bp_p1_valid      (bp_p1_valid),
      .bp_p1_start      (bp_p1_start),
      .bp_p1_taken      (bp_p1_taken),
      .bp_p1_offset     (bp_p1_offset),
      .bp_p1_cfi        (bp_p1_cfi),
      .bp_p1_target     (bp_p1_target),
      .bp_p1_sweep      (bp_p1_sweep),
      .bp_p2_valid      (bp_p2_valid),
      .bp_p2_ptr        (bp_p2_ptr),
      .bp_p2_taken      (bp_p2_taken),
      .bp_p2_offset     (bp_p2_offset),
      .bp_p2_cfi        (bp_p2_cfi),
      .bp_p2_target     (bp_p2_target),
      .bp_p3_valid      (bp_p3_valid),
      .bp_p3_ptr        (bp_p3_ptr),
      .bp_p3_taken      (bp_p3_taken),
      .bp_p3_offset     (bp_p3_offset),
      .bp_p3_cfi        (bp_p3_cfi),
      .bp_p3_target     (bp_p3_target),
      .ftq_rec_valid    (ftq_rec_valid),
      .ftq_rec_src      (ftq_rec_src),
      .ftq_rec_ptr      (ftq_rec_ptr),
      .ftq_rec_offset   (ftq_rec_offset),
      .ftq_rec_kind     (ftq_rec_kind),
      .ftq_rec_target   (ftq_rec_target),
      .ftq_rec_start    (ftq_rec_start),
      .ftq_cm_valid     (ftq_cm_valid),
      .bp_cm_ready      (bp_cm_ready),
      .ftq_cm_ptr       (ftq_cm_ptr),
      .ftq_cm_start     (ftq_cm_start),
      .ftq_cm_taken     (ftq_cm_taken),
      .ftq_cm_offset    (ftq_cm_offset),
      .ftq_cm_cfi       (ftq_cm_cfi),
      .ftq_cm_target    (ftq_cm_target),
      .ftq_cm_redirected(ftq_cm_redirected),
      .ftq_cm_kind      (ftq_cm_kind),
      .ftq_cm_sweep     (ftq_cm_sweep),
      .ftq_cm_br_valid  (ftq_cm_br_valid),
      .ftq_cm_br_offset (ftq_cm_br_offset),
      .ftq_cm_br_cfi    (ftq_cm_br_cfi),
      .ftq_cm_br_target (ftq_cm_br_target),
      .ftq_cm_br_more   (ftq_cm_br_more),
      .bp_ras_drop      (bp_ras_drop)
  );

  // STIMULUS RANDOM STREAM
  // The stimulus keeps a splitmix64 generator of its own instead of $urandom. The RAM models
  // draw from $urandom for their read scramble, so the stimulus would otherwise change with the
  // build.
  longint unsigned stimulus_state;

  function automatic int unsigned stimulus_random();
    longint unsigned mixed;
    stimulus_state = stimulus_state + 64'h9e37_79b9_7f4a_7c15;
    mixed = stimulus_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    mixed = mixed ^ (mixed >> 31);
    return mixed[63:32];
  endfunction

  // SYNTHETIC PROGRAM
  // Every instruction is one halfword, so an offset names exactly one instruction. The program is
  // split evenly over the first +regions= of these bases.
  localparam int MaxRegions = 4;
  localparam logic [`DMI_VA_W-1:0] RegionBase[MaxRegions] = '{
      CodeBase,
      64'h0000_0000_803f_fe00,  // across a 2 MiB boundary, targets one above and below
      64'hffff_ffff_ffff_fe00,  // across address zero, where the upper bits wrap
      64'h0004_0200_8200_0200  // aliases the first region in the BTB: bits 25 and 41 cancel, 50 is not hashed
  };

  logic [`DMI_CFI_W-1:0] code_cfi     [CodeHalfwords];
  logic [`DMI_VA_W-1:0]  code_target  [CodeHalfwords];
  logic [`DMI_VA_W-1:0]  code_target_b[CodeHalfwords];
  int                    code_bias    [CodeHalfwords];
  int                    code_trip    [CodeHalfwords];  // iterations of a counted loop, 0 for none
  int                    code_runs    [CodeHalfwords];
  int                    code_depth   [CodeHalfwords];  // history bit that picks an indirect target, -1 for none
  int                    code_copy    [CodeHalfwords];  // branch whose last outcome this one repeats, -1 for none
  bit                    code_last    [CodeHalfwords];
  int                    regions = 1;

  // Counted loops keep the history identical over hundreds of branches, so tables with the
  // longest histories are needed to predict their exits.
  localparam int TripChoices = 9;
  localparam int Trips[TripChoices] = '{3, 5, 12, 30, 70, 150, 200, 350, 500};
  localparam int DepthChoices = 7;
  localparam int Depths[DepthChoices] = '{0, 2, 6, 20, 50, 120, 300};
  localparam int TrueHistoryMax = 1024;

  function automatic int region_halfwords();
    return CodeHalfwords / regions;
  endfunction

  function automatic logic [`DMI_VA_W-1:0] code_addr(input int h);
    return RegionBase[h / region_halfwords()] + 64'(2 * (h % region_halfwords()));
  endfunction

  function automatic logic [`DMI_VA_W-1:0] random_code_addr();
    return code_addr(stimulus_random() % CodeHalfwords);
  endfunction

  // A loop branch jumps back by 1 to 24 halfwords without leaving its region.
  task automatic build_program(input int call_weight, input int loop_permille);
    int roll;
    int back;
    for (int h = 0; h < CodeHalfwords; h++) begin
      roll = stimulus_random() % 1000;
      code_target[h]   = random_code_addr();
      code_target_b[h] = random_code_addr();
      code_bias[h]     = (stimulus_random() % 2) ? 950 : (((stimulus_random() % 2) != 0) ? 50 : 500);
      code_trip[h]     = 0;
      code_runs[h]     = 0;
      code_depth[h]    = -1;
      code_copy[h]     = -1;
      code_last[h]     = 1'b0;
      if (fixed_branches != 0) code_bias[h] = (stimulus_random() % 2) ? 1000 : 0;
      if (roll < 60) code_cfi[h] = `DMI_CFI_BRANCH;
      else if (roll < 75) code_cfi[h] = `DMI_CFI_JUMP;
      else if (roll < 75 + call_weight) code_cfi[h] = `DMI_CFI_CALL;
      else if (roll < 75 + 2 * call_weight) code_cfi[h] = `DMI_CFI_RET;
      else if (roll < 83 + 2 * call_weight) code_cfi[h] = `DMI_CFI_IJUMP;
      else if (roll < 88 + 2 * call_weight) code_cfi[h] = `DMI_CFI_ICALL;
      else if (roll < 90 + 2 * call_weight) code_cfi[h] = `DMI_CFI_RETCALL;
      else code_cfi[h] = `DMI_CFI_NONE;
      if (loop_permille > 0 && int'(stimulus_random() % 1000) < loop_permille) begin
        back             = 1 + int'(stimulus_random() % 24);
        back             = back > h % region_halfwords() ? h % region_halfwords() : back;
        code_cfi[h]      = `DMI_CFI_BRANCH;
        code_target[h]   = code_addr(h - back);
        code_bias[h]     = 900;
        if (counted_permille > 0 && back > 0 && int'(stimulus_random() % 1000) < counted_permille) begin
          code_trip[h] = Trips[stimulus_random() % TripChoices];
          for (int b = h - back; b < h; b++) begin
            code_cfi[b]  = `DMI_CFI_NONE;
            code_trip[b] = 0;
          end
        end
      end

      // INDIRECT JUMPS PICKED BY THE HISTORY
      if (indirect_permille > 0 && int'(stimulus_random() % 1000) < indirect_permille) begin
        code_cfi[h]   = (stimulus_random() % 4 == 0) ? `DMI_CFI_ICALL : `DMI_CFI_IJUMP;
        code_trip[h]  = 0;
        code_depth[h] = Depths[stimulus_random() % DepthChoices];
      end
      if (h % region_halfwords() == region_halfwords() - 1 && code_cfi[h] != `DMI_CFI_JUMP) begin
        code_cfi[h]    = `DMI_CFI_JUMP;
        code_target[h] = random_code_addr();
      end
    end
  endtask

  // CONTEXT KERNEL
  // Two pattern branches, each repeated after a spacer loop, are followed by a long counted loop
  // and an indirect jump that follows the first pattern. When the pairs are kernel_space history
  // bits apart and that spacing is a multiple of a table's index fold width, every pattern
  // context has the same index in that table and a different tag, so the contexts evict each
  // other's entries. Tables shorter than the long loop see one history for every context. The
  // indirect jump starts its own block, so its BTB entry is not rewritten by the loop's blocks.
  localparam int KernelHalfwords = 17;

  task automatic place_kernel();
    for (int h = 0; h < KernelHalfwords; h++) begin
      code_cfi[h]   = `DMI_CFI_NONE;
      code_trip[h]  = 0;
      code_copy[h]  = -1;
      code_depth[h] = -1;
    end
    set_branch(0, 1, kernel_pattern, -1);
    set_branch(2, 1, kernel_space - 1, -1);
    set_branch(3, 4, 0, 0);
    set_branch(4, 5, 3, -1);
    set_branch(6, 5, kernel_space - 1, -1);
    set_branch(7, 8, 0, 4);
    set_branch(9, 8, kernel_trip, -1);
    code_cfi[10]      = `DMI_CFI_JUMP;
    code_target[10]   = code_addr(12);
    code_cfi[11]      = `DMI_CFI_RET;
    code_cfi[12]      = `DMI_CFI_IJUMP;
    code_copy[12]     = 0;
    code_target[12]   = code_addr(14);
    code_target_b[12] = code_addr(13);
    code_cfi[13]      = `DMI_CFI_CALL;
    code_target[13]   = code_addr(11);
    set_branch(15, 0, kernel_rounds, -1);
    // The rest of the program comes back to the kernel at its region's end and from a quarter of
    // its jumps.
    code_target[region_halfwords()-1] = code_addr(0);
    for (int h = KernelHalfwords; h < region_halfwords(); h++)
      if (code_cfi[h] == `DMI_CFI_JUMP && stimulus_random() % 4 == 0) code_target[h] = code_addr(0);
  endtask

  function automatic void set_branch(input int h, input int target, input int trip, input int copy);
    code_cfi[h]    = `DMI_CFI_BRANCH;
    code_target[h] = code_addr(target);
    code_trip[h]   = trip;
    code_copy[h]   = copy;
  endfunction

  function automatic int code_index(input logic [`DMI_VA_W-1:0] addr);
    logic [`DMI_VA_W-1:0] rel;
    for (int r = 0; r < regions; r++) begin
      rel = addr - RegionBase[r];
      if (rel < 64'(2 * region_halfwords())) return r * region_halfwords() + int'(rel >> 1);
    end
    return -1;
  endfunction

  function automatic logic [`DMI_CFI_W-1:0] cfi_at(input logic [`DMI_VA_W-1:0] addr);
    int h;
    h = code_index(addr);
    return h < 0 ? `DMI_CFI_NONE : code_cfi[h];
  endfunction

  function automatic logic [`DMI_KIND_W-1:0] cfi_kind(input logic [`DMI_CFI_W-1:0] cfi,
                                                      input bit taken);
    case (cfi)
      `DMI_CFI_BRANCH: return taken ? `DMI_KIND_BRANCH_T : `DMI_KIND_BRANCH_NT;
      `DMI_CFI_JUMP: return `DMI_KIND_JUMP;
      `DMI_CFI_CALL: return `DMI_KIND_CALL;
      `DMI_CFI_IJUMP: return `DMI_KIND_IJUMP;
      `DMI_CFI_ICALL: return `DMI_KIND_ICALL;
      `DMI_CFI_RET: return `DMI_KIND_RET;
      `DMI_CFI_RETCALL: return `DMI_KIND_RETCALL;
      default: return `DMI_KIND_REFETCH;
    endcase
  endfunction

  // FTQ AND BACKEND STATE
  logic [`DMI_VA_W-1:0] ent_start     [FtqEntries];
  exit_t                ent_exit      [FtqEntries];
  logic                 ent_sweep     [FtqEntries];
  logic                 ent_redirected[FtqEntries];
  logic [`DMI_KIND_W-1:0] ent_kind    [FtqEntries];
  int                   ent_ready_at  [FtqEntries];

  int predict_ptr;
  int commit_ptr;
  int resolve_ptr;
  int cycle;
  logic [`DMI_VA_W-1:0] true_pc;
  logic [`DMI_VA_W-1:0] true_stack[$];
  bit                   true_history[$];  // outcomes of the correct path's branches, newest first

  int cycles = 20000;
  int seed = 1;
  int resets = 2;
  int commit_pct = 80;
  int extra_redirect_permille = 15;
  int call_weight = 4;
  int loop_permille = 0;
  int ijump_refetch_permille = 0;
  int burst = 0;  // commits alternate between this many cycles off and on
  int back_to_back_permille = 0;  // a second redirect, to the same or an older entry, in the next cycle
  int second_redirects;
  int wrong_next_starts;  // blocks whose start is not the fall-through of the block before
  int bank_cover = 0;  // every bank of every table must see a held update
  int override_cover = 0;  // the run must reach a P3 override
  int useful_cover = 0;  // the run must reach a graceful useful-bit reset of the tagged tables
  int epoch_cover = 0;  // the run must reach an ITTAGE epoch change
  int counted_permille = 0;  // loop branches that run a fixed number of iterations
  int fixed_branches = 0;  // other branches always or never taken
  int indirect_permille = 0;  // instructions made indirect jumps whose target follows the history
  int ijump_repeat_permille = 0;  // correctly predicted indirect exits redirected to the same target
  int kernel_trip = 0;  // iterations of the context kernel's long loop, 0 for no kernel
  int kernel_space = 9;
  int kernel_pattern = 2;  // the first pattern branch is not taken once in this many runs
  int kernel_rounds = 1000000;
  int source_count[4];
  int reset_at[$];
  int reset_left;
  int redirects;
  int commits;

  function automatic int slot(input int ptr);
    return ptr % FtqEntries;
  endfunction

  function automatic int occupancy();
    return (predict_ptr - commit_ptr + 2 * FtqEntries) % (2 * FtqEntries);
  endfunction

  function automatic void true_effect(input logic [`DMI_KIND_W-1:0] kind,
                                      input logic [`DMI_VA_W-1:0] after);
    if (kind == `DMI_KIND_RET || kind == `DMI_KIND_RETCALL) begin
      if (true_stack.size() > 0) void'(true_stack.pop_back());
    end
    if (kind == `DMI_KIND_CALL || kind == `DMI_KIND_ICALL || kind == `DMI_KIND_RETCALL) begin
      true_stack.push_back(after);
      if (true_stack.size() > TrueStackMax) void'(true_stack.pop_front());
    end
  endfunction

  function automatic logic [`DMI_VA_W-1:0] true_return();
    return true_stack.size() > 0 ? true_stack[$] : random_code_addr();
  endfunction

  // Resolves one instruction of the correct path: taken, target and kind.
  function automatic void resolve_at(input logic [`DMI_VA_W-1:0] addr, output bit taken,
                                     output logic [`DMI_VA_W-1:0] target,
                                     output logic [`DMI_KIND_W-1:0] kind);
    int h;
    h      = code_index(addr);
    taken  = 1'b0;
    target = addr + 2;
    kind   = `DMI_KIND_REFETCH;
    if (h < 0) return;
    case (code_cfi[h])
      `DMI_CFI_BRANCH: begin
        if (code_copy[h] >= 0) begin
          taken = code_last[code_copy[h]];
        end else if (code_trip[h] > 0) begin
          code_runs[h]++;
          taken = code_runs[h] % code_trip[h] != 0;
        end else begin
          taken = int'(stimulus_random() % 1000) < code_bias[h];
        end
        target = taken ? code_target[h] : addr + 2;
        code_last[h] = taken;
        true_history.push_front(taken);
        if (true_history.size() > TrueHistoryMax) void'(true_history.pop_back());
      end
      `DMI_CFI_JUMP, `DMI_CFI_CALL: begin
        taken  = 1'b1;
        target = code_target[h];
      end
      `DMI_CFI_IJUMP, `DMI_CFI_ICALL: begin
        taken = 1'b1;
        if (code_copy[h] >= 0)
          target = code_last[code_copy[h]] ? code_target_b[h] : code_target[h];
        else if (code_depth[h] >= 0)
          target = (code_depth[h] < true_history.size() && true_history[code_depth[h]]) ? code_target_b[h]
                 : code_target[h];
        else
          target = (stimulus_random() % 4 == 0) ? code_target_b[h] : code_target[h];
      end
      `DMI_CFI_RET, `DMI_CFI_RETCALL: begin
        taken  = 1'b1;
        target = true_return();
      end
      default: ;
    endcase
    kind = cfi_kind(code_cfi[h], taken);
  endfunction

  // INPUTS OF THE NEXT CYCLE
  task automatic drive_idle();
    ftq_rec_valid <= 1'b0;
    ftq_cm_valid  <= 1'b0;
  endtask

  task automatic issue_redirect(input int ptr, input int offset, input logic [`DMI_KIND_W-1:0] kind,
                                input logic [`DMI_VA_W-1:0] target);
    exit_t resolved;
    logic [`DMI_VA_W-1:0] after;
    logic [`DMI_SRC_W-1:0] source;
    after = after_offset(ent_start[slot(ptr)], 4'(offset));
    resolved.offset = 4'(offset);
    resolved.target = target;
    case (kind)
      `DMI_KIND_BRANCH_NT: begin
        resolved.taken = 1'b0;
        resolved.cfi   = `DMI_CFI_BRANCH;
      end
      `DMI_KIND_EXCEPT, `DMI_KIND_REFETCH: begin
        resolved.taken = 1'b0;
        resolved.cfi   = `DMI_CFI_NONE;
      end
      default: begin
        resolved.taken = 1'b1;
        resolved.cfi   = cfi_at(after - 2);
      end
    endcase
    if (kind == `DMI_KIND_EXCEPT) resolved.taken = 1'b1;
    ent_exit[slot(ptr)]       = resolved;
    ent_redirected[slot(ptr)] = 1'b1;
    ent_kind[slot(ptr)]       = kind;
    ftq_rec_valid  <= 1'b1;
    // Every source repairs the same way, so the source is drawn at random.
    source = `DMI_SRC_W'(stimulus_random() % 4);
    ftq_rec_src    <= source;
    ftq_rec_ptr    <= (FtqIdxW + 1)'(ptr);
    ftq_rec_offset <= 4'(offset);
    ftq_rec_kind   <= kind;
    ftq_rec_target <= target;
    ftq_rec_start  <= ent_start[slot(ptr)];
    if (kind != `DMI_KIND_EXCEPT) true_effect(kind, after);
    source_count[source]++;
    last_redirect_ptr    = ptr;
    last_redirect_offset = offset;
    last_redirect_kind   = kind;
    last_redirect_target = target;
    true_pc     = target;
    predict_ptr = ptr_add(ptr, 1, FtqEntries);
    resolve_ptr = predict_ptr;
    redirects++;
  endtask

  // Compares the block at the resolve pointer with the program and redirects at the first
  // wrong instruction.
  task automatic resolve_block(output bit redirected);
    exit_t                  exit;
    logic [`DMI_VA_W-1:0]   addr;
    logic [`DMI_VA_W-1:0]   target;
    logic [`DMI_KIND_W-1:0] kind;
    bit                     taken;
    int                     ptr;
    ptr        = resolve_ptr;
    exit       = ent_exit[slot(ptr)];
    redirected = 1'b0;
    // A micro BTB exit can carry the next start of an aliasing block, which only a redirect of the
    // block before repairs.
    if (ent_start[slot(ptr)] !== true_pc) begin
      if (ptr == commit_ptr) begin
        $display("FAIL tb_tlm_bpu: harness lost the correct path at entry %0d", ptr);
        $finish;
      end
      issue_redirect(ptr_add(ptr, -1, FtqEntries), int'(ent_exit[slot(ptr_add(ptr, -1, FtqEntries))].offset),
                     `DMI_KIND_REFETCH, true_pc);
      wrong_next_starts++;
      redirected = 1'b1;
      return;
    end
    for (int i = 0; i <= int'(exit.offset); i++) begin
      addr = ent_start[slot(ptr)] + 64'(2 * i);
      resolve_at(addr, taken, target, kind);
      // A refetch after an indirect jump leaves it as a record that is not the exit.
      if (kind == `DMI_KIND_IJUMP && int'(stimulus_random() % 1000) < ijump_refetch_permille) begin
        issue_redirect(ptr, i, `DMI_KIND_REFETCH, target);
        redirected = 1'b1;
        return;
      end
      if (int'(stimulus_random() % 1000) < extra_redirect_permille && !taken) begin
        issue_redirect(ptr, i, (stimulus_random() % 4 == 0) ? `DMI_KIND_EXCEPT : `DMI_KIND_REFETCH,
                       (stimulus_random() % 4 == 0) ? random_code_addr() : addr + 2);
        redirected = 1'b1;
        return;
      end
      if (i < int'(exit.offset)) begin
        if (taken) begin
          issue_redirect(ptr, i, kind, target);
          redirected = 1'b1;
          return;
        end
      end else if (taken != exit.taken || (taken && (target != exit.target || cfi_at(addr) != exit.cfi))) begin
        issue_redirect(ptr, i, taken ? kind :
                       (cfi_at(addr) == `DMI_CFI_BRANCH ? `DMI_KIND_BRANCH_NT : `DMI_KIND_REFETCH),
                       target);
        redirected = 1'b1;
        return;
      end else if (ijump_repeat_permille > 0 && (kind == `DMI_KIND_IJUMP || kind == `DMI_KIND_ICALL)
                   && int'(stimulus_random() % 1000) < ijump_repeat_permille) begin
        issue_redirect(ptr, i, kind, target);
        redirected = 1'b1;
        return;
      end else if (taken) begin
        true_effect(kind, addr + 2);
      end
    end
    true_pc     = next_start(ent_start[slot(ptr)], exit);
    resolve_ptr = ptr_add(ptr, 1, FtqEntries);
  endtask

  // The records are gathered in variables and driven once. In a loop that is not unrolled, the
  // simulator keeps only the last nonblocking write of a statement to a variable part-select.
  task automatic offer_commit();
    int ptr;
    int found;
    logic [`DMI_VA_W-1:0] addr;
    logic [`DMI_CFI_W-1:0] cfi;
    logic [1:0] br_valid;
    logic [2*`DMI_HW_IDX_W-1:0] br_offset;
    logic [2*`DMI_CFI_W-1:0] br_cfi;
    logic [2*`DMI_VA_W-1:0] br_target;
    logic br_more;
    ptr = commit_ptr;
    ftq_cm_valid      <= 1'b1;
    ftq_cm_ptr        <= (FtqIdxW + 1)'(ptr);
    ftq_cm_start      <= ent_start[slot(ptr)];
    ftq_cm_taken      <= ent_exit[slot(ptr)].taken;
    ftq_cm_offset     <= ent_exit[slot(ptr)].offset;
    ftq_cm_cfi        <= ent_exit[slot(ptr)].cfi;
    ftq_cm_target     <= ent_exit[slot(ptr)].target;
    ftq_cm_redirected <= ent_redirected[slot(ptr)];
    ftq_cm_kind       <= ent_kind[slot(ptr)];
    ftq_cm_sweep      <= ent_sweep[slot(ptr)];
    found     = 0;
    br_valid  = '0;
    br_offset = '0;
    br_cfi    = '0;
    br_target = '0;
    br_more   = 1'b0;
    for (int i = 0; i <= int'(ent_exit[slot(ptr)].offset); i++) begin
      addr = ent_start[slot(ptr)] + 64'(2 * i);
      cfi  = cfi_at(addr);
      if (cfi != `DMI_CFI_NONE) begin
        if (found < 2) begin
          br_valid[found] = 1'b1;
          br_offset[found*`DMI_HW_IDX_W+:`DMI_HW_IDX_W] = 4'(i);
          br_cfi[found*`DMI_CFI_W+:`DMI_CFI_W] = cfi;
          if (cfi inside {`DMI_CFI_BRANCH, `DMI_CFI_JUMP, `DMI_CFI_CALL})
            br_target[found*`DMI_VA_W+:`DMI_VA_W] = code_target[code_index(addr)];
        end else begin
          br_more = 1'b1;
        end
        found++;
      end
    end
    ftq_cm_br_valid  <= br_valid;
    ftq_cm_br_offset <= br_offset;
    ftq_cm_br_cfi    <= br_cfi;
    ftq_cm_br_target <= br_target;
    ftq_cm_br_more   <= br_more;
  endtask

  task automatic reset_state();
    predict_ptr = 0;
    commit_ptr  = 0;
    resolve_ptr = 0;
    true_pc     = CodeBase;
    true_stack.delete();
    ftq_rec_valid   <= 1'b0;
    ftq_cm_valid    <= 1'b0;
    ftq_alloc_ready <= 1'b1;
    ftq_alloc_ptr   <= '0;
  endtask

  // Repeats the redirect of the previous cycle, so that it meets the restore of the first.
  logic [`DMI_VA_W-1:0] last_redirect_target;
  int                   last_redirect_ptr;
  int                   last_redirect_offset;
  logic [`DMI_KIND_W-1:0] last_redirect_kind;

  task automatic second_redirect();
    logic [`DMI_VA_W-1:0] stack[$];
    stack = true_stack;
    issue_redirect(last_redirect_ptr, last_redirect_offset, last_redirect_kind, last_redirect_target);
    true_stack = stack;
    second_redirects++;
  endtask

  // RESULT
  // Every test must reach each kind of event that the model predicts, or it checked too little.
  task automatic check_coverage();
    string missing;
    missing = "";
    if (u_bpu.u_tlm_bpu.blocks_compared == 0) missing = {missing, " blocks"};
    if (u_bpu.u_tlm_bpu.p2_exits_compared == 0) missing = {missing, " P2 exits"};
    if (u_bpu.u_tlm_bpu.btb_hits == 0) missing = {missing, " BTB hits"};
    if (u_bpu.u_tlm_bpu.overrides_compared == 0) missing = {missing, " overrides"};
    if (u_bpu.u_tlm_bpu.returns_compared == 0) missing = {missing, " return targets"};
    if (u_bpu.u_tlm_bpu.bim_flips == 0) missing = {missing, " direction changes"};
    if (u_bpu.u_tlm_bpu.bank_conflicts == 0) missing = {missing, " bank conflicts"};
    if (u_bpu.u_tlm_bpu.commit_stalls == 0) missing = {missing, " full-queue commit stalls"};
    if (u_bpu.u_tlm_bpu.tage_providers == 0) missing = {missing, " tagged providers"};
    if (u_bpu.u_tlm_bpu.tage_allocations == 0) missing = {missing, " tagged allocations"};
    if (u_bpu.u_tlm_bpu.tage_writes == 0) missing = {missing, " tagged writes"};
    if (u_bpu.u_tlm_bpu.history_restores == 0) missing = {missing, " history restores"};
    if (u_bpu.u_tlm_bpu.ITTAGE != 0 && u_bpu.u_tlm_bpu.itt_predictions == 0) missing = {missing, " ITTAGE predictions"};
    if (u_bpu.u_tlm_bpu.ITTAGE != 0 && override_cover != 0 && u_bpu.u_tlm_bpu.p3_overrides == 0) missing = {missing, " P3 overrides"};
    if (u_bpu.u_tlm_bpu.ITTAGE != 0 && u_bpu.u_tlm_bpu.itt_allocations == 0) missing = {missing, " ITTAGE allocations"};
    if (useful_cover != 0 && u_bpu.u_tlm_bpu.tage_useful_resets == 0) missing = {missing, " graceful useful-bit resets"};
    if (u_bpu.u_tlm_bpu.ITTAGE != 0 && epoch_cover != 0 && u_bpu.u_tlm_bpu.epoch_changes == 0)
      missing = {missing, " ITTAGE epoch changes"};
    if (u_bpu.u_tlm_bpu.first_cycle_blocks != resets + 1) missing = {missing, " a block in the first cycle after every reset"};
    if (u_bpu.u_tlm_bpu.sweep_redirects == 0) missing = {missing, " redirects during the sweep"};
    for (int i = 0; i < 4; i++) if (source_count[i] == 0) missing = {missing, $sformatf(" redirects from source %0d", i)};
    if (back_to_back_permille > 0 && second_redirects == 0) missing = {missing, " back-to-back redirects"};
    if (bank_cover != 0) missing = {missing, u_bpu.u_tlm_bpu.banks_not_held()};
    if (u_bpu.u_tlm_bpu.mismatches == 0 && missing == "") begin
      $display("PASS tlm_bpu: %0d blocks compared, %0d P2 exits compared, 0 mismatches",
               u_bpu.u_tlm_bpu.blocks_compared, u_bpu.u_tlm_bpu.p2_exits_compared);
    end else begin
      $display("FAIL tlm_bpu: %0d blocks compared, %0d P2 exits compared, %0d mismatches, not reached:%s",
               u_bpu.u_tlm_bpu.blocks_compared, u_bpu.u_tlm_bpu.p2_exits_compared,
               u_bpu.u_tlm_bpu.mismatches, missing == "" ? " none" : missing);
      $fatal(1);
    end
  endtask

  // MAIN LOOP
  initial begin
    bit redirected;
    bit previous_redirect;
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("calls=%d", call_weight));
    void'($value$plusargs("commit_pct=%d", commit_pct));
    void'($value$plusargs("regions=%d", regions));
    void'($value$plusargs("loops=%d", loop_permille));
    void'($value$plusargs("burst=%d", burst));
    void'($value$plusargs("ijump_refetch=%d", ijump_refetch_permille));
    void'($value$plusargs("back_to_back=%d", back_to_back_permille));
    void'($value$plusargs("bank_cover=%d", bank_cover));
    void'($value$plusargs("override_cover=%d", override_cover));
    void'($value$plusargs("useful_cover=%d", useful_cover));
    void'($value$plusargs("epoch_cover=%d", epoch_cover));
    void'($value$plusargs("counted=%d", counted_permille));
    void'($value$plusargs("fixed=%d", fixed_branches));
    void'($value$plusargs("indirect=%d", indirect_permille));
    void'($value$plusargs("ijump_repeat=%d", ijump_repeat_permille));
    void'($value$plusargs("kernel_trip=%d", kernel_trip));
    void'($value$plusargs("kernel_space=%d", kernel_space));
    void'($value$plusargs("kernel_pattern=%d", kernel_pattern));
    void'($value$plusargs("kernel_rounds=%d", kernel_rounds));
    void'($value$plusargs("extra_redirects=%d", extra_redirect_permille));
    if (regions < 1 || regions > MaxRegions) begin
      $display("FAIL tlm_bpu: +regions=%0d is outside 1 to %0d", regions, MaxRegions);
      $fatal(1);
    end
    stimulus_state = 64'(seed);
    build_program(call_weight, loop_permille);
    if (kernel_trip > 0) place_kernel();
    for (int i = 0; i < resets; i++) reset_at.push_back(cycles / (resets + 1) * (i + 1));
    csr_boot_addr = CodeBase;
    ftq_rec_src   = `DMI_SRC_BACKEND;
    reset_state();
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    cycle = 0;

    while (cycle < cycles) begin
      @(posedge clk);
      cycle++;
      previous_redirect = ftq_rec_valid && !rst;
      if (rst) begin
        if (reset_left > 0) reset_left--;
        else rst <= 1'b0;
        continue;
      end

      // HANDSHAKES OF THE CYCLE THAT ENDED
      if (ftq_cm_valid && bp_cm_ready) begin
        commit_ptr = ptr_add(commit_ptr, 1, FtqEntries);
        commits++;
      end
      if (!ftq_rec_valid) begin
        if (bp_p3_valid || bp_p2_valid) begin
          if (bp_p3_valid) ent_exit[slot(bp_p3_ptr)] = '{bp_p3_taken, bp_p3_offset, bp_p3_cfi, bp_p3_target};
          else ent_exit[slot(bp_p2_ptr)] = '{bp_p2_taken, bp_p2_offset, bp_p2_cfi, bp_p2_target};
          predict_ptr = ptr_add(bp_p3_valid ? int'(bp_p3_ptr) : int'(bp_p2_ptr), 1, FtqEntries);
          if (ptr_younger(resolve_ptr, predict_ptr, FtqEntries)) resolve_ptr = predict_ptr;
        end else if (bp_p1_valid && ftq_alloc_ready) begin
          ent_start[slot(predict_ptr)]      = bp_p1_start;
          ent_exit[slot(predict_ptr)]       = '{bp_p1_taken, bp_p1_offset, bp_p1_cfi, bp_p1_target};
          ent_sweep[slot(predict_ptr)]      = bp_p1_sweep;
          ent_redirected[slot(predict_ptr)] = 1'b0;
          ent_kind[slot(predict_ptr)]       = `DMI_KIND_REFETCH;
          ent_ready_at[slot(predict_ptr)]   = cycle + 3 + int'(stimulus_random() % 10);
          predict_ptr = ptr_add(predict_ptr, 1, FtqEntries);
        end
      end
      drive_idle();

      // RESET IN MID-TRAFFIC
      if (reset_at.size() > 0 && cycle == reset_at[0]) begin
        void'(reset_at.pop_front());
        rst <= 1'b1;
        reset_left = int'(stimulus_random() % 3);
        reset_state();
        continue;
      end

      // BACKEND: resolve, redirect and commit
      redirected = 1'b0;
      if (ftq_cm_valid && !bp_cm_ready) begin
        ftq_cm_valid <= 1'b1;
      end else if (commit_ptr != resolve_ptr && ptr_add(commit_ptr, 1, FtqEntries) != resolve_ptr
                   && int'(stimulus_random() % 100) < commit_pct
                   && (burst == 0 || (cycle / burst) % 2 == 1)) begin
        offer_commit();
      end
      if (previous_redirect && int'(stimulus_random() % 1000) < back_to_back_permille)
        second_redirect();
      else if (resolve_ptr != predict_ptr && cycle >= ent_ready_at[slot(resolve_ptr)])
        resolve_block(redirected);

      ftq_alloc_ready <= occupancy() < FtqEntries;
      ftq_alloc_ptr   <= (FtqIdxW + 1)'(predict_ptr);
    end

    $display("tb_tlm_bpu: %0d cycles, %0d redirects (%0d repeated, %0d for a wrong next start), %0d commits",
             cycles, redirects, second_redirects, wrong_next_starts, commits);
    #1 u_bpu.u_tlm_bpu.summary();
    check_coverage();
    $finish;
  end

endmodule

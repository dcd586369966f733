// Unit testbench of the prediction pipeline beside its bound reference model.
`include "dmi_defs.vh"

module tb_bpu;
  import dmi_tlm_pkg::exit_t;
  import dmi_tlm_pkg::after_offset;

  localparam int IDX_W = 6;
  localparam int SWEEP_CYCLES = 512;

  // CONTROL-FLOW TYPES AND REDIRECT KINDS
  localparam bit [2:0] CFI_NONE = `DMI_CFI_NONE, CFI_BRANCH = `DMI_CFI_BRANCH;
  localparam bit [2:0] CFI_JUMP = `DMI_CFI_JUMP, CFI_CALL = `DMI_CFI_CALL;
  localparam bit [2:0] CFI_IJUMP = `DMI_CFI_IJUMP, CFI_ICALL = `DMI_CFI_ICALL;
  localparam bit [2:0] CFI_RET = `DMI_CFI_RET, CFI_RETCALL = `DMI_CFI_RETCALL;
  localparam bit [3:0] KIND_BRANCH_NT = `DMI_KIND_BRANCH_NT, KIND_BRANCH_T = `DMI_KIND_BRANCH_T;
  localparam bit [3:0] KIND_JUMP = `DMI_KIND_JUMP, KIND_CALL = `DMI_KIND_CALL;
  localparam bit [3:0] KIND_IJUMP = `DMI_KIND_IJUMP, KIND_ICALL = `DMI_KIND_ICALL;
  localparam bit [3:0] KIND_RET = `DMI_KIND_RET, KIND_RETCALL = `DMI_KIND_RETCALL;
  localparam bit [3:0] KIND_EXCEPT = `DMI_KIND_EXCEPT, KIND_REFETCH = `DMI_KIND_REFETCH;
  localparam int MAX_INSTR = 4096;
  localparam bit [63:0] BOOT = 64'h0000_0000_801f_f000;

  // TEST SETTINGS
  string           test_name;
  int              seed;
  int              cycles;
  int              stall_pct;
  int              commit_stall_pct;
  int              delay_min;
  int              delay_max;
  int              reset_at;

  // DUT PORTS
  logic            clk = 0;
  logic            rst = 1;
  logic  [   63:0] csr_boot_addr = BOOT;
  logic            ftq_alloc_ready = 0;
  logic  [IDX_W:0] ftq_alloc_ptr = 0;
  logic bp_p1_valid, bp_p1_taken, bp_p1_sweep;
  logic [63:0] bp_p1_start, bp_p1_target;
  logic [3:0] bp_p1_offset;
  logic [2:0] bp_p1_cfi;
  logic bp_p2_valid, bp_p2_taken;
  logic [IDX_W:0] bp_p2_ptr;
  logic [3:0] bp_p2_offset;
  logic [2:0] bp_p2_cfi;
  logic [63:0] bp_p2_target;
  logic bp_p3_valid, bp_p3_taken;
  logic [IDX_W:0] bp_p3_ptr;
  logic [3:0] bp_p3_offset;
  logic [2:0] bp_p3_cfi;
  logic [63:0] bp_p3_target;
  logic ftq_rec_valid = 0;
  logic [1:0] ftq_rec_src = 0;
  logic [IDX_W:0] ftq_rec_ptr = 0;
  logic [3:0] ftq_rec_offset = 0;
  logic [3:0] ftq_rec_kind = 0;
  logic [63:0] ftq_rec_target = 0;
  logic [63:0] ftq_rec_start = 0;
  logic ftq_cm_valid = 0;
  logic bp_cm_ready;
  logic [IDX_W:0] ftq_cm_ptr = 0;
  logic [63:0] ftq_cm_start = 0;
  logic ftq_cm_taken = 0;
  logic [3:0] ftq_cm_offset = 0;
  logic [2:0] ftq_cm_cfi = 0;
  logic [63:0] ftq_cm_target = 0;
  logic ftq_cm_redirected = 0;
  logic [3:0] ftq_cm_kind = 0;
  logic ftq_cm_sweep = 0;
  logic [1:0] ftq_cm_br_valid = 0;
  logic [7:0] ftq_cm_br_offset = 0;
  logic [5:0] ftq_cm_br_cfi = 0;
  logic [127:0] ftq_cm_br_target = 0;
  logic ftq_cm_br_more = 0;
  logic bp_ras_drop;

  dmi_bpu #(
      .FTQ_ENTRIES(64),
      .FTQ_IDX_W  (IDX_W)
  ) dut (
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

  always #5 clk = ~clk;

  // PROGRAM
  // Branch modes: taken always, never, loop of period, pseudo-random, or
  // taken once the call depth reaches the parameter.
  typedef enum int {
    ALWAYS,
    NEVER,
    LOOP,
    RANDOM,
    DEPTH,
    FIRST_NOT
  } mode_e;
  int n_instr;
  bit [63:0] i_start[MAX_INSTR];
  int i_len[MAX_INSTR];
  bit [2:0] i_cfi[MAX_INSTR];
  int i_target[MAX_INSTR];  // instruction index of a direct target
  int i_alt[MAX_INSTR][3];  // indirect targets
  int i_alts[MAX_INSTR];
  mode_e i_mode[MAX_INSTR];
  int i_param[MAX_INSTR];
  int i_count[MAX_INSTR];
  int end_map[int];  // last halfword address / 2 -> instruction
  bit [63:0] place_at;  // start of the next emitted instruction when not zero

  function automatic int emit(int len, bit [2:0] cfi, int target = -1, mode_e mode = ALWAYS,
                              int param = 0);
    int k = n_instr++;
    i_start[k] = k == 0 ? BOOT : i_start[k-1] + 64'(i_len[k-1]);
    if (place_at != 0) i_start[k] = place_at;
    place_at = 0;
    i_len[k] = len;
    i_cfi[k] = cfi;
    i_target[k] = target;
    i_mode[k] = mode;
    i_param[k] = param;
    i_count[k] = 0;
    i_alts[k] = 0;
    return k;
  endfunction

  function automatic void finish_program();
    end_map.delete();
    for (int k = 0; k < n_instr; k++) end_map[int'((i_start[k]+64'(i_len[k])-2)>>1)] = k;
  endfunction

  function automatic void random_program(int count);
    int entries[$];
    n_instr = 0;
    // Main loop calls into the random code so that returns find the stack
    void'(emit(4, CFI_ICALL));
    void'(emit(4, CFI_JUMP, 0));
    for (int k = 2; k < count - 1; k++) begin
      int roll = $urandom_range(0, 999);
      int len = ($urandom_range(0, 9) < 3) ? 2 : 4;
      if (roll < 760) void'(emit(len, CFI_NONE));
      else if (roll < 890)
        void'(emit(len, CFI_BRANCH, -1, mode_e'($urandom_range(0, 3)), $urandom_range(2, 9)));
      else if (roll < 915) void'(emit(len, CFI_JUMP));
      else if (roll < 955) void'(emit(len, CFI_CALL));
      else if (roll < 978) void'(emit(len, CFI_RET));
      else if (roll < 986) void'(emit(len, CFI_IJUMP));
      else if (roll < 996) void'(emit(len, CFI_ICALL));
      else void'(emit(len, CFI_RETCALL));
    end
    void'(emit(4, CFI_JUMP));
    i_target[n_instr-1] = 0;
    for (int e = 0; e < 24; e++) entries.push_back($urandom_range(2, n_instr - 2));
    i_alts[0] = 3;
    for (int a = 0; a < 3; a++) i_alt[0][a] = entries[a];
    for (int k = 2; k < n_instr - 1; k++) begin
      case (i_cfi[k])
        // Only loop branches go backward, so the path never sticks in one loop
        CFI_BRANCH: begin
          if (i_mode[k] == LOOP) i_target[k] = clamp(k - $urandom_range(1, 40));
          else i_target[k] = clamp(k + $urandom_range(1, 40));
        end
        CFI_JUMP: i_target[k] = clamp(k + $urandom_range(1, 300));
        CFI_CALL: i_target[k] = entries[$urandom_range(0, entries.size()-1)];
        CFI_IJUMP, CFI_ICALL: begin
          i_alts[k] = $urandom_range(1, 3);
          for (int a = 0; a < i_alts[k]; a++)
          i_alt[k][a] = (i_cfi[k] == CFI_ICALL) ? entries[$urandom_range(0, entries.size()-1)] :
              $urandom_range(0, n_instr - 1);
        end
        default:  ;
      endcase
    end
    finish_program();
  endfunction

  function automatic int clamp(int k);
    if (k < 0) return 0;
    if (k > n_instr - 1) return n_instr - 1;
    return k;
  endfunction

  // One block a cycle around a taken branch to its own start
  function automatic void loop_program();
    n_instr = 0;
    void'(emit(4, CFI_NONE));
    void'(emit(4, CFI_NONE));
    void'(emit(4, CFI_BRANCH, 0, ALWAYS));
    finish_program();
  endfunction

  // A ring of jumps longer than the micro BTB, so every block hits only the main BTB
  function automatic void ring_program(int blocks);
    n_instr = 0;
    for (int b = 0; b < blocks; b++) begin
      void'(emit(4, CFI_NONE));
      void'(emit(4, CFI_JUMP, (b == blocks - 1) ? 0 : 16 * (b + 1)));
      for (int pad = 0; pad < 14; pad++) void'(emit(4, CFI_NONE));
    end
    finish_program();
  endfunction

  // Shallow calls whose first blocks mispredict, and a guarded deep recursion
  // that the wrong path enters after the guard has been trained the other way.
  int ras_guard;
  function automatic void ras_program();
    int main_loop, s1, s2, rec, m_skip, call_r, s1_ret, s2_ret, r_exit;
    n_instr   = 0;
    main_loop = emit(4, CFI_CALL);  // call s1
    void'(emit(4, CFI_BRANCH, -1, RANDOM));  // first block after a return
    void'(emit(4, CFI_CALL));  // call s2
    ras_guard = emit(4, CFI_BRANCH, -1, FIRST_NOT, 3);  // skips the recursion
    call_r = emit(4, CFI_CALL);
    m_skip = emit(4, CFI_JUMP, main_loop);
    s1 = emit(2, CFI_BRANCH, -1, RANDOM);  // first block after a call
    void'(emit(2, CFI_NONE));
    s1_ret = emit(4, CFI_RET);
    s2 = emit(4, CFI_NONE);
    void'(emit(4, CFI_CALL, s1));
    s2_ret = emit(4, CFI_RET);
    rec = emit(4, CFI_BRANCH, -1, DEPTH, 40);
    void'(emit(4, CFI_CALL, rec));
    r_exit = emit(4, CFI_RET);
    i_target[0] = s1;
    i_target[1] = 2;
    i_target[2] = s2;
    i_target[ras_guard] = m_skip;
    i_target[call_r] = rec;
    i_target[s1] = s1_ret;
    i_target[rec] = r_exit;
    finish_program();
    first_blocks = '{i_start[1], i_start[s1]};
  endfunction

  // Indirect calls and jumps from a ring near the boot address to handlers
  // 12 MiB below and 16 MiB above it, out of the main BTB's reach. The ring
  // holds more blocks than the micro BTB, so some far exits reach P2 with
  // another P1 exit. Every third site alternates between two targets, which
  // the history of the handlers' loop branches does not follow.
  localparam bit [63:0] FAR_ABOVE = 64'h0100_0000;
  localparam bit [63:0] FAR_BELOW = 64'h00c0_0000;
  localparam int FAR_HANDLERS = 6;

  function automatic void far_program(int sites);
    int ring_start[$], site[$], back[$], handler[FAR_HANDLERS];
    int k;
    n_instr = 0;
    for (int b = 0; b < sites; b++) begin
      ring_start.push_back(emit(4, CFI_NONE));
      void'(emit(2, CFI_NONE));
      site.push_back(emit(4, (b % 4 == 3) ? CFI_IJUMP : CFI_ICALL));
      back.push_back(emit(4, CFI_NONE));
      void'(emit(4, CFI_JUMP));
    end
    for (int b = 0; b < sites; b++) i_target[back[b]+1] = (b == sites - 1) ? 0 : ring_start[b+1];

    // Handlers end in a return
    for (int h = 0; h < FAR_HANDLERS; h++) begin
      place_at = (h % 2 == 0) ? BOOT + FAR_ABOVE + 64'(h) * 64'h1_0000 :
          BOOT - FAR_BELOW + 64'(h) * 64'h1000;
      handler[h] = emit(4, CFI_NONE);
      k = emit(4, CFI_BRANCH, -1, LOOP, 3);
      i_target[k] = k + 2;
      void'(emit(4, CFI_NONE));
      void'(emit(4, CFI_RET));
    end

    // An indirect jump goes to a tail that jumps back indirectly
    for (int b = 0; b < sites; b++) begin
      k = site[b];
      i_alts[k] = (b % 3 == 0) ? 2 : 1;
      for (int a = 0; a < i_alts[k]; a++) begin
        if (i_cfi[k] == CFI_ICALL) begin
          i_alt[k][a] = handler[(b+a)%FAR_HANDLERS];
        end else begin
          place_at = BOOT + FAR_ABOVE + 64'h10_0000 + 64'(b) * 64'h200 + 64'(a) * 64'h40;
          i_alt[k][a] = emit(4, CFI_NONE);
          void'(emit(2, CFI_NONE));
          void'(emit(4, CFI_IJUMP));
          i_alts[n_instr-1] = 1;
          i_alt[n_instr-1][0] = back[b];
        end
      end
    end
    finish_program();
  endfunction

  function automatic bit far_from(bit [63:0] start, bit [63:0] target);
    bit [42:0] distance = target[63:21] - start[63:21];
    return distance != 43'd0 && distance != 43'd1 && distance != '1;
  endfunction

  // ARCHITECTURAL EXECUTION
  bit [63:0] arch_stack      [$];
  int        max_depth = 256;

  function automatic bit branch_taken(int k);
    int n = i_count[k]++;
    case (i_mode[k])
      ALWAYS: return 1;
      NEVER: return 0;
      LOOP: return (n % i_param[k]) != i_param[k] - 1;
      RANDOM: return ((longint'(n) * 64'd2654435761 + longint'(k) * 40503) >> 7) % 3 == 0;
      DEPTH: return arch_stack.size() >= i_param[k];
      FIRST_NOT: return n >= i_param[k];
      default: return 0;
    endcase
  endfunction

  // Executes instruction k; returns taken and the target address
  function automatic bit execute(int k, output bit [63:0] target);
    bit [63:0] next = i_start[k] + 64'(i_len[k]);
    bit [63:0] popped;
    target = next;
    case (i_cfi[k])
      CFI_BRANCH: begin
        if (branch_taken(k)) begin
          target = i_start[i_target[k]];
          return 1;
        end
        return 0;
      end
      CFI_JUMP: target = i_start[i_target[k]];
      CFI_CALL: begin
        target = i_start[i_target[k]];
        arch_stack.push_back(next);
      end
      CFI_IJUMP, CFI_ICALL: begin
        target = i_start[i_alt[k][i_count[k]%i_alts[k]]];
        i_count[k]++;
        if (i_cfi[k] == CFI_ICALL) arch_stack.push_back(next);
      end
      CFI_RET, CFI_RETCALL: begin
        popped = arch_stack.size() > 0 ? arch_stack.pop_back() : i_start[0];
        target = popped;
        if (i_cfi[k] == CFI_RETCALL) arch_stack.push_back(next);
      end
      default:  return 0;
    endcase
    if (arch_stack.size() > max_depth) void'(arch_stack.pop_front());
    return 1;
  endfunction

  function automatic bit [3:0] kind_of(bit [2:0] cfi, bit taken);
    case (cfi)
      CFI_BRANCH: return taken ? KIND_BRANCH_T : KIND_BRANCH_NT;
      CFI_JUMP: return KIND_JUMP;
      CFI_CALL: return KIND_CALL;
      CFI_IJUMP: return KIND_IJUMP;
      CFI_ICALL: return KIND_ICALL;
      CFI_RET: return KIND_RET;
      CFI_RETCALL: return KIND_RETCALL;
      default: return KIND_REFETCH;
    endcase
  endfunction

  function automatic int instr_ending(bit [63:0] start, int offset);
    int key = int'((start >> 1) + 64'(offset));
    return end_map.exists(key) ? end_map[key] : -1;
  endfunction

  // FTQ AND BACKEND
  typedef struct {
    bit [63:0] start;
    exit_t     exit;
    bit        sweep;
    longint    born;
    bit        final_exit;
    bit        redirected;
    bit [3:0]  kind;
    bit        predicted_return;
  } entry_t;

  entry_t        ftq              [64];
  bit     [ 6:0] alloc_ptr;
  bit     [ 6:0] commit_ptr;
  bit     [ 6:0] resolve_ptr;
  bit     [63:0] expect_start;
  bit            redirect_pending;
  bit     [ 6:0] redirect_ptr;
  bit     [ 3:0] redirect_offset;
  bit     [ 3:0] redirect_kind;
  bit     [63:0] redirect_target;
  longint        redirect_at;
  longint        now;
  bit            commit_offered;  // offered and not yet taken
  longint        commit_hold_until;  // no new commit offer before this cycle

  // Statistics
  int n_p1_writes, n_p2, n_redirects, n_commits, n_drops, n_btb_taken;
  int n_return_wrong, n_return_right, n_resets, n_cm_stalls, n_p3;
  int probe_return_wrong, probe_return_right, n_first_block, n_sweep_redirects;
  int n_far, n_far_right, n_far_p3;
  bit [63:0] first_blocks[$];

  // a is beyond b when it lies 1 to 64 entries after it
  function automatic bit ptr_after(bit [6:0] a, bit [6:0] b);
    return 7'(a - b) >= 7'd1 && 7'(a - b) <= 7'd64;
  endfunction

  function automatic void ftq_reset();
    alloc_ptr = 0;
    commit_ptr = 0;
    resolve_ptr = 0;
    expect_start = BOOT;
    redirect_pending = 0;
    arch_stack.delete();
  endfunction

  // Resolves one on-path block against the program
  function automatic void resolve(bit [6:0] ptr);
    entry_t e = ftq[ptr[5:0]];
    bit [63:0] target;
    bit taken;
    int k;
    if (e.start != expect_start) begin
      $display("FAIL testbench lost the path at entry %0d: %h expected %h", ptr, e.start,
               expect_start);
      $finish(1);
    end
    for (int o = 0; o <= e.exit.offset; o++) begin
      k = instr_ending(e.start, o);
      if (k < 0) continue;
      taken = execute(k, target);
      if ((i_cfi[k] == CFI_IJUMP || i_cfi[k] == CFI_ICALL) && far_from(e.start, target) &&
          !e.sweep) begin
        n_far++;
        if (o == e.exit.offset && e.exit.taken && target == e.exit.target) n_far_right++;
      end
      if (i_cfi[k] == CFI_RET && e.exit.taken && o == e.exit.offset && e.exit.cfi == CFI_RET) begin
        if (target == e.exit.target) n_return_right++;
        else begin
          n_return_wrong++;
        end
        if (test_name == "ras" && i_count[ras_guard] >= 6) begin
          if (target == e.exit.target) probe_return_right++;
          else probe_return_wrong++;
        end
      end
      if (taken) begin
        if (!(o == e.exit.offset && e.exit.taken && target == e.exit.target)) begin
          schedule(ptr, 4'(o), kind_of(i_cfi[k], 1), target);
        end else if ($urandom_range(0, 199) == 0 && test_name == "random") begin
          schedule(ptr, 4'(o), ($urandom_range(0, 1) != 0) ? KIND_EXCEPT : KIND_REFETCH, target);
        end
        expect_start = target;
        return;
      end
      if (o == e.exit.offset && e.exit.taken) begin
        schedule(ptr, 4'(o), kind_of(i_cfi[k], 0), target);
        expect_start = target;
        return;
      end
    end
    if (e.exit.taken) begin
      // The predicted exit is the first half of an instruction
      schedule(ptr, e.exit.offset, KIND_REFETCH, e.start + 64'(2 * int'(e.exit.offset)));
      expect_start = e.start + 64'(2 * int'(e.exit.offset));
      return;
    end
    expect_start = after_offset(e.start, e.exit.offset);
  endfunction

  function automatic void schedule(bit [6:0] ptr, bit [3:0] offset, bit [3:0] kind,
                                   bit [63:0] target);
    redirect_pending = 1;
    redirect_ptr = ptr;
    redirect_offset = offset;
    redirect_kind = kind;
    redirect_target = target;
    redirect_at = now + $urandom_range(delay_min, delay_max);
  endfunction

  // Predecode records of a committed block
  function automatic void records(entry_t e, output bit [1:0] valid, output bit [7:0] offsets,
                                  output bit [5:0] cfis, output bit [127:0] targets,
                                  output bit more);
    int found = 0;
    valid = 0;
    offsets = 0;
    cfis = 0;
    targets = 0;
    more = 0;
    for (int o = 0; o <= e.exit.offset; o++) begin
      int k = instr_ending(e.start, o);
      if (k < 0 || i_cfi[k] == CFI_NONE) continue;
      if (found == 2) begin
        more = 1;
        break;
      end
      valid[found] = 1;
      offsets[found*4+:4] = 4'(o);
      cfis[found*3+:3] = i_cfi[k];
      if (i_cfi[k] == CFI_BRANCH || i_cfi[k] == CFI_JUMP || i_cfi[k] == CFI_CALL)
        targets[found*64+:64] = i_start[i_target[k]];
      found++;
    end
  endfunction

  function automatic bit [2:0] cfi_of_kind(bit [3:0] kind);
    case (kind)
      KIND_BRANCH_NT, KIND_BRANCH_T: return CFI_BRANCH;
      KIND_JUMP: return CFI_JUMP;
      KIND_CALL: return CFI_CALL;
      KIND_IJUMP: return CFI_IJUMP;
      KIND_ICALL: return CFI_ICALL;
      KIND_RET: return CFI_RET;
      KIND_RETCALL: return CFI_RETCALL;
      default: return CFI_NONE;
    endcase
  endfunction

  // MAIN LOOP
  int        since_reset;
  int loop_streak, loop_best;
  int gap, gap_bad, gap_seen;
  longint last_write;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    stall_pct = 20;
    commit_stall_pct = 20;
    delay_min = 3;
    delay_max = 12;
    reset_at = -1;
    void'($urandom(seed));
    case (test_name)
      "random": begin
        random_program(1500);
        max_depth = 24;
        reset_at  = cycles / 2;
      end
      "loop": begin
        loop_program();
        stall_pct = 0;
        commit_stall_pct = 0;
      end
      "bubble": begin
        ring_program(80);
        stall_pct = 0;
        commit_stall_pct = 0;
      end
      "ras": begin
        ras_program();
        delay_min = 60;
        delay_max = 70;
      end
      "far": begin
        far_program(40);
        reset_at = cycles / 2;
      end
      default: begin
        $display("FAIL unknown test %s", test_name);
        $finish(1);
      end
    endcase

    ftq_reset();
    now = 0;
    since_reset = 0;
    last_write = -1;

    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      now = c;

      // RESET
      if (rst) since_reset = 0;
      else since_reset++;
      rst = (c < 3) || (reset_at >= 0 && c >= reset_at && c < reset_at + 3);
      if (rst) begin
        ftq_reset();
        commit_offered = 0;
        commit_hold_until = 0;
        if (c == reset_at) n_resets++;
      end

      // STIMULUS
      // The FTQ is ready whenever it has a free entry, so P1 waits only on a full queue, which
      // the commit holds below bring about.
      ftq_alloc_ready = !rst && (7'(alloc_ptr - commit_ptr) < 7'd64);
      if (!rst && stall_pct != 0 && now >= commit_hold_until &&
          $urandom_range(0, 9999) < stall_pct)
        commit_hold_until = now + $urandom_range(40, 120);
      ftq_alloc_ptr = alloc_ptr;
      ftq_rec_valid = 0;
      if (!rst && redirect_pending && now >= redirect_at &&
          !(7'(alloc_ptr - commit_ptr) == 7'd64 && 7'(redirect_ptr + 1) == alloc_ptr)) begin
        entry_t e;
        e = ftq[redirect_ptr[5:0]];
        ftq_rec_valid = 1;
        ftq_rec_src = 0;
        ftq_rec_ptr = redirect_ptr;
        ftq_rec_offset = redirect_offset;
        ftq_rec_kind = redirect_kind;
        ftq_rec_target = redirect_target;
        ftq_rec_start = e.start;
      end
      ftq_cm_valid = 0;
      // an offer stays until bp_cm_ready takes it
      if (!rst && commit_ptr != resolve_ptr && ftq[commit_ptr[5:0]].final_exit &&
          ftq[commit_ptr[5:0]].born <= now - 4 &&
          (commit_offered || (now >= commit_hold_until &&
                              $urandom_range(0, 99) >= commit_stall_pct))) begin
        entry_t e;
        e = ftq[commit_ptr[5:0]];
        ftq_cm_valid = 1;
        ftq_cm_ptr = commit_ptr;
        ftq_cm_start = e.start;
        ftq_cm_taken = e.exit.taken;
        ftq_cm_offset = e.exit.offset;
        ftq_cm_cfi = e.exit.cfi;
        ftq_cm_target = e.exit.target;
        ftq_cm_redirected = e.redirected;
        ftq_cm_kind = e.kind;
        ftq_cm_sweep = e.sweep;
        records(e, ftq_cm_br_valid, ftq_cm_br_offset, ftq_cm_br_cfi, ftq_cm_br_target,
                ftq_cm_br_more);
      end

      #1;
      if (dut.u_tlm_bpu.mismatches != 0) break;

      // FTQ UPDATE (the bound model has checked these outputs)
      if (!rst) begin
        if (ftq_rec_valid) begin
          entry_t e;
          e = ftq[redirect_ptr[5:0]];
          e.exit.offset = redirect_offset;
          e.exit.cfi = cfi_of_kind(redirect_kind);
          e.exit.taken = !(redirect_kind == KIND_BRANCH_NT);
          e.exit.target = redirect_target;
          e.redirected = 1;
          e.kind = redirect_kind;
          e.final_exit = 1;
          ftq[redirect_ptr[5:0]] = e;
          alloc_ptr = redirect_ptr + 1;
          resolve_ptr = alloc_ptr;
          expect_start = redirect_target;
          redirect_pending = 0;
          n_redirects++;
          if (since_reset < SWEEP_CYCLES) n_sweep_redirects++;
          foreach (first_blocks[b]) if (e.start == first_blocks[b]) n_first_block++;
        end else if (bp_p3_valid) begin
          entry_t e;
          e = ftq[bp_p3_ptr[5:0]];
          e.exit = '{bp_p3_taken, bp_p3_offset, bp_p3_cfi, bp_p3_target};
          ftq[bp_p3_ptr[5:0]] = e;
          alloc_ptr = bp_p3_ptr + 1;
          if (ptr_after(resolve_ptr, alloc_ptr)) resolve_ptr = alloc_ptr;
          n_p3++;
          if (far_from(e.start, bp_p3_target)) n_far_p3++;
        end else if (bp_p2_valid) begin
          entry_t e;
          e = ftq[bp_p2_ptr[5:0]];
          e.exit = '{bp_p2_taken, bp_p2_offset, bp_p2_cfi, bp_p2_target};
          ftq[bp_p2_ptr[5:0]] = e;
          alloc_ptr = bp_p2_ptr + 1;
          n_p2++;
          if (bp_p2_taken) n_btb_taken++;
        end else if (bp_p1_valid && ftq_alloc_ready) begin
          entry_t e;
          e.start = bp_p1_start;
          e.exit = '{bp_p1_taken, bp_p1_offset, bp_p1_cfi, bp_p1_target};
          e.sweep = bp_p1_sweep;
          e.born = now;
          e.final_exit = 0;
          e.redirected = 0;
          e.kind = 0;
          ftq[alloc_ptr[5:0]] = e;
          alloc_ptr = alloc_ptr + 1;
          n_p1_writes++;
          if (last_write >= 0) begin
            gap = int'(now - last_write);
          end
          last_write = now;
        end
        if (ftq_cm_valid && bp_cm_ready) begin
          commit_ptr = commit_ptr + 1;
          n_commits++;
        end
        if (bp_ras_drop) n_drops++;
        if (ftq_cm_valid && !bp_cm_ready) n_cm_stalls++;
        commit_offered = ftq_cm_valid && !bp_cm_ready;

        // Resolve blocks that P2 and P3 can no longer change
        while (!redirect_pending && resolve_ptr != alloc_ptr &&
               ftq[resolve_ptr[5:0]].born <= now - 2) begin
          resolve(resolve_ptr);
          if (!redirect_pending || redirect_ptr != resolve_ptr)
            ftq[resolve_ptr[5:0]].final_exit = 1;
          resolve_ptr = resolve_ptr + 1;
          if (redirect_pending) break;
        end
        if (redirect_pending && resolve_ptr != 7'(redirect_ptr + 1)) begin
          $display("FAIL testbench resolve order");
          $finish(1);
        end
      end
      measure();
    end

    report();
  end

  // TARGET 2 MEASUREMENT
  int window_cycles, window_taken, window_writes, window_p2;
  function automatic void measure();
    if (now < cycles / 2 || rst) return;
    window_cycles++;
    if (bp_p1_valid && ftq_alloc_ready && !ftq_rec_valid && !bp_p2_valid && !bp_p3_valid) begin
      window_writes++;
      if (bp_p1_taken) window_taken++;
    end
    if (bp_p2_valid) window_p2++;
  endfunction

  task automatic report();
    bit ok = dut.u_tlm_bpu.mismatches == 0 && dut.u_tlm_bpu.blocks_compared != 0;
    $display(
        "bpu %s seed %0d: %0d cycles, %0d writes, %0d overrides (%0d taken), %0d redirects, %0d commits, %0d drops, %0d resets, returns %0d right %0d wrong",
        test_name, seed, cycles, n_p1_writes, n_p2, n_btb_taken, n_redirects, n_commits, n_drops,
        n_resets, n_return_right, n_return_wrong);
    if (n_commits == 0) ok = 0;
    case (test_name)
      "random": begin
        $display("%0d redirects during the init sweep, %0d commit cycles held by a full queue",
                 n_sweep_redirects, n_cm_stalls);
        if (n_p2 == 0 || n_redirects == 0 || n_resets == 0 || n_sweep_redirects == 0 ||
            n_return_right == 0) begin
          $display(
              "random traffic did not reach overrides, redirects, sweep redirects, returns and a reset");
          ok = 0;
        end
      end
      "loop": begin
        $display("target 2 micro BTB: %0d taken blocks in %0d cycles", window_taken, window_cycles);
        if (window_taken != window_cycles) ok = 0;
      end
      "bubble": begin
        $display("target 2 main BTB: %0d blocks, %0d overrides in %0d cycles", window_writes,
                 window_p2, window_cycles);
        if (window_p2 != window_writes || (window_cycles - 2 * window_writes) > 1 ||
            (window_cycles - 2 * window_writes) < -1)
          ok = 0;
      end
      "ras": begin
        $display(
            "after the wrong-path overflows: %0d returns right, %0d wrong; %0d redirects in first blocks after a call or return",
            probe_return_right, probe_return_wrong, n_first_block);
        if (n_drops == 0 || probe_return_wrong != 0 || probe_return_right < 50 || n_first_block == 0) begin
          $display("no dropped push, an inexact repair, or too few returns");
          ok = 0;
        end
      end
      "far": begin
        $display(
            "far indirect exits: %0d executed after the sweep, %0d predicted right, %0d P3 overrides to a far target",
            n_far, n_far_right, n_far_p3);
        if (n_far < 1000 || n_far_p3 < 100 || 5 * n_far_right < 2 * n_far) begin
          $display("too few far exits or P3 overrides, or fewer than 40%% predicted right");
          ok = 0;
        end
      end
      default: ;
    endcase
    if (dut.u_tlm_bpu.mismatches != 0)
      $display("%0d mismatches against the model", dut.u_tlm_bpu.mismatches);
    if (ok) begin
      $display("PASS bpu_%s", test_name);
      $finish(0);
    end else begin
      $display("FAIL bpu_%s", test_name);
      $fatal(1);
    end
  endtask

endmodule

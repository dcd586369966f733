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

  // WORK OF THE NEXT CYCLE
  logic                     restore_pending;
  int                       restore_ptr;
  ras_op_e                  restore_op;
  logic [`DMI_VA_W-1:0]     restore_addr;
  logic                     commit_pending;
  int                       commit_entry;
  ras_op_e                  commit_op;
  logic [`DMI_VA_W-1:0]     commit_addr;

  // RESULTS
  int blocks_compared;
  int taken_compared;  // P1 blocks predicted taken by the micro BTB model
  int overrides_compared;
  int returns_compared;
  int drops_seen;
  int commits_seen;
  int mismatches;

  function automatic int slot(input int ptr);
    return ptr % FTQ_ENTRIES;
  endfunction

  function automatic bit is_live(input int ptr);
    return ptr != predict_ptr && !ptr_younger(ptr, ptr_add(predict_ptr, -1, FTQ_ENTRIES), FTQ_ENTRIES)
        && !ptr_younger(commit_ptr, ptr, FTQ_ENTRIES);
  endfunction

  function automatic void report(input string what, input string expected, input string seen);
    mismatches++;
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

  // P2 of one block: checkpoint, return target, push or pop
  function automatic bit ras_p2(input int ptr, input exit_t exit);
    logic [`DMI_VA_W-1:0] predicted;
    checkpoint[slot(ptr)]     = spec;
    meta_write_ptr[slot(ptr)] = spec.write_ptr;
    if (exit.taken && (exit.cfi == `DMI_CFI_RET || exit.cfi == `DMI_CFI_RETCALL)) begin
      predicted = return_prediction();
      returns_compared++;
      if (exit.target !== predicted)
        report($sformatf("P2 return target of entry %0d start %h", ptr, entry_start[slot(ptr)]),
               $sformatf("%h", predicted), $sformatf("%h", exit.target));
    end
    return ras_apply(exit_op(exit), after_offset(entry_start[slot(ptr)], exit.offset));
  endfunction

  // CYCLE
  always @(posedge clk) begin
    exit_t p1_exit;
    exit_t p2_exit;
    exit_t p3_exit;
    exit_t final_exit;
    bit    override;
    bit    expect_drop;
    int    ptr;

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
      train_pending      = 1'b0;
      ubtb_next          = 0;
      for (int i = 0; i < UbtbEntries; i++) ubtb_valid[i] = 1'b0;
      for (int i = 0; i < RAS_COMMITTED; i++) committed_stack[i] = '0;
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
      expect_drop = 1'b0;

      // RESTORE AFTER A RECOVERY
      if (restore_pending) begin
        spec = checkpoint[slot(restore_ptr)];
        spec.top_live = spec.top_live && node_in_range(spec.top);
        expect_drop = ras_apply(restore_op, restore_addr);
        restore_pending = 1'b0;
      end

      // P2 OF THE BLOCK WRITTEN IN THE PREVIOUS CYCLE
      override = 1'b0;
      if (!ftq_rec_valid && p2_ptr_expected >= 0) begin
        ptr = p2_ptr_expected;
        final_exit = entry_exit[slot(ptr)];
        if (bp_p2_valid) begin
          if (int'(bp_p2_ptr) != ptr)
            report("P2 override entry", $sformatf("entry %0d", ptr), $sformatf("entry %0d", bp_p2_ptr));
          if (entry_sweep[slot(ptr)])
            report($sformatf("P2 override of sweep entry %0d", ptr), "none", exit_str(p2_exit));
          if (p2_exit == final_exit)
            report($sformatf("P2 override of entry %0d", ptr), "none for an equal exit", exit_str(p2_exit));
          if (bp_p1_valid)
            report($sformatf("P1 valid beside the P2 override of entry %0d", ptr), "0", "1");
          final_exit = p2_exit;
          entry_exit[slot(ptr)] = p2_exit;
          overrides_compared++;
          predict_ptr    = ptr_add(ptr, 1, FTQ_ENTRIES);
          expected_start = next_start(entry_start[slot(ptr)], p2_exit);
          override       = 1'b1;
        end
        expect_drop = ras_p2(ptr, final_exit) || expect_drop;
      end else if (!ftq_rec_valid && bp_p2_valid) begin
        report("P2 override", "no block in P2", $sformatf("entry %0d", bp_p2_ptr));
      end
      p2_ptr_expected = -1;

      if (bp_p3_valid && !ftq_rec_valid)
        report("P3 override", "none before ITTAGE", $sformatf("entry %0d", bp_p3_ptr));

      if (bp_ras_drop) drops_seen++;
      if (bp_ras_drop !== expect_drop)
        report($sformatf("return stack drop with %0d live nodes", live_nodes()),
               $sformatf("%0d", expect_drop), $sformatf("%0d", bp_ras_drop));

      // COMMIT TRAINING FORMED FROM THE PREVIOUS CYCLE
      if (commit_pending) begin
        bottom_ptr = meta_write_ptr[slot(commit_entry)];
        if (commit_op == RAS_POP || commit_op == RAS_POP_PUSH)
          committed_position = (committed_position + RAS_COMMITTED - 1) % RAS_COMMITTED;
        if (commit_op == RAS_PUSH || commit_op == RAS_POP_PUSH) begin
          committed_position = (committed_position + 1) % RAS_COMMITTED;
          committed_stack[committed_position] = commit_addr;
        end
        spec.top_live  = spec.top_live && node_in_range(spec.top);
        commit_pending = 1'b0;
      end

      // COMMIT
      if (ftq_cm_valid && bp_cm_ready) begin
        commits_seen++;
        if (int'(ftq_cm_ptr) != commit_ptr || !is_live(commit_ptr))
          report("commit order", $sformatf("entry %0d", commit_ptr), $sformatf("entry %0d", ftq_cm_ptr));
        commit_pending = 1'b1;
        commit_entry   = commit_ptr;
        commit_op      = (ftq_cm_redirected && ftq_cm_kind == `DMI_KIND_EXCEPT) ? RAS_NONE
                       : exit_op('{ftq_cm_taken, ftq_cm_offset, ftq_cm_cfi, ftq_cm_target});
        commit_addr    = after_offset(ftq_cm_start, ftq_cm_offset);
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

      // P1 WRITE
      if (!override && bp_p1_valid && ftq_alloc_ready) begin
        ptr = predict_ptr;
        blocks_compared++;
        if (int'(ftq_alloc_ptr) != ptr)
          report("allocation pointer", $sformatf("%0d", ptr), $sformatf("%0d", ftq_alloc_ptr));
        if (bp_p1_start !== expected_start)
          report($sformatf("P1 start of entry %0d", ptr), $sformatf("%h", expected_start),
                 $sformatf("%h", bp_p1_start));
        if (bp_p1_sweep !== (cycle < SWEEP_CYCLES))
          report($sformatf("sweep flag of entry %0d", ptr), $sformatf("%0d", cycle < SWEEP_CYCLES),
                 $sformatf("%0d", bp_p1_sweep));
        if (bp_p1_sweep && (p1_exit.taken || p1_exit.offset != 4'd15 || p1_exit.cfi != `DMI_CFI_NONE))
          report($sformatf("sweep exit of entry %0d", ptr), "fall through", exit_str(p1_exit));
        if (!bp_p1_sweep && ubtb_predict(bp_p1_start).taken) taken_compared++;
        if (!bp_p1_sweep && p1_exit !== ubtb_predict(bp_p1_start))
          report($sformatf("P1 exit of entry %0d start %h", ptr, bp_p1_start),
                 exit_str(ubtb_predict(bp_p1_start)), exit_str(p1_exit));
        entry_start[slot(ptr)] = bp_p1_start;
        entry_exit[slot(ptr)]  = p1_exit;
        entry_sweep[slot(ptr)] = bp_p1_sweep;
        predict_ptr     = ptr_add(ptr, 1, FTQ_ENTRIES);
        expected_start  = next_start(bp_p1_start, p1_exit);
        p2_ptr_expected = ptr;
      end

      // MICRO BTB WRITE FORMED IN THIS CYCLE
      if (train_pending) begin
        ubtb_train(train_start, train_exit);
        train_pending = 1'b0;
      end
      if (ftq_cm_valid && bp_cm_ready && !ftq_cm_sweep
          && !(ftq_cm_redirected && ftq_cm_kind == `DMI_KIND_EXCEPT)) begin
        train_pending = 1'b1;
        train_start   = ftq_cm_start;
        train_exit    = '{ftq_cm_taken, ftq_cm_offset, ftq_cm_cfi, ftq_cm_target};
      end
      cycle++;
    end
  end

  // SUMMARY
  final begin
    $display("tlm_bpu: %0d blocks compared (%0d taken in P1), %0d overrides, %0d return targets, %0d commits, %0d drops, %0d mismatches",
             blocks_compared, taken_compared, overrides_compared, returns_compared, commits_seen, drops_seen,
             mismatches);
    if (blocks_compared == 0) $display("FAIL tlm_bpu: no block was compared");
  end

endmodule

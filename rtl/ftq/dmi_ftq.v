// Fetch target queue with redirect arbitration, fetch requests and commit.
`include "dmi_defs.vh"

module dmi_ftq #(
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W   = 6
) (
    input wire clk,
    input wire rst,

    // BACKEND REDIRECT
    input  wire                     s_redirect_valid,
    output wire                     s_redirect_ready,
    input  wire [    FTQ_IDX_W-1:0] s_redirect_idx,
    input  wire [`DMI_HW_IDX_W-1:0] s_redirect_offset,
    input  wire [  `DMI_KIND_W-1:0] s_redirect_kind,
    input  wire [    `DMI_VA_W-1:0] s_redirect_target,

    // COMMIT
    input  wire                 s_commit_valid,
    output wire                 s_commit_ready,
    input  wire [FTQ_IDX_W-1:0] s_commit_idx,

    // PREDICTION WRITES
    output wire                     ftq_alloc_ready,
    output wire [      FTQ_IDX_W:0] ftq_alloc_ptr,
    input  wire                     bp_p1_valid,
    input  wire [    `DMI_VA_W-1:0] bp_p1_start,
    input  wire                     bp_p1_taken,
    input  wire [`DMI_HW_IDX_W-1:0] bp_p1_offset,
    input  wire [   `DMI_CFI_W-1:0] bp_p1_cfi,
    input  wire [    `DMI_VA_W-1:0] bp_p1_target,
    input  wire                     bp_p1_sweep,
    input  wire                     bp_p2_valid,
    input  wire [      FTQ_IDX_W:0] bp_p2_ptr,
    input  wire                     bp_p2_taken,
    input  wire [`DMI_HW_IDX_W-1:0] bp_p2_offset,
    input  wire [   `DMI_CFI_W-1:0] bp_p2_cfi,
    input  wire [    `DMI_VA_W-1:0] bp_p2_target,
    input  wire                     bp_p3_valid,
    input  wire [      FTQ_IDX_W:0] bp_p3_ptr,
    input  wire                     bp_p3_taken,
    input  wire [`DMI_HW_IDX_W-1:0] bp_p3_offset,
    input  wire [   `DMI_CFI_W-1:0] bp_p3_cfi,
    input  wire [    `DMI_VA_W-1:0] bp_p3_target,

    // RECOVERY TO PREDICTION
    output wire                     ftq_rec_valid,
    output wire [   `DMI_SRC_W-1:0] ftq_rec_src,
    output wire [      FTQ_IDX_W:0] ftq_rec_ptr,
    output wire [`DMI_HW_IDX_W-1:0] ftq_rec_offset,
    output wire [  `DMI_KIND_W-1:0] ftq_rec_kind,
    output wire [    `DMI_VA_W-1:0] ftq_rec_target,
    output wire [    `DMI_VA_W-1:0] ftq_rec_start,

    // COMMIT TO TRAINING
    output wire                       ftq_cm_valid,
    input  wire                       bp_cm_ready,
    output wire [        FTQ_IDX_W:0] ftq_cm_ptr,
    output wire [      `DMI_VA_W-1:0] ftq_cm_start,
    output wire                       ftq_cm_taken,
    output wire [  `DMI_HW_IDX_W-1:0] ftq_cm_offset,
    output wire [     `DMI_CFI_W-1:0] ftq_cm_cfi,
    output wire [      `DMI_VA_W-1:0] ftq_cm_target,
    output wire                       ftq_cm_redirected,
    output wire [    `DMI_KIND_W-1:0] ftq_cm_kind,
    output wire                       ftq_cm_sweep,
    output wire [                1:0] ftq_cm_br_valid,
    output wire [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset,
    output wire [   2*`DMI_CFI_W-1:0] ftq_cm_br_cfi,
    output wire [    2*`DMI_VA_W-1:0] ftq_cm_br_target,
    output wire                       ftq_cm_br_more,

    // FETCH REQUESTS
    output wire                 ftq_f0_valid,
    input  wire                 ic_f0_ready,
    output wire [  FTQ_IDX_W:0] ftq_f0_ptr,
    output wire [`DMI_VA_W-1:0] ftq_f0_start,
    output wire                 ftq_f0_redirect,
    output wire                 ftq_f0_pdr,
    output wire [`DMI_VA_W-1:0] ftq_f0_read_start,
    output wire [`DMI_HW_IDX_W-1:0] ftq_f0_offset,
    output wire                     ftq_target_exit_valid,
    output wire [`DMI_HW_IDX_W-1:0] ftq_target_offset,
    input  wire                     ic_whole_valid,
    input  wire [      FTQ_IDX_W:0] ic_whole_ptr,

    // FLUSHES
    output wire               ftq_flush_all,
    output wire               ftq_partial_flush,
    output wire [FTQ_IDX_W:0] ftq_partial_flush_ptr,

    // OVERRIDE EXIT
    output wire                     ftq_ovr_valid,
    output wire [      FTQ_IDX_W:0] ftq_ovr_ptr,
    output wire [`DMI_HW_IDX_W-1:0] ftq_ovr_offset,

    // EXIT RECORD READS
    input  wire [      FTQ_IDX_W:0] dl_d1_ptr,
    input  wire                     dl_d2_load,
    output wire [    `DMI_VA_W-1:0] ftq_d1_start,
    output wire                     ftq_d1_taken,
    output wire [`DMI_HW_IDX_W-1:0] ftq_d1_offset,
    output wire [    `DMI_VA_W-1:0] ftq_d1_target,
    output wire [    `DMI_VA_W-1:0] ftq_d2_target,

    // PREDECODE BRANCH RECORDS
    input wire                       dl_pd_valid,
    input wire [        FTQ_IDX_W:0] dl_pd_ptr,
    input wire [                1:0] dl_pd_br_valid,
    input wire [2*`DMI_HW_IDX_W-1:0] dl_pd_br_offset,
    input wire [   2*`DMI_CFI_W-1:0] dl_pd_br_cfi,
    input wire [    2*`DMI_VA_W-1:0] dl_pd_br_target,
    input wire                       dl_pd_br_more,

    // PREDECODE REDIRECT
    input  wire                     dl_pdr_valid,
    output wire                     ftq_pdr_ready,
    input  wire [      FTQ_IDX_W:0] dl_pdr_ptr,
    input  wire                     dl_pdr_taken,
    input  wire [`DMI_HW_IDX_W-1:0] dl_pdr_offset,
    input  wire [   `DMI_CFI_W-1:0] dl_pdr_cfi,
    input  wire [    `DMI_VA_W-1:0] dl_pdr_target,

    // PREFETCH WALK
    output wire [      FTQ_IDX_W:0] ftq_pf_ptr,
    output wire [      FTQ_IDX_W:0] ftq_fetch_ptr,
    output wire [      FTQ_IDX_W:0] ftq_predict_ptr,
    output wire                     ftq_pf_flush,
    input  wire [      FTQ_IDX_W:0] pf_rd_ptr,
    output wire [    `DMI_VA_W-1:0] ftq_pf_start,
    output wire                     ftq_pf_taken,
    output wire [`DMI_HW_IDX_W-1:0] ftq_pf_offset,
    input  wire                     pf_advance,
    input  wire                     pf_stop_valid,
    input  wire [      FTQ_IDX_W:0] pf_stop_ptr,

    // FENCE
    input wire fn_flush
);

  localparam PTR_W = FTQ_IDX_W + 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] PTR_TWO = 2;
  localparam [PTR_W:0] ENTRY_COUNT = 1 << FTQ_IDX_W;
  localparam [`DMI_HW_IDX_W-1:0] FULL_OFFSET = {`DMI_HW_IDX_W{1'b1}};
  localparam RECORD_W = 2 + 2 * `DMI_HW_IDX_W + 2 * `DMI_CFI_W + 2 * `DMI_VA_W + 1;

  `include "dmi_block_end.vh"

  // a is younger than b
  function automatic is_younger;
    input [PTR_W-1:0] a;
    input [PTR_W-1:0] b;
    reg [PTR_W-1:0] distance;
    begin
      distance   = a - b;
      is_younger = (distance != {PTR_W{1'b0}}) && ({1'b0, distance} <= ENTRY_COUNT);
    end
  endfunction

  // POINTERS
  reg [PTR_W-1:0] commit_ptr_reg;
  reg [PTR_W-1:0] commit_ptr_next;
  reg [PTR_W-1:0] fetch_ptr_reg;
  reg [PTR_W-1:0] fetch_ptr_next;
  reg [PTR_W-1:0] predict_ptr_reg;
  reg [PTR_W-1:0] predict_ptr_next;
  reg target_pending_reg;  // entry at predict was fetched as a redirect target
  reg target_pending_next;
  reg fetch_halt_reg;  // fence seen, waiting for the backend redirect
  reg fetch_halt_next;
  reg full_reg;  // FTQ_ENTRIES entries live
  reg full_next;
  reg [FTQ_IDX_W-1:0] youngest_idx_reg;  // predict pointer less one
  reg [FTQ_IDX_W-1:0] youngest_idx_next;

  // ENTRY FIELDS
  reg [`DMI_VA_W-1:0] start_mem[0:FTQ_ENTRIES-1];
  reg [`DMI_VA_W-1:0] target_mem[0:FTQ_ENTRIES-1];
  reg [`DMI_HW_IDX_W-1:0] offset_mem[0:FTQ_ENTRIES-1];
  reg [`DMI_CFI_W-1:0] cfi_mem[0:FTQ_ENTRIES-1];
  reg [`DMI_KIND_W-1:0] kind_mem[0:FTQ_ENTRIES-1];
  reg [FTQ_ENTRIES-1:0] taken_reg;
  reg [FTQ_ENTRIES-1:0] taken_next;
  reg [FTQ_ENTRIES-1:0] redirected_reg;
  reg [FTQ_ENTRIES-1:0] redirected_next;
  reg [FTQ_ENTRIES-1:0] sweep_reg;
  reg [FTQ_ENTRIES-1:0] sweep_next;
  reg [FTQ_ENTRIES-1:0] recorded_reg;  // predecode records written
  reg [FTQ_ENTRIES-1:0] recorded_next;

  // OCCUPANCY
  wire [PTR_W-1:0] occupancy = predict_ptr_reg - commit_ptr_reg;
  wire queue_empty = occupancy == {PTR_W{1'b0}};
  wire [PTR_W-1:0] youngest_ptr = predict_ptr_reg - PTR_ONE;

  // LIVE RANGE CHECKS
  // Masks from the pointer registers stand in for an age compare per request
  wire [FTQ_IDX_W-1:0] commit_idx = commit_ptr_reg[FTQ_IDX_W-1:0];
  wire commit_wrap = commit_ptr_reg[FTQ_IDX_W];
  wire [FTQ_ENTRIES-1:0] from_commit = {FTQ_ENTRIES{1'b1}} << commit_idx;
  wire [FTQ_ENTRIES-1:0] below_predict = ~({FTQ_ENTRIES{1'b1}} << predict_ptr_reg[FTQ_IDX_W-1:0]);
  wire [FTQ_ENTRIES-1:0] live_mask = (commit_wrap == predict_ptr_reg[FTQ_IDX_W]) ?
      (from_commit & below_predict) : (from_commit | below_predict);
  wire [FTQ_ENTRIES-1:0] wrap_mask = commit_wrap ? from_commit : ~from_commit;
  wire [2*FTQ_ENTRIES-1:0] live_ptr_mask = {live_mask & wrap_mask, live_mask & ~wrap_mask};
  wire [PTR_W-1:0] redirect_ptr = {wrap_mask[s_redirect_idx], s_redirect_idx};
  wire [PTR_W-1:0] commit_read_ptr = {wrap_mask[s_commit_idx], s_commit_idx};

  wire pdr_live = live_ptr_mask[dl_pdr_ptr];
  wire p3_live = live_ptr_mask[bp_p3_ptr];
  wire p2_live = live_ptr_mask[bp_p2_ptr];
  wire record_live = live_ptr_mask[dl_pd_ptr];

  // HANDSHAKES
  // The target of a redirect from the youngest entry of a full queue has no
  // entry to go into, so the redirect waits for the next commit. A backend
  // redirect always names a live entry, so its transfer needs no live check.
  // Reset reaches no ready here. Every register behind these ports is reset
  // in the same cycle, and the top level holds the block's ports low.
  // The ready is one compare of the index with registers. It gates only
  // enables, and every select of the redirect's data takes the valid alone.
  assign s_redirect_ready = !(full_reg && (s_redirect_idx == youngest_idx_reg));
  assign ftq_pdr_ready = !(full_reg && (dl_pdr_ptr == youngest_ptr));
  assign ftq_alloc_ready = !full_reg;
  assign ftq_alloc_ptr = predict_ptr_reg;

  // REDIRECT ARBITRATION
  wire backend_fire = s_redirect_valid && s_redirect_ready;
  wire backend_sel = s_redirect_valid;  // data selects, also while the redirect waits
  wire pdr_request = dl_pdr_valid && ftq_pdr_ready && pdr_live;
  wire p3_request = bp_p3_valid && p3_live;
  wire p2_request = bp_p2_valid && p2_live;

  wire p2_older_than_p3 = is_younger(bp_p3_ptr, bp_p2_ptr);

  // The block in D2 has passed P3, so a predecode redirect is never younger
  // than an override of its cycle. Both redirects are arbitrated without the
  // P2 and P3 terms, which keeps the override off the F0 and flush outputs.
  // A backend redirect that waits also holds back a predecode redirect, so
  // that the restart selects need no ready. The backend redirect names the
  // youngest entry then, and it drops the corrected block once it transfers.
  wire pdr_win = !backend_sel && pdr_request;
  wire restart = backend_fire || pdr_win;
  wire p3_win = !restart && p3_request && !(p2_request && p2_older_than_p3);
  wire p2_win = !restart && p2_request && !(p3_request && !p2_older_than_p3);

  wire [PTR_W-1:0] restart_ptr = backend_sel ? redirect_ptr : dl_pdr_ptr;
  wire [`DMI_VA_W-1:0] restart_target = backend_sel ? s_redirect_target : dl_pdr_target;
  wire override_win = p3_win || p2_win;
  wire [PTR_W-1:0] override_ptr = p3_win ? bp_p3_ptr : bp_p2_ptr;

  // EXTENDED EXIT
  // An override that moves its block's exit past the first line extends the
  // block beyond what the L1I may have fetched. The old exit is read at the
  // request pointer, which leaves registers, so only the offset compare
  // follows the override.
  wire [FTQ_IDX_W-1:0] p2_idx = bp_p2_ptr[FTQ_IDX_W-1:0];
  wire [FTQ_IDX_W-1:0] p3_idx = bp_p3_ptr[FTQ_IDX_W-1:0];
  wire p2_extend = !past_line(start_mem[p2_idx][5:1], offset_mem[p2_idx]) &&
      past_line(start_mem[p2_idx][5:1], bp_p2_offset);
  wire p3_extend = !past_line(start_mem[p3_idx][5:1], offset_mem[p3_idx]) &&
      past_line(start_mem[p3_idx][5:1], bp_p3_offset);
  wire truncate = restart || override_win;
  wire [FTQ_IDX_W-1:0] truncate_idx = restart ? restart_ptr[FTQ_IDX_W-1:0] :
      override_ptr[FTQ_IDX_W-1:0];

  // RESOLVED EXIT OF A BACKEND REDIRECT
  reg backend_taken;
  reg [`DMI_CFI_W-1:0] backend_cfi;
  always @(*) begin
    backend_taken = 1'b1;
    case (s_redirect_kind)
      `DMI_KIND_BRANCH_NT: begin
        backend_taken = 1'b0;
        backend_cfi   = `DMI_CFI_BRANCH;
      end
      `DMI_KIND_BRANCH_T: backend_cfi = `DMI_CFI_BRANCH;
      `DMI_KIND_JUMP: backend_cfi = `DMI_CFI_JUMP;
      `DMI_KIND_CALL: backend_cfi = `DMI_CFI_CALL;
      `DMI_KIND_IJUMP: backend_cfi = `DMI_CFI_IJUMP;
      `DMI_KIND_ICALL: backend_cfi = `DMI_CFI_ICALL;
      `DMI_KIND_RET: backend_cfi = `DMI_CFI_RET;
      `DMI_KIND_RETCALL: backend_cfi = `DMI_CFI_RETCALL;
      default: begin
        backend_taken = 1'b0;
        backend_cfi   = `DMI_CFI_NONE;
      end
    endcase
  end

  // RECOVERY KIND OF A PREDECODE CORRECTION
  reg [`DMI_KIND_W-1:0] pdr_kind;
  always @(*) begin
    if (dl_pdr_taken) begin
      pdr_kind = (dl_pdr_cfi == `DMI_CFI_CALL) ? `DMI_KIND_CALL : `DMI_KIND_JUMP;
    end else begin
      pdr_kind = (dl_pdr_cfi == `DMI_CFI_BRANCH) ? `DMI_KIND_BRANCH_NT : `DMI_KIND_REFETCH;
    end
  end

  // NEW EXIT OF THE TRUNCATED ENTRY
  reg                     exit_taken;
  reg [`DMI_HW_IDX_W-1:0] exit_offset;
  reg [   `DMI_CFI_W-1:0] exit_cfi;
  reg [    `DMI_VA_W-1:0] exit_target;
  always @(*) begin
    if (backend_fire) begin
      exit_taken  = backend_taken;
      exit_offset = s_redirect_offset;
      exit_cfi    = backend_cfi;
      exit_target = s_redirect_target;
    end else if (pdr_win) begin
      exit_taken  = dl_pdr_taken;
      exit_offset = dl_pdr_offset;
      exit_cfi    = dl_pdr_cfi;
      exit_target = dl_pdr_target;
    end else if (p3_win) begin
      exit_taken  = bp_p3_taken;
      exit_offset = bp_p3_offset;
      exit_cfi    = bp_p3_cfi;
      exit_target = bp_p3_target;
    end else begin
      exit_taken  = bp_p2_taken;
      exit_offset = bp_p2_offset;
      exit_cfi    = bp_p2_cfi;
      exit_target = bp_p2_target;
    end
  end

  // PREDICTION WRITE
  // A P1 block in the cycle of a redirect or an override is younger than the
  // truncated entry. Its write lands in a slot past the new predict pointer
  // and is dropped with it, so the late truncate term stays off the write
  // enables and the F0 bypass.
  wire p1_fire = bp_p1_valid && ftq_alloc_ready;
  wire [FTQ_IDX_W-1:0] alloc_idx = predict_ptr_reg[FTQ_IDX_W-1:0];
  wire record_write = dl_pd_valid && record_live;

  // FETCH REQUEST
  wire refetch;  // an extended block goes back to fetch
  wire [PTR_W-1:0] fetch_base;  // fetch pointer after a refetch
  wire [FTQ_IDX_W-1:0] fetch_idx = fetch_ptr_reg[FTQ_IDX_W-1:0];
  wire fetch_written = !target_pending_reg && (fetch_ptr_reg != predict_ptr_reg);
  wire fetch_bypass = p1_fire && (fetch_ptr_reg == predict_ptr_reg);
  wire fetch_open = !fetch_halt_reg && !fn_flush;
  wire fetch_squashed = override_win && is_younger(fetch_base, override_ptr);
  // F0 takes no block while a backend redirect waits, so its selects follow
  // the redirect's valid and only its valid waits on the ready.
  wire f0_redirect_sel = backend_sel || (pdr_win && fetch_open);
  wire f0_redirect = backend_fire || (pdr_win && fetch_open);
  // F0 may launch a block that an override of this cycle squashes. The
  // registered flush of the next cycle drops it in F1.
  wire f0_normal = fetch_open && !backend_sel && !pdr_win && !refetch &&
      (fetch_written || fetch_bypass);
  wire f0_advance = f0_normal && ic_f0_ready;

  assign ftq_f0_valid = f0_redirect || f0_normal;
  assign ftq_f0_redirect = f0_redirect;
  assign ftq_f0_ptr = f0_redirect_sel ? (restart_ptr + PTR_ONE) : fetch_ptr_reg;
  assign ftq_f0_start = f0_redirect_sel ? restart_target :
      (fetch_written ? start_mem[fetch_idx] : bp_p1_start);

  // EXIT OFFSETS FOR THE L1I
  // A redirect target's exit is not known in its F0 cycle, so it is fetched
  // as a full window until P1 writes its entry in the next cycle.
  assign ftq_f0_offset = f0_redirect_sel ? FULL_OFFSET :
      (fetch_written ? offset_mem[fetch_idx] : bp_p1_offset);
  assign ftq_target_exit_valid = target_pending_reg && p1_fire;
  assign ftq_target_offset = bp_p1_offset;

  // L1I read address without the backend redirect. The L1I takes the backend
  // target straight from the port whenever its valid is high, so the
  // address select leaves out the backend terms.
  wire pdr_read = pdr_request && fetch_open;
  assign ftq_f0_pdr = pdr_win && fetch_open;
  assign ftq_f0_read_start = pdr_read ? dl_pdr_target :
      (fetch_written ? start_mem[fetch_idx] : bp_p1_start);

  // RECOVERY AND FLUSHES
  assign ftq_rec_valid = restart;
  assign ftq_rec_src = backend_sel ? `DMI_SRC_BACKEND : `DMI_SRC_PREDECODE;
  assign ftq_rec_ptr = restart_ptr;
  assign ftq_rec_offset = backend_sel ? s_redirect_offset : dl_pdr_offset;
  assign ftq_rec_kind = backend_sel ? s_redirect_kind : pdr_kind;
  assign ftq_rec_target = restart_target;
  assign ftq_rec_start = start_mem[restart_ptr[FTQ_IDX_W-1:0]];

  // An override reaches the other units one cycle late, from these
  // registers. A predecode redirect of that cycle is never younger than the
  // override's entry, so it takes the port and its flush covers the override.
  reg             override_flush_reg;
  reg [PTR_W-1:0] override_flush_ptr_reg;
  reg             override_extend_reg;  // the exit moved past the first line
  reg [PTR_W-1:0] override_before_reg;  // entry before the override's
  reg [PTR_W-1:0] override_after_reg;  // entry after the override's
  reg [`DMI_HW_IDX_W-1:0] override_offset_reg;  // new exit of the override's entry

  // The new exit leaves out the redirects, which the flush valid carries
  wire p3_pick = p3_request && !(p2_request && p2_older_than_p3);

  always @(posedge clk) begin
    if (rst) begin
      override_flush_reg  <= 1'b0;
      override_extend_reg <= 1'b0;
    end else begin
      override_flush_reg  <= override_win;
      override_extend_reg <= override_win && (p3_win ? p3_extend : p2_extend);
    end
  end

  always @(posedge clk) begin
    override_before_reg <= override_ptr - PTR_ONE;
    override_after_reg  <= override_ptr + PTR_ONE;
  end

  always @(posedge clk) begin
    if (rst) begin
      override_offset_reg <= {`DMI_HW_IDX_W{1'b0}};
    end else begin
      override_offset_reg <= p3_pick ? bp_p3_offset : bp_p2_offset;
    end
  end

  // REFETCH
  // An extended block is fetched again unless its packet left F2 whole in
  // the override's cycle, which the L1I reports from registers. Such a block
  // was handed over with the fetch pointer now one past it, and the refetch
  // flushes it too, holds F0 for this cycle and puts the pointer back on it.
  // A block not yet handed over is read with its new exit anyway.
  wire whole_match = ic_whole_valid && (ic_whole_ptr == override_flush_ptr_reg);
  assign refetch = override_flush_reg && override_extend_reg && !whole_match &&
      (fetch_ptr_reg == override_after_reg);
  assign fetch_base = refetch ? override_flush_ptr_reg : fetch_ptr_reg;

  // The pointer is reset although the flush valid qualifies it. A gate-level
  // run from X otherwise carries it through the fetch buffer's flush search,
  // whose netlist can join a pointer bit with its own inverse, into the
  // buffer's own pointers.
  always @(posedge clk) begin
    if (rst) begin
      override_flush_ptr_reg <= {PTR_W{1'b0}};
    end else if (override_win) begin
      override_flush_ptr_reg <= override_ptr;
    end
  end

  // The partial flush leaves the backend redirect out, so that F2's lookup
  // and delivery do not wait on the redirect port. In the cycle of a backend
  // redirect it drops less than the flush of everything.
  assign ftq_flush_all = backend_fire || fn_flush;
  assign ftq_partial_flush = pdr_request || override_flush_reg;

  // The L1I ends its copies of the override's block at the new exit
  assign ftq_ovr_valid = override_flush_reg;
  assign ftq_ovr_ptr = override_flush_ptr_reg;
  assign ftq_ovr_offset = override_offset_reg;
  assign ftq_partial_flush_ptr = pdr_request ? dl_pdr_ptr :
      (refetch ? override_before_reg : override_flush_ptr_reg);

  // EXIT RECORD READS
  // Delivery registers the compared exit fields of D1's entry on its own
  // side. The target that goes into the buffer is registered here as the
  // block enters D2. The one write that can land on D1's entry in that cycle
  // is P3's override of a redirect's first block, so its target is bypassed.
  // The bypass leaves out the arbitration. A P3 request that loses to a
  // redirect, a correction or an older P2 override names a block that the
  // same or the next cycle's flush drops from D2 before it fires.
  wire [FTQ_IDX_W-1:0] d1_idx = dl_d1_ptr[FTQ_IDX_W-1:0];
  wire d1_p3_write = p3_request && (bp_p3_ptr == dl_d1_ptr);
  reg [`DMI_VA_W-1:0] d2_target_reg;

  always @(posedge clk) begin
    if (dl_d2_load) begin
      d2_target_reg <= d1_p3_write ? bp_p3_target : target_mem[d1_idx];
    end
  end

  assign ftq_d1_start  = start_mem[d1_idx];
  assign ftq_d1_taken  = taken_reg[d1_idx];
  assign ftq_d1_offset = offset_mem[d1_idx];
  assign ftq_d1_target = target_mem[d1_idx];
  assign ftq_d2_target = d2_target_reg;

  // POINTER UPDATE
  wire commit_fire = s_commit_valid && s_commit_ready && !queue_empty;

  always @(*) begin
    commit_ptr_next = commit_fire ? (commit_ptr_reg + PTR_ONE) : commit_ptr_reg;

    if (restart) begin
      predict_ptr_next    = restart_ptr + PTR_ONE;
      fetch_ptr_next      = restart_ptr + PTR_TWO;
      target_pending_next = 1'b1;
    end else if (override_win) begin
      predict_ptr_next = override_ptr + PTR_ONE;
      fetch_ptr_next      = fetch_squashed ? (override_ptr + PTR_ONE) :
          (f0_advance ? (fetch_ptr_reg + PTR_ONE) : fetch_base);
      target_pending_next = 1'b0;
    end else begin
      predict_ptr_next    = p1_fire ? (predict_ptr_reg + PTR_ONE) : predict_ptr_reg;
      fetch_ptr_next      = f0_advance ? (fetch_ptr_reg + PTR_ONE) : fetch_base;
      target_pending_next = target_pending_reg && !p1_fire;
    end

    if (backend_fire) begin
      fetch_halt_next = 1'b0;
    end else if (fn_flush) begin
      fetch_halt_next = 1'b1;
    end else begin
      fetch_halt_next = fetch_halt_reg;
    end

    // the pointers' own updates, with no arithmetic on the way
    if (restart) begin
      youngest_idx_next = restart_ptr[FTQ_IDX_W-1:0];
    end else if (override_win) begin
      youngest_idx_next = override_ptr[FTQ_IDX_W-1:0];
    end else if (p1_fire) begin
      youngest_idx_next = predict_ptr_reg[FTQ_IDX_W-1:0];
    end else begin
      youngest_idx_next = youngest_idx_reg;
    end
    full_next = predict_ptr_next == (commit_ptr_next ^ ENTRY_COUNT[PTR_W-1:0]);
  end

  // PREFETCH POINTER
  // The engine's stop puts the pointer back only to a block between fetch and
  // the pointer, and fetch pushes it along when it catches up, so the order
  // fetch <= prefetch <= predict holds through every update.
  reg  [PTR_W-1:0] pf_ptr_reg;
  reg  [PTR_W-1:0] pf_ptr_next;
  reg  [PTR_W-1:0] pf_base;
  reg              pf_push;
  reg              pf_pushed_reg;
  reg              pf_cut_reg;
  reg              pf_restart_reg;
  wire             pf_walkable = is_younger(predict_ptr_reg, pf_ptr_reg);
  wire             pf_cut = override_win && is_younger(pf_base, override_ptr);
  wire [PTR_W-1:0] stop_distance = pf_stop_ptr - fetch_ptr_reg;
  wire [PTR_W-1:0] pf_distance = pf_ptr_reg - fetch_ptr_reg;
  wire             stop_in_range = stop_distance <= pf_distance;

  // The engine's advance and stop arrive one cycle after its decision. An
  // advance in the cycle after fetch pushed the pointer names the block that
  // fetch took, so it is dropped to avoid skipping the next one. In the cycle
  // after an override cut the pointer or after a restart, the engine has not
  // yet seen its flush and both name blocks of the old path, so they are
  // dropped too.
  always @(*) begin
    if (pf_cut_reg || pf_restart_reg) begin
      pf_base = pf_ptr_reg;
    end else if (pf_stop_valid && stop_in_range) begin
      pf_base = pf_stop_ptr;
    end else if (pf_advance && pf_walkable && !pf_pushed_reg) begin
      pf_base = pf_ptr_reg + PTR_ONE;
    end else begin
      pf_base = pf_ptr_reg;
    end

    pf_push = 1'b0;
    if (restart || pf_cut) begin
      pf_ptr_next = fetch_ptr_next;
    end else if (f0_advance && (pf_base == fetch_ptr_reg)) begin
      pf_ptr_next = fetch_ptr_next;
      pf_push = 1'b1;
    end else begin
      pf_ptr_next = pf_base;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pf_ptr_reg <= {PTR_W{1'b0}};
      pf_pushed_reg <= 1'b0;
      pf_cut_reg <= 1'b0;
      pf_restart_reg <= 1'b0;
    end else begin
      pf_ptr_reg <= pf_ptr_next;
      pf_pushed_reg <= pf_push;
      pf_cut_reg <= pf_cut;
      pf_restart_reg <= restart;
    end
  end

  // Only live entries are read, so the wrap bit is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PTR_W-1:0] pf_rd_full = pf_rd_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FTQ_IDX_W-1:0] pf_rd_idx = pf_rd_full[FTQ_IDX_W-1:0];
  assign ftq_pf_ptr = pf_ptr_reg;
  assign ftq_fetch_ptr = fetch_ptr_reg;
  assign ftq_predict_ptr = predict_ptr_reg;
  // The engine is flushed one cycle after a restart, as after an override,
  // to keep the redirect port off its stage registers.
  assign ftq_pf_flush = pf_restart_reg || pf_cut_reg;
  assign ftq_pf_start = start_mem[pf_rd_idx];
  assign ftq_pf_taken = taken_reg[pf_rd_idx];
  assign ftq_pf_offset = offset_mem[pf_rd_idx];

  always @(posedge clk) begin
    if (rst) begin
      commit_ptr_reg     <= {PTR_W{1'b0}};
      fetch_ptr_reg      <= {PTR_W{1'b0}};
      predict_ptr_reg    <= {PTR_W{1'b0}};
      target_pending_reg <= 1'b0;
      fetch_halt_reg     <= 1'b0;
      full_reg           <= 1'b0;
      youngest_idx_reg   <= {FTQ_IDX_W{1'b1}};
    end else begin
      commit_ptr_reg     <= commit_ptr_next;
      fetch_ptr_reg      <= fetch_ptr_next;
      predict_ptr_reg    <= predict_ptr_next;
      target_pending_reg <= target_pending_next;
      fetch_halt_reg     <= fetch_halt_next;
      full_reg           <= full_next;
      youngest_idx_reg   <= youngest_idx_next;
    end
  end

  // ENTRY FLAGS
  always @(*) begin
    taken_next      = taken_reg;
    redirected_next = redirected_reg;
    sweep_next      = sweep_reg;
    recorded_next   = recorded_reg;

    if (p1_fire) begin
      taken_next[alloc_idx]      = bp_p1_taken;
      redirected_next[alloc_idx] = 1'b0;
      sweep_next[alloc_idx]      = bp_p1_sweep;
      recorded_next[alloc_idx]   = 1'b0;
    end

    if (truncate) begin
      taken_next[truncate_idx] = exit_taken;
    end

    if (backend_fire) begin
      redirected_next[truncate_idx] = 1'b1;
    end

    if (record_write) begin
      recorded_next[dl_pd_ptr[FTQ_IDX_W-1:0]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      taken_reg      <= {FTQ_ENTRIES{1'b0}};
      redirected_reg <= {FTQ_ENTRIES{1'b0}};
      sweep_reg      <= {FTQ_ENTRIES{1'b0}};
      recorded_reg   <= {FTQ_ENTRIES{1'b0}};
    end else begin
      taken_reg      <= taken_next;
      redirected_reg <= redirected_next;
      sweep_reg      <= sweep_next;
      recorded_reg   <= recorded_next;
    end
  end

  // ENTRY PAYLOAD
  always @(posedge clk) begin
    if (p1_fire) begin
      start_mem[alloc_idx]  <= bp_p1_start;
      target_mem[alloc_idx] <= bp_p1_target;
      offset_mem[alloc_idx] <= bp_p1_offset;
      cfi_mem[alloc_idx]    <= bp_p1_cfi;
      kind_mem[alloc_idx]   <= `DMI_KIND_BRANCH_NT;
    end

    if (truncate) begin
      target_mem[truncate_idx] <= exit_target;
      offset_mem[truncate_idx] <= exit_offset;
      cfi_mem[truncate_idx]    <= exit_cfi;
    end

    if (backend_fire) begin
      kind_mem[truncate_idx] <= s_redirect_kind;
    end
  end

  // PREDECODE RECORDS
  wire [RECORD_W-1:0] record_wdata = {
    dl_pd_br_more, dl_pd_br_target, dl_pd_br_cfi, dl_pd_br_offset, dl_pd_br_valid
  };
  wire [RECORD_W-1:0] record_rdata;
  wire [FTQ_IDX_W-1:0] commit_read_idx = commit_read_ptr[FTQ_IDX_W-1:0];
  wire record_collide = record_write && (dl_pd_ptr[FTQ_IDX_W-1:0] == commit_read_idx);

  dmi_ram_1r1w #(
      .DEPTH (FTQ_ENTRIES),
      .WIDTH (RECORD_W),
      .ADDR_W(FTQ_IDX_W)
  ) u_records (
      .clk    (clk),
      .rd_en  (commit_fire),
      .rd_addr(commit_read_idx),
      .rd_data(record_rdata),
      .wr_en  (record_write),
      .wr_addr(dl_pd_ptr[FTQ_IDX_W-1:0]),
      .wr_data(record_wdata)
  );

  // COMMIT STAGE
  reg                     cm_valid_reg;
  reg                     cm_valid_next;
  reg [        PTR_W-1:0] cm_ptr_reg;
  reg [    `DMI_VA_W-1:0] cm_start_reg;
  reg                     cm_taken_reg;
  reg [`DMI_HW_IDX_W-1:0] cm_offset_reg;
  reg [   `DMI_CFI_W-1:0] cm_cfi_reg;
  reg [    `DMI_VA_W-1:0] cm_target_reg;
  reg                     cm_redirected_reg;
  reg [  `DMI_KIND_W-1:0] cm_kind_reg;
  reg                     cm_sweep_reg;
  reg                     cm_recorded_reg;
  reg                     cm_bypass_reg;  // records written in the read cycle
  reg [     RECORD_W-1:0] cm_bypass_data_reg;

  assign s_commit_ready = !cm_valid_reg || bp_cm_ready;

  always @(*) begin
    if (commit_fire) begin
      cm_valid_next = 1'b1;
    end else if (bp_cm_ready) begin
      cm_valid_next = 1'b0;
    end else begin
      cm_valid_next = cm_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cm_valid_reg <= 1'b0;
    end else begin
      cm_valid_reg <= cm_valid_next;
    end
  end

  always @(posedge clk) begin
    if (commit_fire) begin
      cm_ptr_reg         <= commit_read_ptr;
      cm_start_reg       <= start_mem[commit_read_idx];
      cm_taken_reg       <= taken_reg[commit_read_idx];
      cm_offset_reg      <= offset_mem[commit_read_idx];
      cm_cfi_reg         <= cfi_mem[commit_read_idx];
      cm_target_reg      <= target_mem[commit_read_idx];
      cm_redirected_reg  <= redirected_reg[commit_read_idx];
      cm_kind_reg        <= kind_mem[commit_read_idx];
      cm_sweep_reg       <= sweep_reg[commit_read_idx];
      cm_recorded_reg    <= recorded_reg[commit_read_idx] || record_collide;
      cm_bypass_reg      <= record_collide;
      cm_bypass_data_reg <= record_wdata;
    end
  end

  // Records past the final exit belong to the old path of a truncated block
  // and are masked, so training sees only the branches the block executed.
  wire [RECORD_W-1:0] cm_record = cm_bypass_reg ? cm_bypass_data_reg : record_rdata;
  wire [1:0] cm_record_valid = cm_record[1:0];
  wire [2*`DMI_HW_IDX_W-1:0] cm_record_offset = cm_record[2+:2*`DMI_HW_IDX_W];
  wire [1:0] cm_record_kept;
  assign cm_record_kept[0] = cm_recorded_reg && cm_record_valid[0] &&
      (cm_record_offset[0+:`DMI_HW_IDX_W] <= cm_offset_reg);
  assign cm_record_kept[1] = cm_recorded_reg && cm_record_valid[1] &&
      (cm_record_offset[`DMI_HW_IDX_W+:`DMI_HW_IDX_W] <= cm_offset_reg);

  assign ftq_cm_valid = cm_valid_reg;
  assign ftq_cm_ptr = cm_ptr_reg;
  assign ftq_cm_start = cm_start_reg;
  assign ftq_cm_taken = cm_taken_reg;
  assign ftq_cm_offset = cm_offset_reg;
  assign ftq_cm_cfi = cm_cfi_reg;
  assign ftq_cm_target = cm_target_reg;
  assign ftq_cm_redirected = cm_redirected_reg;
  assign ftq_cm_kind = cm_kind_reg;
  assign ftq_cm_sweep = cm_sweep_reg;
  assign ftq_cm_br_valid = cm_record_kept;
  assign ftq_cm_br_offset = cm_record_offset;
  assign ftq_cm_br_cfi = cm_record[2+2*`DMI_HW_IDX_W+:2*`DMI_CFI_W];
  assign ftq_cm_br_target = cm_record[2+2*`DMI_HW_IDX_W+2*`DMI_CFI_W+:2*`DMI_VA_W];
  assign ftq_cm_br_more = cm_record[RECORD_W-1] && (&cm_record_kept);

endmodule

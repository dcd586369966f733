// Concurrent assertions on the fetch target queue, bound into every dmi_ftq.
`include "dmi_defs.vh"

module dmi_ftq_checker #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W   = 6
) (
    input logic clk,
    input logic rst,

    // PORTS
    input logic                     s_redirect_valid,
    input logic                     s_redirect_ready,
    input logic [    FTQ_IDX_W-1:0] s_redirect_idx,
    input logic                     s_commit_valid,
    input logic                     s_commit_ready,
    input logic [    FTQ_IDX_W-1:0] s_commit_idx,
    input logic                     ftq_alloc_ready,
    input logic [      FTQ_IDX_W:0] ftq_alloc_ptr,
    input logic                     bp_p1_valid,
    input logic [    `DMI_VA_W-1:0] bp_p1_start,
    input logic                     bp_p2_valid,
    input logic [      FTQ_IDX_W:0] bp_p2_ptr,
    input logic                     bp_p3_valid,
    input logic [      FTQ_IDX_W:0] bp_p3_ptr,
    input logic                     ftq_rec_valid,
    input logic [   `DMI_SRC_W-1:0] ftq_rec_src,
    input logic [      FTQ_IDX_W:0] ftq_rec_ptr,
    input logic                     ftq_cm_valid,
    input logic                     bp_cm_ready,
    input logic [      FTQ_IDX_W:0] ftq_cm_ptr,
    input logic [    `DMI_VA_W-1:0] ftq_cm_start,
    input logic                     ftq_cm_taken,
    input logic [`DMI_HW_IDX_W-1:0] ftq_cm_offset,
    input logic [    `DMI_VA_W-1:0] ftq_cm_target,
    input logic [              1:0] ftq_cm_br_valid,
    input logic                     ftq_f0_valid,
    input logic                     ic_f0_ready,
    input logic [      FTQ_IDX_W:0] ftq_f0_ptr,
    input logic [    `DMI_VA_W-1:0] ftq_f0_start,
    input logic                     ftq_f0_redirect,
    input logic                     ftq_f0_pdr,
    input logic [    `DMI_VA_W-1:0] ftq_f0_read_start,
    input logic                     ftq_flush_all,
    input logic                     ftq_partial_flush,
    input logic [      FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input logic                     dl_pdr_valid,
    input logic                     ftq_pdr_ready,
    input logic [      FTQ_IDX_W:0] dl_pdr_ptr,
    input logic                     fn_flush,

    // INTERNAL STATE
    input logic [FTQ_IDX_W:0] commit_ptr_reg,
    input logic [FTQ_IDX_W:0] fetch_ptr_reg,
    input logic [FTQ_IDX_W:0] predict_ptr_reg,
    input logic               target_pending_reg,
    input logic               fetch_halt_reg,
    input logic               full_reg,
    input logic [FTQ_IDX_W-1:0] youngest_idx_reg,
    input logic               cm_valid_reg,
    input logic [FTQ_IDX_W:0] cm_ptr_reg,
    input logic [FTQ_IDX_W:0] pf_ptr_reg,
    input logic               restart,
    input logic               backend_fire,
    input logic               ftq_pf_flush,
    input logic               override_win,
    input logic [FTQ_IDX_W:0] override_ptr,
    input logic               refetch,
    input logic [FTQ_IDX_W:0] override_flush_ptr_reg
);

  localparam int PTR_W = FTQ_IDX_W + 1;

  function automatic logic is_younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(FTQ_ENTRIES);
  endfunction

  // QUEUE STATE
  wire [PTR_W-1:0] occupancy = predict_ptr_reg - commit_ptr_reg;
  wire [PTR_W-1:0] fetched = fetch_ptr_reg - commit_ptr_reg;
  wire queue_full = {1'b0, occupancy} == (PTR_W + 1)'(FTQ_ENTRIES);
  wire [PTR_W-1:0] youngest_ptr = predict_ptr_reg - PTR_W'(1);
  wire [FTQ_IDX_W-1:0] commit_idx = commit_ptr_reg[FTQ_IDX_W-1:0];

  function automatic logic is_live(logic [PTR_W-1:0] ptr);
    return PTR_W'(ptr - commit_ptr_reg) < occupancy;
  endfunction

  function automatic logic idx_live(logic [FTQ_IDX_W-1:0] idx);
    return {1'b0, FTQ_IDX_W'(idx - commit_idx)} < occupancy;
  endfunction

  // SHADOW OF THE ENTRIES
  wire truncate_event = ftq_rec_valid || override_win;
  // an extended block that left F2 short goes back to fetch one cycle after its override
  wire refetch_event = refetch && !ftq_rec_valid;
  wire [PTR_W-1:0] truncate_ptr = ftq_rec_valid ? ftq_rec_ptr : override_ptr;
  wire p1_offer = bp_p1_valid && ftq_alloc_ready;
  wire alloc_event = p1_offer && !truncate_event;
  wire handoff_event = ftq_f0_valid && (ftq_f0_redirect || ic_f0_ready);
  wire commit_event = s_commit_valid && s_commit_ready;
  wire cm_event = ftq_cm_valid && bp_cm_ready;

  logic [FTQ_ENTRIES-1:0] alive;
  logic [FTQ_ENTRIES-1:0] handed;
  logic [FTQ_ENTRIES*PTR_W-1:0] entry_ptr;
  logic reserved;
  logic [PTR_W-1:0] reserved_ptr;
  logic [PTR_W-1:0] oldest_ptr;

  dmi_ftq_shadow #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_shadow (
      .clk             (clk),
      .rst             (rst),
      .alloc_event     (alloc_event),
      .alloc_ptr       (ftq_alloc_ptr),
      .truncate_event  (truncate_event),
      .restart_event   (ftq_rec_valid),
      .truncate_ptr    (truncate_ptr),
      .refetch_event   (refetch_event),
      .refetch_ptr     (override_flush_ptr_reg),
      .handoff_event   (handoff_event),
      .handoff_redirect(ftq_f0_redirect),
      .handoff_ptr     (ftq_f0_ptr),
      .commit_event    (commit_event),
      .commit_idx      (s_commit_idx),
      .alive           (alive),
      .handed          (handed),
      .entry_ptr       (entry_ptr),
      .reserved        (reserved),
      .reserved_ptr    (reserved_ptr),
      .oldest_ptr      (oldest_ptr)
  );

  wire [FTQ_IDX_W-1:0] f0_idx = ftq_f0_ptr[FTQ_IDX_W-1:0];
  wire f0_entry_fresh = alive[f0_idx] && entry_ptr[f0_idx*PTR_W+:PTR_W] == ftq_f0_ptr &&
      !handed[f0_idx];
  wire f0_bypass = p1_offer && ftq_alloc_ptr == ftq_f0_ptr && !reserved &&
      ftq_f0_start == bp_p1_start;

  logic cm_seen_reg;
  logic [PTR_W-1:0] cm_last_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      cm_seen_reg <= 1'b0;
    end else if (cm_event) begin
      cm_seen_reg <= 1'b1;
      cm_last_reg <= ftq_cm_ptr;
    end
  end

  // RESET
  // Readies are not gated by reset, and the registered commit output is low
  // from the second reset cycle on.
  logic reset_edge_reg = 1'b0;
  always_ff @(posedge clk) reset_edge_reg <= rst;

  a_reset_valid :
  assert property (@(posedge clk) rst && reset_edge_reg |-> !ftq_cm_valid);

  // BACKEND, PREDICTION AND DELIVERY CONTRACTS
  a_commit_oldest :
  assert property (@(posedge clk) disable iff (rst)
                   s_commit_valid |-> occupancy != '0 && s_commit_idx == commit_idx);
  a_commit_fetched :
  assert property (@(posedge clk) disable iff (rst) s_commit_valid |-> handed[s_commit_idx]);
  a_redirect_live :
  assert property (@(posedge clk) disable iff (rst) s_redirect_valid |-> idx_live(
      s_redirect_idx
  ) && handed[s_redirect_idx]);
  a_pdr_live :
  assert property (@(posedge clk) disable iff (rst) dl_pdr_valid |-> is_live(
      dl_pdr_ptr
  ) && handed[dl_pdr_ptr[FTQ_IDX_W-1:0]]);
  // A block overridden in this cycle is at most in F2 and one overridden in
  // the cycle before at most in D1, so neither the backend nor a correction
  // names it yet
  a_override_commit :
  assert property (@(posedge clk) disable iff (rst)
                   override_win |-> !(s_commit_valid &&
                                      s_commit_idx == override_ptr[FTQ_IDX_W-1:0]));
  a_override_fresh :
  assert property (@(posedge clk) disable iff (rst)
                   $past(override_win && !rst) |->
                   !(s_commit_valid && s_commit_idx == $past(override_ptr[FTQ_IDX_W-1:0])) &&
                   !(s_redirect_valid && s_redirect_idx == $past(override_ptr[FTQ_IDX_W-1:0])) &&
                   !(dl_pdr_valid && dl_pdr_ptr == $past(override_ptr)));
  a_p2_live :
  assert property (@(posedge clk) disable iff (rst) bp_p2_valid |-> is_live(bp_p2_ptr));
  a_p3_live :
  assert property (@(posedge clk) disable iff (rst) bp_p3_valid |-> is_live(bp_p3_ptr));

  // READY RULES
  a_redirect_ready :
  assert property (@(posedge clk) disable iff (rst)
                   s_redirect_ready == !(queue_full &&
                                         s_redirect_idx == youngest_ptr[FTQ_IDX_W-1:0]));
  a_pdr_ready :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_pdr_ready == !(queue_full && dl_pdr_ptr == youngest_ptr));
  a_alloc_ready :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_alloc_ready == !queue_full && ftq_alloc_ptr == predict_ptr_reg);
  a_ready_copies :
  assert property (@(posedge clk) disable iff (rst)
                   full_reg == queue_full && youngest_idx_reg == youngest_ptr[FTQ_IDX_W-1:0]);
  // a backend redirect that waits starts nothing
  a_wait_quiet :
  assert property (@(posedge clk) disable iff (rst)
                   s_redirect_valid && !s_redirect_ready |-> !ftq_f0_valid && !ftq_rec_valid);

  // POINTER ORDER
  a_occupancy :
  assert property (@(posedge clk) disable iff (rst) {1'b0, occupancy} <= (PTR_W + 1)'(FTQ_ENTRIES));
  a_fetch_order :
  assert property (@(posedge clk) disable iff (rst) !target_pending_reg |-> fetched <= occupancy);
  a_fetch_pending :
  assert property (@(posedge clk) disable iff (rst)
                   target_pending_reg |-> fetch_ptr_reg == predict_ptr_reg + PTR_W'(1) &&
                   !queue_full);

  // NOTHING LOST OR DUPLICATED
  a_commit_alive :
  assert property (@(posedge clk) disable iff (rst) commit_event |-> alive[s_commit_idx]);
  a_oldest :
  assert property (@(posedge clk) disable iff (rst) oldest_ptr == commit_ptr_reg);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst)
                   alloc_event |-> !alive[ftq_alloc_ptr[FTQ_IDX_W-1:0]]);
  a_truncate_alive :
  assert property (@(posedge clk) disable iff (rst)
                   truncate_event |-> alive[truncate_ptr[FTQ_IDX_W-1:0]] &&
                   entry_ptr[truncate_ptr[FTQ_IDX_W-1:0]*PTR_W+:PTR_W] == truncate_ptr);
  a_handoff_once :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_f0_valid && !ftq_f0_redirect |-> f0_entry_fresh || f0_bypass);
  a_handoff_redirect :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_f0_redirect |-> ftq_f0_valid && ftq_rec_valid &&
                   ftq_f0_ptr == ftq_rec_ptr + PTR_W'(1));
  a_reserved :
  assert property (@(posedge clk) disable iff (rst)
                   reserved == target_pending_reg &&
                   (!reserved || reserved_ptr == predict_ptr_reg));

  for (genvar index = 0; index < FTQ_ENTRIES; index++) begin : g_entry
    wire [PTR_W-1:0] slot_ptr = entry_ptr[index*PTR_W+:PTR_W];
    a_alive_range :
    assert property (@(posedge clk) disable iff (rst) alive[index] == idx_live(FTQ_IDX_W'(index)));
    a_alive_ptr :
    assert property (@(posedge clk) disable iff (rst) alive[index] |-> is_live(slot_ptr));
    a_fetched_prefix :
    assert property (@(posedge clk) disable iff (rst) alive[index] |-> handed[index] == is_younger(
        fetch_ptr_reg, slot_ptr
    ));
  end

  // COMMIT TO TRAINING
  a_cm_hold :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_cm_valid && !bp_cm_ready |=> ftq_cm_valid && $stable(
      ftq_cm_ptr
  ) && $stable(
      ftq_cm_start
  ) && $stable(
      ftq_cm_taken
  ) && $stable(
      ftq_cm_offset
  ) && $stable(
      ftq_cm_target
  ) && $stable(
      ftq_cm_br_valid
  ));
  a_cm_order :
  assert property (@(posedge clk) disable iff (rst)
                   cm_event && cm_seen_reg |-> ftq_cm_ptr == cm_last_reg + PTR_W'(1));
  a_cm_last :
  assert property (@(posedge clk) disable iff (rst)
                   cm_valid_reg |-> cm_ptr_reg == commit_ptr_reg - PTR_W'(1));
  a_cm_seen :
  assert property (@(posedge clk) disable iff (rst)
                   cm_seen_reg |-> cm_last_reg ==
                   commit_ptr_reg - (cm_valid_reg ? PTR_W'(2) : PTR_W'(1)));
  a_commit_ready :
  assert property (@(posedge clk) disable iff (rst)
                   s_commit_ready == (!ftq_cm_valid || bp_cm_ready));

  // FETCH REQUESTS AND FLUSHES
  a_f0_halt :
  assert property (@(posedge clk) disable iff (rst)
                   fetch_halt_reg || fn_flush |-> !ftq_f0_valid ||
                   (ftq_f0_redirect && ftq_rec_src == `DMI_SRC_BACKEND));
  a_flush_all :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_flush_all == (fn_flush ||
                                     (ftq_rec_valid && ftq_rec_src == `DMI_SRC_BACKEND)));
  // The L1I reads the backend target from the port
  a_f0_read_start :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_f0_valid && !(ftq_f0_redirect && ftq_rec_src == `DMI_SRC_BACKEND) |->
                   ftq_f0_read_start == ftq_f0_start && ftq_f0_pdr == ftq_f0_redirect);
  a_f0_backend_known :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_f0_valid && ftq_f0_redirect && s_redirect_valid && ftq_flush_all |->
                   ftq_rec_src == `DMI_SRC_BACKEND);
  // A backend redirect is a plain transfer
  a_backend_transfer :
  assert property (@(posedge clk) disable iff (rst)
                   backend_fire == (s_redirect_valid && s_redirect_ready));
  // The partial flush never carries the backend redirect
  a_partial_flush :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_partial_flush == (dl_pdr_valid && ftq_pdr_ready && is_live(dl_pdr_ptr) ||
                                         $past(override_win && !rst)));
  a_f0_hold :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_f0_valid && !ftq_f0_redirect && !ic_f0_ready && !override_win |=>
                   ftq_f0_valid && ftq_f0_ptr == $past(
      ftq_f0_ptr
  ) || truncate_event || fn_flush);

  // OVERRIDE TIMING
  // F0 takes a block from P1 no earlier than the cycle P1 writes it
  a_f0_not_ahead :
  assert property (@(posedge clk) disable iff (rst)
                   ftq_f0_valid && !ftq_f0_redirect |->
                   PTR_W'(ftq_f0_ptr - commit_ptr_reg) <= occupancy &&
                   (ftq_f0_ptr != ftq_alloc_ptr || p1_offer));
  // the override's flush follows one cycle later, unless an older predecode
  // redirect takes the partial flush
  a_override_flush :
  assert property (@(posedge clk) disable iff (rst)
                   $past(override_win && !rst) |-> ftq_partial_flush &&
                   !is_younger(ftq_partial_flush_ptr, $past(override_ptr)));
  a_override_no_rec :
  assert property (@(posedge clk) disable iff (rst) override_win |-> !ftq_rec_valid);

  // FLUSH POINTER RESET
  // The pointer must leave reset known although no flush is valid, because a
  // gate-level fetch buffer turns an unknown pointer into unknown pointers of
  // its own.
  a_flush_ptr_reset :
  assert property (@(posedge clk) $past(rst) && !rst && !dl_pdr_valid |->
                   ftq_partial_flush_ptr == '0);

  // DELAYED FLUSHES
  // The prefetch engine is flushed in the cycle after every restart
  a_pf_flush_after_restart :
  assert property (@(posedge clk) disable iff (rst) restart |=> ftq_pf_flush);

  // PREFETCH POINTER ORDER
  wire [PTR_W-1:0] prefetched = pf_ptr_reg - commit_ptr_reg;
  a_prefetch_order :
  assert property (@(posedge clk) disable iff (rst)
                   target_pending_reg ? pf_ptr_reg == fetch_ptr_reg :
                   (fetched <= prefetched && prefetched <= occupancy));

endmodule

bind dmi_ftq dmi_ftq_checker #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_checker (.*);

// Proof properties of the fetch target queue, bound into dmi_ftq in the proof build.
`include "dmi_defs.vh"

module dmi_ftq_props #(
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
    input logic                     ftq_flush_all,
    input logic                     ftq_partial_flush,
    input logic [      FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input logic                     dl_pdr_valid,
    input logic                     ftq_pdr_ready,
    input logic [      FTQ_IDX_W:0] dl_pdr_ptr,
    input logic                     fn_flush,
    input logic                     ftq_pf_flush,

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
  wire [PTR_W-1:0] prefetched = pf_ptr_reg - commit_ptr_reg;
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

  // override of the previous cycle
  logic past_override_reg;
  logic [PTR_W-1:0] past_override_ptr_reg;
  always_ff @(posedge clk) begin
    past_override_reg <= override_win && !rst;
    past_override_ptr_reg <= override_ptr;
  end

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

  // ENVIRONMENT
  // The backend commits the oldest entry and redirects only on entries it
  // was handed, and delivery corrects only a block it holds.
  wire [FTQ_IDX_W-1:0] oldest_idx = oldest_ptr[FTQ_IDX_W-1:0];
  wire [FTQ_IDX_W-1:0] pdr_idx = dl_pdr_ptr[FTQ_IDX_W-1:0];

  always_comb begin
    if (!rst) begin
      if (s_commit_valid) begin
        assume (s_commit_idx == oldest_idx && alive[oldest_idx] && handed[oldest_idx]);
      end
      if (s_redirect_valid) begin
        assume (alive[s_redirect_idx] && handed[s_redirect_idx]);
      end
      if (dl_pdr_valid) begin
        assume (alive[pdr_idx] && handed[pdr_idx] && entry_ptr[pdr_idx*PTR_W+:PTR_W] == dl_pdr_ptr);
      end
      // a block overridden in this cycle is at most in F2, and one overridden
      // in the cycle before at most in D1
      if (override_win) begin
        assume (!(s_commit_valid && s_commit_idx == override_ptr[FTQ_IDX_W-1:0]));
      end
      if (past_override_reg) begin
        assume (!(s_commit_valid && s_commit_idx == past_override_ptr_reg[FTQ_IDX_W-1:0]));
        assume (!(s_redirect_valid && s_redirect_idx == past_override_ptr_reg[FTQ_IDX_W-1:0]));
        assume (!(dl_pdr_valid && dl_pdr_ptr == past_override_ptr_reg));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!rst) begin
      // pointer order
      p_occupancy : assert ({1'b0, occupancy} <= (PTR_W + 1)'(FTQ_ENTRIES));
      p_fetch_order : assert (target_pending_reg || fetched <= occupancy);
      p_fetch_pending :
      assert (!target_pending_reg || (fetch_ptr_reg == predict_ptr_reg + PTR_W'(1) && !queue_full));
      p_prefetch_order :
      assert (target_pending_reg ? pf_ptr_reg == fetch_ptr_reg :
              (fetched <= prefetched && prefetched <= occupancy));
      p_alloc_ready : assert (ftq_alloc_ready == !queue_full && ftq_alloc_ptr == predict_ptr_reg);

      // nothing lost or duplicated
      p_oldest : assert (oldest_ptr == commit_ptr_reg);
      p_commit_alive : assert (!commit_event || alive[s_commit_idx]);
      p_alloc_free : assert (!alloc_event || !alive[ftq_alloc_ptr[FTQ_IDX_W-1:0]]);
      p_truncate_alive :
      assert (!truncate_event || (alive[truncate_ptr[FTQ_IDX_W-1:0]] &&
                                  entry_ptr[truncate_ptr[FTQ_IDX_W-1:0]*PTR_W+:PTR_W] == truncate_ptr));
      p_handoff_once : assert (!ftq_f0_valid || ftq_f0_redirect || f0_entry_fresh || f0_bypass);
      p_handoff_redirect :
      assert (!ftq_f0_redirect || (ftq_rec_valid && ftq_f0_ptr == ftq_rec_ptr + PTR_W'(1)));
      p_reserved :
      assert (reserved == target_pending_reg && (!reserved || reserved_ptr == predict_ptr_reg));
      p_cm_order : assert (!(cm_event && cm_seen_reg) || ftq_cm_ptr == cm_last_reg + PTR_W'(1));
      p_cm_last : assert (!cm_valid_reg || cm_ptr_reg == commit_ptr_reg - PTR_W'(1));
      p_cm_seen :
      assert (!cm_seen_reg ||
              cm_last_reg == commit_ptr_reg - (cm_valid_reg ? PTR_W'(2) : PTR_W'(1)));

      // ready rules and flushes
      p_redirect_ready :
      assert (s_redirect_ready == !(queue_full && s_redirect_idx == youngest_ptr[FTQ_IDX_W-1:0]));
      p_pdr_ready : assert (ftq_pdr_ready == !(queue_full && dl_pdr_ptr == youngest_ptr));
      p_full_copy : assert (full_reg == queue_full);
      p_youngest_copy : assert (youngest_idx_reg == youngest_ptr[FTQ_IDX_W-1:0]);
      // override timing
      p_f0_not_ahead :
      assert (!ftq_f0_valid || ftq_f0_redirect ||
              (PTR_W'(ftq_f0_ptr - commit_ptr_reg) <= occupancy &&
               (ftq_f0_ptr != ftq_alloc_ptr || p1_offer)));
      p_override_flush :
      assert (!past_override_reg ||
              (ftq_partial_flush && !is_younger(ftq_partial_flush_ptr, past_override_ptr_reg)));
      p_override_no_rec : assert (!override_win || !ftq_rec_valid);
      p_f0_halt :
      assert (!(fetch_halt_reg || fn_flush) || !ftq_f0_valid ||
              (ftq_f0_redirect && ftq_rec_src == `DMI_SRC_BACKEND));
    end
  end

  // REACHABILITY
  always_comb begin
    if (!rst) begin
      c_redirect_wait : cover (s_redirect_valid && !s_redirect_ready);
      c_pdr_wait : cover (dl_pdr_valid && !ftq_pdr_ready);
      c_bypass : cover (ftq_f0_valid && !ftq_f0_redirect && f0_bypass);
      c_redirect_handoff : cover (ftq_f0_redirect && ftq_rec_src == `DMI_SRC_BACKEND);
      c_pdr_handoff : cover (ftq_f0_redirect && ftq_rec_src == `DMI_SRC_PREDECODE);
      c_override : cover (ftq_partial_flush && !ftq_rec_valid);
      c_commit_full : cover (queue_full && commit_event && s_redirect_valid && s_redirect_ready);
      c_pending_override : cover (target_pending_reg && override_win);
      c_override_squash : cover (override_win && ftq_f0_valid && is_younger(ftq_f0_ptr, override_ptr));
      c_prefetch_ahead : cover (pf_ptr_reg == fetch_ptr_reg + PTR_W'(3));
      c_prefetch_cut : cover (ftq_partial_flush && !ftq_rec_valid && ftq_pf_flush);
      c_wrap : cover (cm_event && ftq_cm_ptr == PTR_W'(2 * FTQ_ENTRIES - 1));
    end
  end

  for (genvar index = 0; index < FTQ_ENTRIES; index++) begin : g_entry
    wire [PTR_W-1:0] slot_ptr = entry_ptr[index*PTR_W+:PTR_W];
    always_comb begin
      if (!rst) begin
        p_alive_range : assert (alive[index] == idx_live(FTQ_IDX_W'(index)));
        p_alive_ptr :
        assert (!alive[index] || (is_live(
            slot_ptr
        ) && slot_ptr[FTQ_IDX_W-1:0] == FTQ_IDX_W'(index)));
        p_fetched_prefix :
        assert (!alive[index] || handed[index] == is_younger(fetch_ptr_reg, slot_ptr));
      end
    end
  end

endmodule

bind dmi_ftq dmi_ftq_props #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_props (.*);

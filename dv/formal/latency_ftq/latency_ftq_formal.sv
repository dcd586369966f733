// Proof harness for the FTQ step of the redirect chain at eight entries.
`include "dmi_defs.vh"

module latency_ftq_formal (
    input logic clk,
    input logic rst,

    // FREE INPUTS
    input logic                       s_redirect_valid,
    input logic [                2:0] s_redirect_idx,
    input logic [  `DMI_HW_IDX_W-1:0] s_redirect_offset,
    input logic [    `DMI_KIND_W-1:0] s_redirect_kind,
    input logic [      `DMI_VA_W-1:0] s_redirect_target,
    input logic                       s_commit_valid,
    input logic [                2:0] s_commit_idx,
    input logic                       bp_p1_valid,
    input logic [      `DMI_VA_W-1:0] bp_p1_start,
    input logic                       bp_p1_taken,
    input logic [  `DMI_HW_IDX_W-1:0] bp_p1_offset,
    input logic [     `DMI_CFI_W-1:0] bp_p1_cfi,
    input logic [      `DMI_VA_W-1:0] bp_p1_target,
    input logic                       bp_p1_sweep,
    input logic                       bp_p2_valid,
    input logic [                3:0] bp_p2_ptr,
    input logic                       bp_p2_taken,
    input logic [  `DMI_HW_IDX_W-1:0] bp_p2_offset,
    input logic [     `DMI_CFI_W-1:0] bp_p2_cfi,
    input logic [      `DMI_VA_W-1:0] bp_p2_target,
    input logic                       bp_p3_valid,
    input logic [                3:0] bp_p3_ptr,
    input logic                       bp_p3_taken,
    input logic [  `DMI_HW_IDX_W-1:0] bp_p3_offset,
    input logic [     `DMI_CFI_W-1:0] bp_p3_cfi,
    input logic [      `DMI_VA_W-1:0] bp_p3_target,
    input logic                       bp_cm_ready,
    input logic                       ic_f0_ready,
    input logic                       ic_whole_valid,
    input logic [                3:0] ic_whole_ptr,
    input logic [                3:0] dl_d1_ptr,
    input logic                       dl_d2_load,
    input logic                       dl_pd_valid,
    input logic [                3:0] dl_pd_ptr,
    input logic [                1:0] dl_pd_br_valid,
    input logic [2*`DMI_HW_IDX_W-1:0] dl_pd_br_offset,
    input logic [   2*`DMI_CFI_W-1:0] dl_pd_br_cfi,
    input logic [    2*`DMI_VA_W-1:0] dl_pd_br_target,
    input logic                       dl_pd_br_more,
    input logic                       dl_pdr_valid,
    input logic [                3:0] dl_pdr_ptr,
    input logic                       dl_pdr_taken,
    input logic [  `DMI_HW_IDX_W-1:0] dl_pdr_offset,
    input logic [     `DMI_CFI_W-1:0] dl_pdr_cfi,
    input logic [      `DMI_VA_W-1:0] dl_pdr_target,
    input logic                       fn_flush,
    input logic [                3:0] pf_rd_ptr,
    input logic                       pf_advance,
    input logic                       pf_stop_valid,
    input logic [                3:0] pf_stop_ptr
);

  localparam ENTRIES = 8;
  localparam IDX_W = 3;
  localparam PTR_W = IDX_W + 1;

  // OUTPUTS
  logic                       s_redirect_ready;
  logic                       s_commit_ready;
  logic                       ftq_alloc_ready;
  logic [          PTR_W-1:0] ftq_alloc_ptr;
  logic                       ftq_rec_valid;
  logic [     `DMI_SRC_W-1:0] ftq_rec_src;
  logic [          PTR_W-1:0] ftq_rec_ptr;
  logic [  `DMI_HW_IDX_W-1:0] ftq_rec_offset;
  logic [    `DMI_KIND_W-1:0] ftq_rec_kind;
  logic [      `DMI_VA_W-1:0] ftq_rec_target;
  logic [      `DMI_VA_W-1:0] ftq_rec_start;
  logic                       ftq_cm_valid;
  logic [          PTR_W-1:0] ftq_cm_ptr;
  logic [      `DMI_VA_W-1:0] ftq_cm_start;
  logic                       ftq_cm_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_cm_offset;
  logic [     `DMI_CFI_W-1:0] ftq_cm_cfi;
  logic [      `DMI_VA_W-1:0] ftq_cm_target;
  logic                       ftq_cm_redirected;
  logic [    `DMI_KIND_W-1:0] ftq_cm_kind;
  logic                       ftq_cm_sweep;
  logic [                1:0] ftq_cm_br_valid;
  logic [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset;
  logic [   2*`DMI_CFI_W-1:0] ftq_cm_br_cfi;
  logic [    2*`DMI_VA_W-1:0] ftq_cm_br_target;
  logic                       ftq_cm_br_more;
  logic                       ftq_f0_valid;
  logic [          PTR_W-1:0] ftq_f0_ptr;
  logic [      `DMI_VA_W-1:0] ftq_f0_start;
  logic                       ftq_f0_redirect;
  logic                       ftq_f0_pdr;
  logic [      `DMI_VA_W-1:0] ftq_f0_read_start;
  logic [  `DMI_HW_IDX_W-1:0] ftq_f0_offset;
  logic                       ftq_target_exit_valid;
  logic [  `DMI_HW_IDX_W-1:0] ftq_target_offset;
  logic                       ftq_flush_all;
  logic                       ftq_partial_flush;
  logic [          PTR_W-1:0] ftq_partial_flush_ptr;
  logic                      ftq_ovr_valid;
  logic [          PTR_W-1:0] ftq_ovr_ptr;
  logic [`DMI_HW_IDX_W-1:0] ftq_ovr_offset;
  logic [      `DMI_VA_W-1:0] ftq_d1_start;
  logic                       ftq_d1_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_d1_offset;
  logic [      `DMI_VA_W-1:0] ftq_d1_target;
  logic [      `DMI_VA_W-1:0] ftq_d2_target;
  logic                       ftq_pdr_ready;
  logic [          PTR_W-1:0] ftq_pf_ptr;
  logic [          PTR_W-1:0] ftq_fetch_ptr;
  logic [          PTR_W-1:0] ftq_predict_ptr;
  logic                       ftq_pf_flush;
  logic [      `DMI_VA_W-1:0] ftq_pf_start;
  logic                       ftq_pf_taken;
  logic [  `DMI_HW_IDX_W-1:0] ftq_pf_offset;

  dmi_ftq #(
      .FTQ_ENTRIES(ENTRIES),
      .FTQ_IDX_W  (IDX_W)
  ) u_ftq (
      .*
  );

  // Start in reset, after which reset may come in any cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (rst);

  // ENTRY SHADOW
  // An override truncates the queue in its own cycle and reaches the flush
  // port one cycle later, so its truncation is rebuilt here from the
  // override inputs: the older live one wins when no redirect does.
  logic [ENTRIES-1:0] alive;
  logic [ENTRIES*PTR_W-1:0] entry_ptr;

  function automatic logic is_younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(ENTRIES);
  endfunction

  wire [IDX_W-1:0] p2_idx = bp_p2_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] p3_idx = bp_p3_ptr[IDX_W-1:0];
  wire p2_request = bp_p2_valid && alive[p2_idx] && entry_ptr[p2_idx*PTR_W+:PTR_W] == bp_p2_ptr;
  wire p3_request = bp_p3_valid && alive[p3_idx] && entry_ptr[p3_idx*PTR_W+:PTR_W] == bp_p3_ptr;
  wire p2_first = p2_request && !(p3_request && !is_younger(bp_p3_ptr, bp_p2_ptr));
  wire override_event = !ftq_rec_valid && (p2_request || p3_request);
  wire truncate_event = ftq_rec_valid || override_event;
  wire [PTR_W-1:0] truncate_ptr = ftq_rec_valid ? ftq_rec_ptr : (p2_first ? bp_p2_ptr : bp_p3_ptr);
  wire alloc_event = bp_p1_valid && ftq_alloc_ready && !truncate_event;
  wire handoff_event = ftq_f0_valid && (ftq_f0_redirect || ic_f0_ready);
  wire commit_event = s_commit_valid && s_commit_ready;

  logic [ENTRIES-1:0] handed;
  logic reserved;
  logic [PTR_W-1:0] reserved_ptr;
  logic [PTR_W-1:0] oldest_ptr;

  dmi_ftq_shadow #(
      .FTQ_ENTRIES(ENTRIES),
      .FTQ_IDX_W  (IDX_W)
  ) u_shadow (
      .clk             (clk),
      .rst             (rst),
      .alloc_event     (alloc_event),
      .alloc_ptr       (ftq_alloc_ptr),
      .truncate_event  (truncate_event),
      .restart_event   (ftq_rec_valid),
      .truncate_ptr    (truncate_ptr),
      .refetch_event   (1'b0),
      .refetch_ptr     ('0),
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

  // ENVIRONMENT
  // The backend commits the oldest entry and redirects only on entries it
  // was handed, and delivery corrects only a block it holds.
  wire [IDX_W-1:0] oldest_idx = oldest_ptr[IDX_W-1:0];
  wire [IDX_W-1:0] pdr_idx = dl_pdr_ptr[IDX_W-1:0];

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
    end
  end

  // REDIRECT HANDOFF
  wire accepted = !rst && s_redirect_valid && s_redirect_ready;
  wire [PTR_W-1:0] named_ptr = entry_ptr[s_redirect_idx*PTR_W+:PTR_W];

  always_comb begin
    if (accepted) begin
      p_f0_same_cycle :
      assert (ftq_f0_valid && ftq_f0_redirect && ftq_f0_start == s_redirect_target &&
              ftq_f0_ptr == named_ptr + PTR_W'(1) && ftq_flush_all);
    end
    if (!rst && ftq_f0_valid && ftq_f0_redirect) begin
      p_f0_target_full : assert (ftq_f0_offset == {`DMI_HW_IDX_W{1'b1}});
    end
  end

  // REACHABILITY
  always_comb begin
    if (!rst) begin
      c_redirect : cover (accepted && ftq_f0_valid && ftq_f0_redirect);
      c_redirect_wrap : cover (accepted && ftq_f0_ptr == PTR_W'(0) && ftq_f0_redirect);
      c_redirect_fence : cover (accepted && fn_flush && ftq_f0_redirect);
      c_redirect_override : cover (accepted && bp_p2_valid && bp_p3_valid && dl_pdr_valid);
    end
  end

endmodule

// Shadow of the FTQ entries rebuilt from port events, for its checker and proof.
module dmi_ftq_shadow #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W   = 6
) (
    input logic clk,
    input logic rst,

    // EVENTS
    input logic                 alloc_event,
    input logic [  FTQ_IDX_W:0] alloc_ptr,
    input logic                 truncate_event,
    input logic                 restart_event,
    input logic [  FTQ_IDX_W:0] truncate_ptr,
    input logic                 refetch_event,
    input logic [  FTQ_IDX_W:0] refetch_ptr,
    input logic                 handoff_event,
    input logic                 handoff_redirect,
    input logic [  FTQ_IDX_W:0] handoff_ptr,
    input logic                 commit_event,
    input logic [FTQ_IDX_W-1:0] commit_idx,

    // SHADOW STATE
    output logic [              FTQ_ENTRIES-1:0] alive,
    output logic [              FTQ_ENTRIES-1:0] handed,
    output logic [FTQ_ENTRIES*(FTQ_IDX_W+1)-1:0] entry_ptr,
    output logic                                 reserved,
    output logic [                  FTQ_IDX_W:0] reserved_ptr,
    output logic [                  FTQ_IDX_W:0] oldest_ptr
);

  localparam int PTR_W = FTQ_IDX_W + 1;

  function automatic logic is_younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(FTQ_ENTRIES);
  endfunction

  logic [FTQ_ENTRIES-1:0] alive_next;
  logic [FTQ_ENTRIES-1:0] handed_next;
  logic [FTQ_ENTRIES*PTR_W-1:0] entry_ptr_next;
  logic reserved_next;
  logic [PTR_W-1:0] reserved_ptr_next;
  logic [PTR_W-1:0] oldest_ptr_next;

  wire [FTQ_IDX_W-1:0] alloc_idx = alloc_ptr[FTQ_IDX_W-1:0];
  wire [FTQ_IDX_W-1:0] handoff_idx = handoff_ptr[FTQ_IDX_W-1:0];
  wire handoff_normal = handoff_event && !handoff_redirect;

  always_comb begin
    alive_next = alive;
    handed_next = handed;
    entry_ptr_next = entry_ptr;
    reserved_next = reserved;
    reserved_ptr_next = reserved_ptr;
    oldest_ptr_next = oldest_ptr;

    // drop younger entries
    if (truncate_event) begin
      for (int index = 0; index < FTQ_ENTRIES; index++) begin
        if (is_younger(entry_ptr[index*PTR_W+:PTR_W], truncate_ptr)) begin
          alive_next[index]  = 1'b0;
          handed_next[index] = 1'b0;
        end
      end
      reserved_next = restart_event;
      reserved_ptr_next = truncate_ptr + PTR_W'(1);
    end

    // commit
    if (commit_event) begin
      alive_next[commit_idx] = 1'b0;
      handed_next[commit_idx] = 1'b0;
      oldest_ptr_next = oldest_ptr + PTR_W'(1);
    end

    // fetch handoff
    if (handoff_normal) begin
      handed_next[handoff_idx] = 1'b1;
    end

    // an extended block goes back to fetch
    if (refetch_event) begin
      handed_next[refetch_ptr[FTQ_IDX_W-1:0]] = 1'b0;
    end

    // allocation, which a redirect target was fetched ahead of
    if (alloc_event) begin
      alive_next[alloc_idx] = 1'b1;
      handed_next[alloc_idx] = (reserved && reserved_ptr == alloc_ptr) ||
          (handoff_normal && handoff_ptr == alloc_ptr);
      entry_ptr_next[alloc_idx*PTR_W+:PTR_W] = alloc_ptr;
      reserved_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      alive <= '0;
      handed <= '0;
      reserved <= 1'b0;
      oldest_ptr <= '0;
    end else begin
      alive <= alive_next;
      handed <= handed_next;
      reserved <= reserved_next;
      oldest_ptr <= oldest_ptr_next;
    end
    entry_ptr <= entry_ptr_next;
    reserved_ptr <= reserved_ptr_next;
  end

endmodule

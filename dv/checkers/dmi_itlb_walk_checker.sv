// ITLB walk requests against the override flush and the flushes of everything, bound into dmi_ifu.
module dmi_itlb_walk_checker #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W   = 6
) (
    input logic clk,
    input logic rst,

    // WALK START AND ITS BLOCK
    input logic               walk_start,
    input logic [FTQ_IDX_W:0] f1_ptr,
    input logic               redirect_take,
    input logic               ftq_flush_all,
    input logic               fn_fencei,
    input logic               ftq_partial_flush,
    input logic [FTQ_IDX_W:0] ftq_partial_flush_ptr,

    // REGISTERED OVERRIDE FLUSH AND THE L2 TLB PORT
    input logic               override_flush_reg,
    input logic [FTQ_IDX_W:0] override_flush_ptr_reg,
    input logic               req_first_reg,
    input logic               m_tlb_req_valid,
    input logic               m_tlb_req_ready
);

  localparam int PTR_W = FTQ_IDX_W + 1;

  function automatic logic is_younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(FTQ_ENTRIES);
  endfunction

  // BLOCK OF THE WALK
  // The block is followed until the request is accepted or the block is
  // dropped, because a later flush may name its pointer for another block.
  logic walk_open;
  logic [PTR_W-1:0] walk_ptr;
  wire walk_dropped = redirect_take || ftq_flush_all || fn_fencei ||
      (ftq_partial_flush && is_younger(walk_ptr, ftq_partial_flush_ptr));

  always_ff @(posedge clk) begin
    if (rst) begin
      walk_open <= 1'b0;
    end else if (walk_start) begin
      walk_open <= 1'b1;
      walk_ptr  <= f1_ptr;
    end else if (walk_dropped || (m_tlb_req_valid && m_tlb_req_ready)) begin
      walk_open <= 1'b0;
    end
  end

  wire named = walk_open && override_flush_reg && is_younger(walk_ptr, override_flush_ptr_reg);

  // NO WALK REQUEST FOR A BLOCK THAT THE REGISTERED FLUSH NAMES
  a_walk_not_flushed :
  assert property (@(posedge clk) disable iff (rst) named |-> !m_tlb_req_valid);

  c_walk_withdrawn :
  cover property (@(posedge clk) disable iff (rst) named && req_first_reg);

  // NO WALK REQUEST FOR A BLOCK DROPPED IN F1 IN THE WALK'S START CYCLE
  logic start_dropped_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_dropped_reg <= 1'b0;
    end else begin
      start_dropped_reg <= walk_start && (redirect_take || ftq_flush_all || fn_fencei);
    end
  end

  a_walk_not_dropped :
  assert property (@(posedge clk) disable iff (rst) start_dropped_reg |-> !m_tlb_req_valid);

  c_walk_dropped :
  cover property (@(posedge clk) disable iff (rst) start_dropped_reg && req_first_reg);

endmodule

bind dmi_ifu dmi_itlb_walk_checker #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_itlb_walk_checker (
    .clk                   (clk),
    .rst                   (rst),
    .walk_start            (u_itlb.start),
    .f1_ptr                (u_icache.f1_ptr_reg),
    .redirect_take         (u_icache.redirect_take),
    .ftq_flush_all         (ftq_flush_all),
    .fn_fencei             (u_icache.fn_fencei),
    .ftq_partial_flush     (ftq_partial_flush),
    .ftq_partial_flush_ptr (ftq_partial_flush_ptr),
    .override_flush_reg    (u_ftq.override_flush_reg),
    .override_flush_ptr_reg(u_ftq.override_flush_ptr_reg),
    .req_first_reg         (u_itlb.req_first_reg),
    .m_tlb_req_valid       (m_tlb_req_valid),
    .m_tlb_req_ready       (m_tlb_req_ready)
);

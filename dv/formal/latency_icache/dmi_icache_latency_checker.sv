// Redirect-to-packet bound of the L1I on a hit, bound into dmi_icache in simulation.
`include "dmi_defs.vh"

module dmi_icache_latency_checker #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W   = 6
) (
    input logic clk,
    input logic rst,

    // PORTS
    input logic [           FTQ_IDX_W:0] ftq_f0_ptr,
    input logic [         `DMI_VA_W-1:0] ftq_f0_start,
    input logic                          ftq_flush_all,
    input logic                          ftq_partial_flush,
    input logic [           FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input logic                          fn_fencei,
    input logic [                   1:0] tlb_hit,
    input logic [      2*`DMI_PPN_W-1:0] tlb_ppn,
    input logic [    2*`DMI_FAULT_W-1:0] tlb_fault,
    input logic                          ic_pkt_valid,
    input logic [           FTQ_IDX_W:0] ic_pkt_ptr,
    input logic [         `DMI_VA_W-1:0] ic_pkt_start,

    // F1 AND ARRAYS
    input logic                            redirect_take,
    input logic [           `DMI_VA_W-1:0] f1_start_reg,
    input logic [         2*`DMI_WAYS-1:0] f1_lines_valid_reg,
    input logic [`DMI_WAYS*`DMI_TAG_W-1:0] even_tags,
    input logic [`DMI_WAYS*`DMI_TAG_W-1:0] odd_tags,
    input logic                            fill_data_we,
    input logic                            fill_tag_we
);

  localparam int PTR_W = FTQ_IDX_W + 1;
  localparam int WAYS = `DMI_WAYS;
  localparam int TAG_W = `DMI_TAG_W;
  localparam int PPN_W = `DMI_PPN_W;
  localparam int FAULT_W = `DMI_FAULT_W;

  function automatic logic younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(FTQ_ENTRIES);
  endfunction

  function automatic logic dropped(logic [PTR_W-1:0] block_ptr);
    return ftq_flush_all || fn_fencei || redirect_take ||
        (ftq_partial_flush && younger(block_ptr, ftq_partial_flush_ptr));
  endfunction

  // WINDOW HIT IN F1
  wire cross_line = f1_start_reg[5] && (f1_start_reg[4:1] != 4'd0);
  wire cross_page = cross_line && (&f1_start_reg[11:6]);
  wire [WAYS*TAG_W-1:0] tags_lo = f1_start_reg[6] ? odd_tags : even_tags;
  wire [WAYS*TAG_W-1:0] tags_hi = f1_start_reg[6] ? even_tags : odd_tags;
  wire [PPN_W-1:0] ppn_lo = tlb_ppn[0+:PPN_W];
  wire [PPN_W-1:0] ppn_hi = cross_page ? tlb_ppn[PPN_W+:PPN_W] : ppn_lo;
  logic [WAYS-1:0] hit_lo;
  logic [WAYS-1:0] hit_hi;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      hit_lo[way] = f1_lines_valid_reg[way] && tags_lo[way*TAG_W+:TAG_W] == ppn_lo;
      hit_hi[way] = f1_lines_valid_reg[WAYS+way] && tags_hi[way*TAG_W+:TAG_W] == ppn_hi;
    end
  end

  wire tlb_ok = tlb_hit[0] && tlb_fault[0+:FAULT_W] == `DMI_FAULT_NONE &&
      (!cross_page || (tlb_hit[1] && tlb_fault[FAULT_W+:FAULT_W] == `DMI_FAULT_NONE));
  wire window_hit = tlb_ok && (|hit_lo) && (!cross_line || (|hit_hi));

  // PROPERTIES
  a_read_first :
  assert property (@(posedge clk) disable iff (rst)
    redirect_take |-> !fill_data_we && !fill_tag_we);

  a_no_packet_t1 :
  assert property (@(posedge clk) disable iff (rst) redirect_take |=> !ic_pkt_valid);

  a_packet_t2 :
  assert property (@(posedge clk) disable iff (rst)
    redirect_take ##1 (window_hit && !dropped($past(ftq_f0_ptr)))
    ##1 !dropped($past(ftq_f0_ptr, 2))
    |-> ic_pkt_valid && ic_pkt_ptr == $past(ftq_f0_ptr, 2) && ic_pkt_start == $past(ftq_f0_start, 2));

  c_packet_t2 :
  cover property (@(posedge clk) disable iff (rst)
    redirect_take ##1 window_hit ##1 ic_pkt_valid);

endmodule

bind dmi_icache dmi_icache_latency_checker #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_latency_checker (.*);

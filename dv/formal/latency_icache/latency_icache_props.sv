// Redirect-to-packet bound of the L1I, bound into dmi_icache in the latency proof.
`include "dmi_defs.vh"

module latency_icache_props #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W   = 6,
    parameter int MSHR_COUNT  = 16
) (
    input logic clk,
    input logic rst,

    // PORTS
    input logic                                ftq_f0_valid,
    input logic                                ftq_f0_redirect,
    input logic [                 FTQ_IDX_W:0] ftq_f0_ptr,
    input logic [               `DMI_VA_W-1:0] ftq_f0_start,
    input logic                                ftq_flush_all,
    input logic                                ftq_partial_flush,
    input logic [                 FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input logic                                fn_fencei,
    input logic [                         1:0] tlb_hit,
    input logic [            2*`DMI_PPN_W-1:0] tlb_ppn,
    input logic [          2*`DMI_FAULT_W-1:0] tlb_fault,
    input logic                                ic_pkt_valid,
    input logic [                 FTQ_IDX_W:0] ic_pkt_ptr,
    input logic [               `DMI_VA_W-1:0] ic_pkt_start,
    input logic                                m_axi_rvalid,
    input logic                                m_axi_rready,
    input logic [           `DMI_AXI_ID_W-1:0] m_axi_rid,

    // ARRAY READS AND WRITES
    input logic                                redirect_take,
    input logic [               `DMI_WAYS-1:0] read_valid_a,
    input logic [               `DMI_WAYS-1:0] read_valid_b,
    input logic [    `DMI_WAYS*`DMI_TAG_W-1:0] even_tags,
    input logic [    `DMI_WAYS*`DMI_TAG_W-1:0] odd_tags,
    input logic                                fill_data_we,
    input logic                                fill_tag_we,
    input logic [                MSHR_COUNT-1:0] mshr_busy
);

  localparam int PTR_W = FTQ_IDX_W + 1;
  localparam int VA_W = `DMI_VA_W;
  localparam int TAG_W = `DMI_TAG_W;
  localparam int PPN_W = `DMI_PPN_W;
  localparam int FAULT_W = `DMI_FAULT_W;

  function automatic logic younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(FTQ_ENTRIES);
  endfunction

  // FREE CHOICES
  // Left undriven and made free by setundef: which redirect is tracked, and
  // the way that holds each line of its window.
  wire pick;
  wire [`DMI_WAY_W-1:0] pick_way_lo;
  wire [`DMI_WAY_W-1:0] pick_way_hi;

  // TRACKED REDIRECT
  logic track1_reg;  // cycle t+1
  logic track2_reg;  // cycle t+2
  logic [PTR_W-1:0] track_ptr_reg;
  logic [VA_W-1:0] track_start_reg;
  logic [`DMI_WAY_W-1:0] way_lo_reg;
  logic [`DMI_WAY_W-1:0] way_hi_reg;
  logic beat_seen_reg;
  logic fill_seen_reg;
  logic busy_seen_reg;

  wire start = !rst && redirect_take && pick;
  wire beat = m_axi_rvalid && m_axi_rready && (m_axi_rid < MSHR_COUNT) && mshr_busy[m_axi_rid];

  always_ff @(posedge clk) begin
    if (rst) begin
      track1_reg <= 1'b0;
      track2_reg <= 1'b0;
    end else begin
      track1_reg <= start;
      track2_reg <= track1_reg;
    end
    if (start) begin
      track_ptr_reg <= ftq_f0_ptr;
      track_start_reg <= ftq_f0_start;
      way_lo_reg <= pick_way_lo;
      way_hi_reg <= pick_way_hi;
      beat_seen_reg <= beat;
      fill_seen_reg <= 1'b0;
      busy_seen_reg <= &mshr_busy;
    end else if (track1_reg) begin
      beat_seen_reg <= beat_seen_reg || beat;
      fill_seen_reg <= fill_data_we;
    end
  end

  // WINDOW GEOMETRY
  wire start_cross_line = ftq_f0_start[5] && (ftq_f0_start[4:1] != 4'd0);
  wire cross_line = track_start_reg[5] && (track_start_reg[4:1] != 4'd0);
  wire cross_page = cross_line && (&track_start_reg[11:6]);
  wire odd_lo = track_start_reg[6];
  wire [`DMI_WAYS*TAG_W-1:0] tags_lo = odd_lo ? odd_tags : even_tags;
  wire [`DMI_WAYS*TAG_W-1:0] tags_hi = odd_lo ? even_tags : odd_tags;
  wire [PPN_W-1:0] ppn_lo = tlb_ppn[0+:PPN_W];
  wire [PPN_W-1:0] ppn_hi = cross_page ? tlb_ppn[PPN_W+:PPN_W] : ppn_lo;
  wire [TAG_W-1:0] tag_lo = tags_lo[way_lo_reg*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_hi = tags_hi[way_hi_reg*TAG_W+:TAG_W];

  wire drop = rst || ftq_flush_all || fn_fencei || redirect_take ||
      (ftq_partial_flush && younger(track_ptr_reg, ftq_partial_flush_ptr));

  // HIT ASSUMPTIONS
  // Valid bits are read in the redirect cycle, tags one cycle later with the
  // ITLB answer, as the macros and flops deliver them.
  always_comb begin
    if (start) begin
      // A fence.i with the redirect clears every line, so the target cannot hit
      assume (!fn_fencei);
      assume (read_valid_a[pick_way_lo]);
      if (start_cross_line) assume (read_valid_b[pick_way_hi]);
    end
    if (track1_reg) begin
      assume (!drop);
      assume (tlb_hit[0] && tlb_fault[0+:FAULT_W] == `DMI_FAULT_NONE);
      if (cross_page) assume (tlb_hit[1] && tlb_fault[FAULT_W+:FAULT_W] == `DMI_FAULT_NONE);
      assume (tag_lo == ppn_lo);
      if (cross_line) assume (tag_hi == ppn_hi);
    end
    if (track2_reg) begin
      assume (!drop);
    end
  end

  // PROPERTIES
  always_comb begin
    if (!rst) begin
      p_redirect_read_first : assert (!redirect_take || (!fill_data_we && !fill_tag_we));
    end
    if (track1_reg) begin
      p_no_packet_t1 : assert (!ic_pkt_valid);
    end
    if (track2_reg) begin
      p_packet_t2 : assert (ic_pkt_valid && ic_pkt_ptr == track_ptr_reg &&
                            ic_pkt_start == track_start_reg);
    end
  end

  // REACHABILITY
  always_comb begin
    if (track2_reg) begin
      c_packet : cover (ic_pkt_valid);
      c_packet_cross_page : cover (ic_pkt_valid && cross_page);
      c_packet_beats : cover (ic_pkt_valid && beat_seen_reg);
      c_packet_mshrs_busy : cover (ic_pkt_valid && busy_seen_reg && (&mshr_busy));
      c_packet_refill : cover (ic_pkt_valid && beat_seen_reg && fill_seen_reg && busy_seen_reg);
    end
  end

endmodule

bind dmi_icache latency_icache_props #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W),
    .MSHR_COUNT (MSHR_COUNT)
) u_latency (.*);

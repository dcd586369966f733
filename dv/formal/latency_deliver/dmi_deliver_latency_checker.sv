// Packet-to-decode bound after a redirect, bound into dmi_deliver in simulation.
`include "dmi_defs.vh"

module dmi_deliver_latency_checker #(
    parameter int FTQ_ENTRIES = 64,
    parameter int FTQ_IDX_W   = 6
) (
    input logic clk,
    input logic rst,

    // PORTS
    input logic                                ic_pkt_valid,
    input logic                                dl_pkt_ready,
    input logic [                 FTQ_IDX_W:0] ic_pkt_ptr,
    input logic [               `DMI_VA_W-1:0] ic_pkt_start,
    input logic                                ftq_flush_all,
    input logic                                ftq_partial_flush,
    input logic [                 FTQ_IDX_W:0] ftq_partial_flush_ptr,
    input logic                                m_dec_valid,
    input logic [                `DMI_LANES-1:0] m_dec_lane_valid,
    input logic [      `DMI_LANES*`DMI_VA_W-1:0] m_dec_pc,
    input logic [      `DMI_LANES*FTQ_IDX_W-1:0] m_dec_ftq_idx
);

  localparam int PTR_W = FTQ_IDX_W + 1;
  localparam int VA_W = `DMI_VA_W;

  function automatic logic younger(logic [PTR_W-1:0] a, logic [PTR_W-1:0] b);
    logic [PTR_W-1:0] distance;
    distance = a - b;
    return distance != '0 && {1'b0, distance} <= (PTR_W + 1)'(FTQ_ENTRIES);
  endfunction

  function automatic logic dropped(logic [PTR_W-1:0] block_ptr);
    return ftq_flush_all || (ftq_partial_flush && younger(block_ptr, ftq_partial_flush_ptr));
  endfunction

  // Flush in t, no packet in t+1, the target's packet in t+2, kept to t+4
  sequence redirect_packet;
    ftq_flush_all ##1 (!ftq_flush_all && !ic_pkt_valid) ##1
        (ic_pkt_valid && !dropped(ic_pkt_ptr)) ##1 !dropped($past(ic_pkt_ptr)) ##1
        !dropped($past(ic_pkt_ptr, 2));
  endsequence

  // PROPERTIES
  a_packet_taken :
  assert property (@(posedge clk) disable iff (rst)
    ftq_flush_all ##1 (!ftq_flush_all && !ic_pkt_valid) ##1 ic_pkt_valid |-> dl_pkt_ready);

  a_port_quiet :
  assert property (@(posedge clk) disable iff (rst) ftq_flush_all |=> !m_dec_valid);

  a_port_quiet_t4 :
  assert property (@(posedge clk) disable iff (rst) redirect_packet |-> !m_dec_valid);

  a_first_lane_t5 :
  assert property (@(posedge clk) disable iff (rst)
    redirect_packet |=> m_dec_valid && m_dec_lane_valid[0] &&
      m_dec_pc[0+:VA_W] == $past(ic_pkt_start, 3) &&
      m_dec_ftq_idx[0+:FTQ_IDX_W] == $past(ic_pkt_ptr[FTQ_IDX_W-1:0], 3));

  c_first_lane_t5 :
  cover property (@(posedge clk) disable iff (rst) redirect_packet ##1 m_dec_valid);

endmodule

bind dmi_deliver dmi_deliver_latency_checker #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_latency_checker (.*);

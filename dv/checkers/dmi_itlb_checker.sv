// Assertions on the ITLB lookup ports and the L2 TLB handshake.
`include "dmi_defs.vh"

module dmi_itlb_checker (
    input logic                      clk,
    input logic                      rst,
    input logic [               1:0] ic_tlb_valid,
    input logic [               1:0] tlb_hit,
    input logic [2*`DMI_FAULT_W-1:0] tlb_fault,
    input logic                      tlb_walk_done,
    input logic                      pf_tlb_valid,
    input logic                      pf_tlb_hit,
    input logic [  `DMI_FAULT_W-1:0] pf_tlb_fault,
    input logic                      m_tlb_req_valid,
    input logic                      m_tlb_req_ready,
    input logic [    `DMI_VPN_W-1:0] m_tlb_req_vpn,
    input logic [   `DMI_ASID_W-1:0] m_tlb_req_asid,
    input logic [   `DMI_SATP_W-1:0] m_tlb_req_satp,
    input logic                      m_tlb_resp_valid,
    input logic [    `DMI_VPN_W-1:0] m_tlb_resp_vpn,
    input logic [   `DMI_ASID_W-1:0] m_tlb_resp_asid,
    input logic                      req_valid_reg,
    input logic                      req_wait_reg
);

  // OUTSTANDING REQUEST AT THE PORT
  logic outstanding;
  logic [`DMI_VPN_W-1:0] outstanding_vpn;
  logic [`DMI_ASID_W-1:0] outstanding_asid;
  wire accept = m_tlb_req_valid && m_tlb_req_ready;
  wire resp_match = m_tlb_resp_valid && outstanding && (m_tlb_resp_vpn == outstanding_vpn) &&
      (m_tlb_resp_asid == outstanding_asid);

  always @(posedge clk) begin
    if (rst) begin
      outstanding <= 1'b0;
    end else if (accept) begin
      outstanding <= 1'b1;
      outstanding_vpn <= m_tlb_req_vpn;
      outstanding_asid <= m_tlb_req_asid;
    end else if (resp_match) begin
      outstanding <= 1'b0;
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !m_tlb_req_valid && !tlb_walk_done);

  // L2 TLB HANDSHAKE
  a_req_held :
  assert property (@(posedge clk) disable iff (rst)
      m_tlb_req_valid && !m_tlb_req_ready |=> m_tlb_req_valid);
  a_req_stable :
  assert property (@(posedge clk) disable iff (rst) m_tlb_req_valid && !m_tlb_req_ready |=> $stable(
      m_tlb_req_vpn
  ) && $stable(
      m_tlb_req_asid
  ) && $stable(
      m_tlb_req_satp
  ));
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (rst) m_tlb_req_valid |-> !outstanding);
  a_req_state :
  assert property (@(posedge clk) disable iff (rst) !(req_valid_reg && req_wait_reg));

  // WALK DONE FOLLOWS EXACTLY THE MATCHING RESPONSES
  a_done_after_resp :
  assert property (@(posedge clk) disable iff (rst) resp_match |=> tlb_walk_done);
  a_done_only_after_resp :
  assert property (@(posedge clk) disable iff (rst) !resp_match |=> !tlb_walk_done);

  // LOOKUP RESULTS
  a_fetch_hit_or_fault :
  assert property (@(posedge clk) disable iff (rst)
      !(tlb_hit[0] && tlb_fault[0+:`DMI_FAULT_W] != `DMI_FAULT_NONE) &&
      !(tlb_hit[1] && tlb_fault[`DMI_FAULT_W+:`DMI_FAULT_W] != `DMI_FAULT_NONE));
  a_prefetch_idle :
  assert property (@(posedge clk) disable iff (rst)
      !pf_tlb_valid |-> !pf_tlb_hit && pf_tlb_fault == `DMI_FAULT_NONE);
  a_prefetch_hit_or_fault :
  assert property (@(posedge clk) disable iff (rst)
      !(pf_tlb_hit && pf_tlb_fault != `DMI_FAULT_NONE));
  a_fault_code :
  assert property (@(posedge clk) disable iff (rst)
      tlb_fault[0+:`DMI_FAULT_W] != 2'd3 && tlb_fault[`DMI_FAULT_W+:`DMI_FAULT_W] != 2'd3 &&
      pf_tlb_fault != 2'd3);

endmodule

bind dmi_itlb dmi_itlb_checker u_itlb_checker (.*);

// Proof harness for the ITLB walk handshake at four entries.
`include "dmi_defs.vh"

module itlb_walk_formal (
    input logic         clk,
    input logic         rst,
    input logic [  1:0] csr_priv,
    input logic [ 63:0] csr_satp,
    input logic [  1:0] ic_tlb_valid,
    input logic [127:0] ic_tlb_vaddr,
    input logic         ic_tlb_cancel,
    input logic         pf_tlb_valid,
    input logic [ 63:0] pf_tlb_vaddr,
    input logic         fn_sfence_valid,
    input logic [ 63:0] fn_sfence_vaddr,
    input logic [ 15:0] fn_sfence_asid,
    input logic         fn_sfence_vaddr_valid,
    input logic         fn_sfence_asid_valid,
    input logic         fn_satp_change,
    input logic         m_tlb_req_ready,
    input logic         m_tlb_resp_valid,
    input logic [ 35:0] m_tlb_resp_vpn,
    input logic [ 15:0] m_tlb_resp_asid,
    input logic [ 63:0] m_tlb_resp_pte,
    input logic [  1:0] m_tlb_resp_level,
    input logic [  1:0] m_tlb_resp_fault
);

  wire [1:0] tlb_hit;
  wire [87:0] tlb_ppn;
  wire [3:0] tlb_fault;
  wire tlb_walk_done;
  wire pf_tlb_hit;
  wire [43:0] pf_tlb_ppn;
  wire [1:0] pf_tlb_fault;
  wire m_tlb_req_valid;
  wire [35:0] m_tlb_req_vpn;
  wire [15:0] m_tlb_req_asid;
  wire [63:0] m_tlb_req_satp;

  dmi_itlb #(
      .ITLB_ENTRIES(4)
  ) u_itlb (
      .clk                  (clk),
      .rst                  (rst),
      .csr_priv             (csr_priv),
      .csr_satp             (csr_satp),
      .ic_tlb_valid         (ic_tlb_valid),
      .ic_tlb_vaddr         (ic_tlb_vaddr),
      .ic_tlb_cancel        (ic_tlb_cancel),
      .tlb_hit              (tlb_hit),
      .tlb_ppn              (tlb_ppn),
      .tlb_fault            (tlb_fault),
      .tlb_walk_done        (tlb_walk_done),
      .pf_tlb_valid         (pf_tlb_valid),
      .pf_tlb_vaddr         (pf_tlb_vaddr),
      .pf_tlb_hit           (pf_tlb_hit),
      .pf_tlb_ppn           (pf_tlb_ppn),
      .pf_tlb_fault         (pf_tlb_fault),
      .fn_sfence_valid      (fn_sfence_valid),
      .fn_sfence_vaddr      (fn_sfence_vaddr),
      .fn_sfence_asid       (fn_sfence_asid),
      .fn_sfence_vaddr_valid(fn_sfence_vaddr_valid),
      .fn_sfence_asid_valid (fn_sfence_asid_valid),
      .fn_satp_change       (fn_satp_change),
      .m_tlb_req_valid      (m_tlb_req_valid),
      .m_tlb_req_ready      (m_tlb_req_ready),
      .m_tlb_req_vpn        (m_tlb_req_vpn),
      .m_tlb_req_asid       (m_tlb_req_asid),
      .m_tlb_req_satp       (m_tlb_req_satp),
      .m_tlb_resp_valid     (m_tlb_resp_valid),
      .m_tlb_resp_vpn       (m_tlb_resp_vpn),
      .m_tlb_resp_asid      (m_tlb_resp_asid),
      .m_tlb_resp_pte       (m_tlb_resp_pte),
      .m_tlb_resp_level     (m_tlb_resp_level),
      .m_tlb_resp_fault     (m_tlb_resp_fault)
  );

  // START IN RESET
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (rst);

  // PORT HISTORY
  logic outstanding;
  logic [35:0] outstanding_vpn;
  logic [15:0] outstanding_asid;
  logic held;
  logic [35:0] held_vpn;
  logic [15:0] held_asid;
  logic [63:0] held_satp;
  logic matched;
  logic was_reset;
  wire resp_match = m_tlb_resp_valid && outstanding && (m_tlb_resp_vpn == outstanding_vpn) &&
      (m_tlb_resp_asid == outstanding_asid);

  always @(posedge clk) begin
    held <= !rst && m_tlb_req_valid && !m_tlb_req_ready;
    held_vpn <= m_tlb_req_vpn;
    held_asid <= m_tlb_req_asid;
    held_satp <= m_tlb_req_satp;
    matched <= !rst && resp_match;
    was_reset <= rst;
    if (rst) begin
      outstanding <= 1'b0;
    end else if (m_tlb_req_valid && m_tlb_req_ready) begin
      outstanding <= 1'b1;
      outstanding_vpn <= m_tlb_req_vpn;
      outstanding_asid <= m_tlb_req_asid;
    end else if (resp_match) begin
      outstanding <= 1'b0;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (started) begin
      if (rst) begin
        assert (!m_tlb_req_valid && !tlb_walk_done);
      end else begin
        if (held) begin
          assert (m_tlb_req_valid && m_tlb_req_vpn == held_vpn && m_tlb_req_asid == held_asid &&
                  m_tlb_req_satp == held_satp);
        end
        assert (!(m_tlb_req_valid && outstanding));
        if (!was_reset) begin
          assert (tlb_walk_done == matched);
        end
      end
    end
  end

endmodule

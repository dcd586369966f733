// L2 TLB model that walks Sv39 and Sv48 page tables in the shared memory.
module tb_l2_tlb
  import tb_pkg::*;
(
    input wire clk,
    input wire rst,

    input  wire        m_tlb_req_valid,
    output logic       m_tlb_req_ready,
    input  wire [35:0] m_tlb_req_vpn,
    input  wire [15:0] m_tlb_req_asid,
    input  wire [63:0] m_tlb_req_satp,
    output logic       m_tlb_resp_valid,
    output logic [35:0] m_tlb_resp_vpn,
    output logic [15:0] m_tlb_resp_asid,
    output logic [63:0] m_tlb_resp_pte,
    output logic [ 1:0] m_tlb_resp_level,
    output logic [ 1:0] m_tlb_resp_fault
);

  // SETTINGS
  int unsigned latency_min = 1;
  int unsigned latency_max = 30;
  int unsigned ready_pct = 70;
  int unsigned spurious_permille = 0;
  longint unsigned seed = 1;
  tb_random random;

  // OUTSTANDING WALK
  bit busy;
  longint unsigned due;
  logic [35:0] walk_vpn;
  logic [15:0] walk_asid;
  longint unsigned walk_epoch;
  walk_t walk;

  // HOLD CHECK STATE
  bit req_waiting;
  logic [35:0] held_vpn;
  logic [15:0] held_asid;
  logic [63:0] held_satp;

  longint unsigned request_count = 0;
  longint unsigned fault_count = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("tlb_latency_min=%d", latency_min));
    void'($value$plusargs("tlb_latency_max=%d", latency_max));
    void'($value$plusargs("tlb_ready_pct=%d", ready_pct));
    void'($value$plusargs("tlb_spurious_permille=%d", spurious_permille));
    if (latency_min < 1) latency_min = 1;
    random = new(seed, 2);
    busy = 0;
    req_waiting = 0;
    m_tlb_req_ready = 0;
    m_tlb_resp_valid = 0;
    m_tlb_resp_vpn = 0;
    m_tlb_resp_asid = 0;
    m_tlb_resp_pte = 0;
    m_tlb_resp_level = 0;
    m_tlb_resp_fault = 0;
  end

  always @(posedge clk) begin
    if (rst) begin
      busy = 0;
      tlb_busy = 0;
      req_waiting = 0;
      m_tlb_resp_valid <= 0;
      m_tlb_req_ready <= random.chance(ready_pct);
    end else begin
      m_tlb_resp_valid <= 0;

      // request held until ready with stable fields
      if (req_waiting) begin
        if (!m_tlb_req_valid)
          tb_error($sformatf("L2 TLB request for VPN %h dropped before ready", held_vpn));
        else if (m_tlb_req_vpn != held_vpn || m_tlb_req_asid != held_asid
                 || m_tlb_req_satp != held_satp)
          tb_error($sformatf("L2 TLB request changed while waiting (VPN %h to %h)", held_vpn,
                             m_tlb_req_vpn));
      end
      req_waiting = m_tlb_req_valid && !m_tlb_req_ready;
      held_vpn = m_tlb_req_vpn;
      held_asid = m_tlb_req_asid;
      held_satp = m_tlb_req_satp;

      // walk at acceptance, so a walk that an sfence.vma overtakes returns the old leaf
      if (m_tlb_req_valid && m_tlb_req_ready) begin
        if (busy)
          tb_error($sformatf("L2 TLB request for VPN %h while VPN %h is outstanding",
                             m_tlb_req_vpn, walk_vpn));
        if (m_tlb_req_satp[63:60] != 4'd8 && m_tlb_req_satp[63:60] != 4'd9)
          tb_error($sformatf("L2 TLB request with satp MODE %0d", m_tlb_req_satp[63:60]));
        if (m_tlb_req_asid != m_tlb_req_satp[59:44])
          tb_error($sformatf("L2 TLB request ASID %h differs from satp ASID %h", m_tlb_req_asid,
                             m_tlb_req_satp[59:44]));
        walk = page_walk(m_tlb_req_satp, m_tlb_req_vpn);
        walk_vpn = m_tlb_req_vpn;
        walk_asid = m_tlb_req_asid;
        walk_epoch = tlb_epoch;
        tlb_walk_vpn = longint'(m_tlb_req_vpn);
        busy = 1;
        tlb_busy = 1;
        due = cycle + random.range(latency_min, latency_max);
        request_count++;
        for (int level = 0; level < 4; level++)
          page_last_request[page_key(level, longint'(m_tlb_req_vpn))] = cycle;
      end

      // response, one cycle, no backpressure
      if (busy && cycle + 1 >= due) begin
        m_tlb_resp_valid <= 1;
        m_tlb_resp_vpn <= walk_vpn;
        m_tlb_resp_asid <= walk_asid;
        m_tlb_resp_pte <= walk.pte;
        m_tlb_resp_level <= walk.level[1:0];
        m_tlb_resp_fault <= walk.page_fault ? 2'd1 : walk.access_fault ? 2'd2 : 2'd0;
        if (walk.page_fault || walk.access_fault) fault_count++;
        else if (walk_epoch == tlb_epoch)
          page_walked[page_key(walk.level, longint'(walk_vpn))] = 1;
        busy = 0;
        tlb_busy = 0;
      end else if (spurious_permille != 0 && random.range(0, 999) < spurious_permille) begin
        // a response that matches no outstanding request, which the IFU must drop
        m_tlb_resp_valid <= 1;
        m_tlb_resp_vpn <= busy ? walk_vpn ^ 36'h1 : 36'(random.next64());
        m_tlb_resp_asid <= 16'(random.next64());
        m_tlb_resp_pte <= 64'h0000_0000_0000_00cf;
        m_tlb_resp_level <= 2'd0;
        m_tlb_resp_fault <= 2'd0;
      end
      m_tlb_req_ready <= random.chance(ready_pct);
    end
  end

endmodule

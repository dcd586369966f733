// Fully associative ITLB with three lookup ports and the L2 TLB request port.
`include "dmi_defs.vh"

module dmi_itlb #(
    parameter ITLB_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    input wire [`DMI_PRIV_W-1:0] csr_priv,
    input wire [`DMI_SATP_W-1:0] csr_satp,

    // FETCH LOOKUPS
    input  wire [               1:0] ic_tlb_valid,
    input  wire [   2*`DMI_VA_W-1:0] ic_tlb_vaddr,
    input  wire                      ic_tlb_cancel,
    output wire [               1:0] tlb_hit,
    output wire [  2*`DMI_PPN_W-1:0] tlb_ppn,
    output wire [2*`DMI_FAULT_W-1:0] tlb_fault,
    output wire                      tlb_walk_done,

    // PREFETCH LOOKUP
    input  wire                    pf_tlb_valid,
    input  wire [   `DMI_VA_W-1:0] pf_tlb_vaddr,
    output wire                    pf_tlb_hit,
    output wire [  `DMI_PPN_W-1:0] pf_tlb_ppn,
    output wire [`DMI_FAULT_W-1:0] pf_tlb_fault,

    // FLUSHES
    input wire                   fn_sfence_valid,
    input wire [  `DMI_VA_W-1:0] fn_sfence_vaddr,
    input wire [`DMI_ASID_W-1:0] fn_sfence_asid,
    input wire                   fn_sfence_vaddr_valid,
    input wire                   fn_sfence_asid_valid,
    input wire                   fn_satp_change,

    // L2 TLB PORT
    output wire                    m_tlb_req_valid,
    input  wire                    m_tlb_req_ready,
    output wire [  `DMI_VPN_W-1:0] m_tlb_req_vpn,
    output wire [ `DMI_ASID_W-1:0] m_tlb_req_asid,
    output wire [ `DMI_SATP_W-1:0] m_tlb_req_satp,
    input  wire                    m_tlb_resp_valid,
    input  wire [  `DMI_VPN_W-1:0] m_tlb_resp_vpn,
    input  wire [ `DMI_ASID_W-1:0] m_tlb_resp_asid,
    input  wire [            63:0] m_tlb_resp_pte,
    input  wire [`DMI_LEVEL_W-1:0] m_tlb_resp_level,
    input  wire [`DMI_FAULT_W-1:0] m_tlb_resp_fault
);


  localparam ENTRIES = ITLB_ENTRIES;
  localparam INDEX_W = $clog2(ITLB_ENTRIES);
  localparam VA_W = `DMI_VA_W;
  localparam VPN_W = `DMI_VPN_W;
  localparam PPN_W = `DMI_PPN_W;
  localparam ASID_W = `DMI_ASID_W;
  localparam LEVEL_W = `DMI_LEVEL_W;
  localparam FAULT_W = `DMI_FAULT_W;
  localparam PART_W = 9;  // VPN bits per page-table level

  // SATP FIELDS
  localparam SATP_MODE_LO = 60;
  localparam SATP_ASID_LO = 44;

  // PTE FIELDS
  localparam PTE_V = 0;
  localparam PTE_R = 1;
  localparam PTE_W = 2;
  localparam PTE_X = 3;
  localparam PTE_U = 4;
  localparam PTE_G = 5;
  localparam PTE_A = 6;
  localparam PTE_PPN_LO = 10;
  localparam PTE_HIGH_LO = PTE_PPN_LO + PPN_W;  // reserved, PBMT and N

  // TRANSLATION CONTEXT
  wire [3:0] satp_mode = csr_satp[SATP_MODE_LO+:4];
  wire sv48 = (satp_mode == `DMI_SATP_MODE_SV48);
  wire paged = sv48 || (satp_mode == `DMI_SATP_MODE_SV39);
  wire translate = paged && (csr_priv != `DMI_PRIV_M);
  wire [ASID_W-1:0] asid = csr_satp[SATP_ASID_LO+:ASID_W];

  // ENTRY STORAGE
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [ENTRIES-1:0] entry_valid_next;
  wire [ENTRIES*VPN_W-1:0] entry_vpn;
  wire [ENTRIES*ASID_W-1:0] entry_asid;
  wire [ENTRIES-1:0] entry_global;
  wire [ENTRIES*LEVEL_W-1:0] entry_level;
  wire [ENTRIES-1:0] entry_sv48;
  wire [ENTRIES-1:0] entry_user;
  wire [ENTRIES*PPN_W-1:0] entry_ppn;
  reg [INDEX_W-1:0] victim_reg;
  reg [INDEX_W-1:0] victim_next;

  // WALK STATE
  reg req_valid_reg;
  reg req_valid_next;
  reg req_first_reg;  // set up last cycle, not yet shown at the port
  reg req_wait_reg;  // accepted, response not yet back
  reg req_wait_next;
  reg req_stale_reg;
  reg req_stale_next;
  reg [VPN_W-1:0] req_vpn_reg;
  reg [VPN_W-1:0] req_vpn_next;
  reg [ASID_W-1:0] req_asid_reg;
  reg [ASID_W-1:0] req_asid_next;
  reg [`DMI_SATP_W-1:0] req_satp_reg;
  reg [`DMI_SATP_W-1:0] req_satp_next;
  reg done_reg;
  reg done_next;

  // FAULT REGISTER
  reg fault_valid_reg;
  reg fault_valid_next;
  reg [VPN_W-1:0] fault_vpn_reg;
  reg [VPN_W-1:0] fault_vpn_next;
  reg [ASID_W-1:0] fault_asid_reg;
  reg [ASID_W-1:0] fault_asid_next;
  reg [FAULT_W-1:0] fault_code_reg;
  reg [FAULT_W-1:0] fault_code_next;
  reg [`DMI_PRIV_W-1:0] priv_reg;

  // LOOKUP PORTS
  wire [2:0] port_hit;
  wire [3*PPN_W-1:0] port_ppn;
  wire [3*FAULT_W-1:0] port_fault;
  wire [2:0] port_miss;
  wire [3*VPN_W-1:0] port_vpn;
  wire [3*VA_W-1:0] port_vaddr = {pf_tlb_vaddr, ic_tlb_vaddr};

  genvar port;
  generate
    for (port = 0; port < 3; port = port + 1) begin : g_port
      dmi_itlb_lookup #(
          .ITLB_ENTRIES(ENTRIES)
      ) u_lookup (
          .vaddr       (port_vaddr[port*VA_W+:VA_W]),
          .priv        (csr_priv),
          .translate   (translate),
          .sv48        (sv48),
          .asid        (asid),
          .entry_valid (entry_valid_reg),
          .entry_vpn   (entry_vpn),
          .entry_asid  (entry_asid),
          .entry_global(entry_global),
          .entry_level (entry_level),
          .entry_sv48  (entry_sv48),
          .entry_user  (entry_user),
          .entry_ppn   (entry_ppn),
          .fault_valid (fault_valid_reg),
          .fault_vpn   (fault_vpn_reg),
          .fault_asid  (fault_asid_reg),
          .fault_code  (fault_code_reg),
          .hit         (port_hit[port]),
          .ppn         (port_ppn[port*PPN_W+:PPN_W]),
          .fault       (port_fault[port*FAULT_W+:FAULT_W]),
          .miss        (port_miss[port]),
          .vpn         (port_vpn[port*VPN_W+:VPN_W])
      );
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // The prefetch port never starts a walk, so its miss and page are not used
  wire pf_miss = port_miss[2];
  wire [VPN_W-1:0] pf_vpn = port_vpn[2*VPN_W+:VPN_W];
  // An address flush needs only the virtual page
  wire [`DMI_VA_W-1:0] sfence_vaddr_unused = fn_sfence_vaddr;
  /* verilator lint_on UNUSEDSIGNAL */

  // The fetch results are not gated by their lookup valids, which arrive
  // late from F1. The L1I applies its own valids where F2 loads the results.
  assign tlb_hit = port_hit[1:0];
  assign tlb_ppn = port_ppn[0+:2*PPN_W];
  assign tlb_fault = port_fault[0+:2*FAULT_W];
  assign pf_tlb_hit = pf_tlb_valid && port_hit[2];
  assign pf_tlb_ppn = port_ppn[2*PPN_W+:PPN_W];
  assign pf_tlb_fault = {FAULT_W{pf_tlb_valid}} & port_fault[2*FAULT_W+:FAULT_W];

  // WALK START
  // The second fetch page walks only once the first page hits, because a
  // fault on the first page ends the block there. A request withdrawn in
  // this cycle leaves the walk logic free, so that the lookup of the block
  // that follows a redirect, which meets the withdrawal, starts its walk.
  wire cancel;
  wire busy = (req_valid_reg && !cancel) || req_wait_reg;
  wire first_miss = ic_tlb_valid[0] && port_miss[0];
  wire second_miss = ic_tlb_valid[1] && port_miss[1] && (!ic_tlb_valid[0] || port_hit[0]);
  wire start = !busy && (first_miss || second_miss);
  wire [VPN_W-1:0] start_vpn = first_miss ? port_vpn[0+:VPN_W] : port_vpn[VPN_W+:VPN_W];
  wire flush = fn_sfence_valid || fn_satp_change;

  // A request whose block a registered flush drops is withdrawn before the port sees it
  assign cancel = req_first_reg && ic_tlb_cancel;
  wire req_show = req_valid_reg && !cancel;

  // RESPONSE CHECKS
  wire resp_take = m_tlb_resp_valid && req_wait_reg && (m_tlb_resp_vpn == req_vpn_reg) &&
      (m_tlb_resp_asid == req_asid_reg);
  wire resp_drop = req_stale_reg || flush;
  wire [PPN_W-1:0] pte_ppn = m_tlb_resp_pte[PTE_PPN_LO+:PPN_W];
  wire req_sv48 = (req_satp_reg[SATP_MODE_LO+:4] == `DMI_SATP_MODE_SV48);
  reg misaligned;

  always @(*) begin
    case (m_tlb_resp_level)
      `DMI_LEVEL_4K: misaligned = 1'b0;
      `DMI_LEVEL_2M: misaligned = |pte_ppn[PART_W-1:0];
      `DMI_LEVEL_1G: misaligned = |pte_ppn[2*PART_W-1:0];
      default: misaligned = (|pte_ppn[3*PART_W-1:0]) || !req_sv48;
    endcase
  end

  wire leaf_bad = !m_tlb_resp_pte[PTE_V] || !m_tlb_resp_pte[PTE_X] || !m_tlb_resp_pte[PTE_A] ||
      (m_tlb_resp_pte[PTE_W] && !m_tlb_resp_pte[PTE_R]) || (|m_tlb_resp_pte[63:PTE_HIGH_LO]) ||
      misaligned;
  wire [FAULT_W-1:0] resp_fault = (m_tlb_resp_fault == `DMI_FAULT_NONE) ?
      (leaf_bad ? `DMI_FAULT_PAGE : `DMI_FAULT_NONE) :
      ((m_tlb_resp_fault == `DMI_FAULT_PAGE) ? `DMI_FAULT_PAGE : `DMI_FAULT_ACCESS);
  wire install = resp_take && !resp_drop && (resp_fault == `DMI_FAULT_NONE);
  wire hold_fault = resp_take && !resp_drop && (resp_fault != `DMI_FAULT_NONE);

  // WALK CONTROL
  always @(*) begin
    req_valid_next = req_valid_reg;
    req_wait_next  = req_wait_reg;
    req_stale_next = req_stale_reg;
    req_vpn_next   = req_vpn_reg;
    req_asid_next  = req_asid_reg;
    req_satp_next  = req_satp_reg;
    done_next      = resp_take;

    if (start) begin
      req_valid_next = 1'b1;
      req_stale_next = 1'b0;
      req_vpn_next   = start_vpn;
      req_asid_next  = asid;
      req_satp_next  = csr_satp;
    end else if (busy && flush) begin
      req_stale_next = 1'b1;
    end

    if (req_show && m_tlb_req_ready) begin
      req_valid_next = 1'b0;
      req_wait_next  = 1'b1;
    end
    if (cancel && !start) begin
      req_valid_next = 1'b0;
    end
    if (resp_take) begin
      req_wait_next = 1'b0;
    end
  end

  // FAULT REGISTER UPDATE
  always @(*) begin
    fault_valid_next = fault_valid_reg;
    fault_vpn_next   = fault_vpn_reg;
    fault_asid_next  = fault_asid_reg;
    fault_code_next  = fault_code_reg;
    // A trap changes privilege, so clearing here lets the faulting fetch walk
    // again after its handler has fixed the page without an sfence.vma.
    if (start || flush || (csr_priv != priv_reg)) begin
      fault_valid_next = 1'b0;
    end
    if (hold_fault) begin
      fault_valid_next = 1'b1;
      fault_vpn_next   = req_vpn_reg;
      fault_asid_next  = req_asid_reg;
      fault_code_next  = resp_fault;
    end
  end

  // SFENCE.VMA MATCH
  wire [VPN_W-1:0] sfence_vpn_sv48 = fn_sfence_vaddr[`DMI_PAGE_OFF_W+:VPN_W];
  wire [VPN_W-1:0] sfence_vpn_sv39 = {
    {VPN_W - 3 * PART_W{1'b0}}, fn_sfence_vaddr[`DMI_PAGE_OFF_W+:3*PART_W]
  };
  wire [ENTRIES-1:0] sfence_hit;

  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_sfence
      wire [VPN_W-1:0] tag = entry_vpn[entry*VPN_W+:VPN_W];
      wire [LEVEL_W-1:0] level = entry_level[entry*LEVEL_W+:LEVEL_W];
      wire [VPN_W-1:0] differ = tag ^ (entry_sv48[entry] ? sfence_vpn_sv48 : sfence_vpn_sv39);
      wire same_page = !(|differ[VPN_W-1:3*PART_W]) &&
          (!(|differ[3*PART_W-1:2*PART_W]) || (level == `DMI_LEVEL_512G)) &&
          (!(|differ[2*PART_W-1:PART_W]) || (level >= `DMI_LEVEL_1G)) &&
          (!(|differ[PART_W-1:0]) || (level != `DMI_LEVEL_4K));
      wire same_asid = !entry_global[entry] && (entry_asid[entry*ASID_W+:ASID_W] == fn_sfence_asid);
      assign sfence_hit[entry] = (!fn_sfence_vaddr_valid || same_page) &&
          (!fn_sfence_asid_valid || same_asid);
    end
  endgenerate

  // ENTRY UPDATE
  wire [ENTRIES-1:0] install_onehot = {{ENTRIES - 1{1'b0}}, install} << victim_reg;

  always @(*) begin
    entry_valid_next = entry_valid_reg | install_onehot;
    if (fn_sfence_valid) begin
      entry_valid_next = entry_valid_reg & ~sfence_hit;
    end
    victim_next = victim_reg;
    if (install) begin
      victim_next = (victim_reg == ENTRIES - 1) ? {INDEX_W{1'b0}} : victim_reg + 1'b1;
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
      victim_reg      <= {INDEX_W{1'b0}};
      req_valid_reg   <= 1'b0;
      req_first_reg   <= 1'b0;
      req_wait_reg    <= 1'b0;
      req_stale_reg   <= 1'b0;
      req_vpn_reg     <= {VPN_W{1'b0}};
      req_asid_reg    <= {ASID_W{1'b0}};
      req_satp_reg    <= {`DMI_SATP_W{1'b0}};
      done_reg        <= 1'b0;
      fault_valid_reg <= 1'b0;
      fault_vpn_reg   <= {VPN_W{1'b0}};
      fault_asid_reg  <= {ASID_W{1'b0}};
      fault_code_reg  <= `DMI_FAULT_NONE;
      priv_reg        <= csr_priv;
    end else begin
      entry_valid_reg <= entry_valid_next;
      victim_reg      <= victim_next;
      req_valid_reg   <= req_valid_next;
      req_first_reg   <= start;
      req_wait_reg    <= req_wait_next;
      req_stale_reg   <= req_stale_next;
      req_vpn_reg     <= req_vpn_next;
      req_asid_reg    <= req_asid_next;
      req_satp_reg    <= req_satp_next;
      done_reg        <= done_next;
      fault_valid_reg <= fault_valid_next;
      fault_vpn_reg   <= fault_vpn_next;
      fault_asid_reg  <= fault_asid_next;
      fault_code_reg  <= fault_code_next;
      priv_reg        <= csr_priv;
    end
  end

  // Entry contents are data and are qualified by the valid bits
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_store
      reg [VPN_W-1:0] vpn_reg;
      reg [ASID_W-1:0] asid_reg;
      reg global_reg;
      reg [LEVEL_W-1:0] level_reg;
      reg sv48_reg;
      reg user_reg;
      reg [PPN_W-1:0] ppn_reg;

      always @(posedge clk) begin
        if (install_onehot[entry]) begin
          vpn_reg    <= req_vpn_reg;
          asid_reg   <= req_asid_reg;
          global_reg <= m_tlb_resp_pte[PTE_G];
          level_reg  <= m_tlb_resp_level;
          sv48_reg   <= req_sv48;
          user_reg   <= m_tlb_resp_pte[PTE_U];
          ppn_reg    <= pte_ppn;
        end
      end

      assign entry_vpn[entry*VPN_W+:VPN_W] = vpn_reg;
      assign entry_asid[entry*ASID_W+:ASID_W] = asid_reg;
      assign entry_global[entry] = global_reg;
      assign entry_level[entry*LEVEL_W+:LEVEL_W] = level_reg;
      assign entry_sv48[entry] = sv48_reg;
      assign entry_user[entry] = user_reg;
      assign entry_ppn[entry*PPN_W+:PPN_W] = ppn_reg;
    end
  endgenerate

  // OUTPUTS
  assign tlb_walk_done   = done_reg && !rst;
  assign m_tlb_req_valid = req_show && !rst;
  assign m_tlb_req_vpn   = req_vpn_reg;
  assign m_tlb_req_asid  = req_asid_reg;
  assign m_tlb_req_satp  = req_satp_reg;

endmodule

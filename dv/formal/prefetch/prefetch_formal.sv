// Formal harness of the prefetch engine at 8 FTQ entries: no request for a faulting or non-cacheable page.
`include "dmi_defs.vh"

module prefetch_formal #(
    parameter PMP_ENTRIES = 2,
    parameter PMA_REGIONS = 2
) (
    input logic clk,
    input logic rst,

    input logic                                   ctrl_pf_enable,
    input logic                                   ctrl_hint_enable,
    input logic [                `DMI_LEAD_W-1:0] ctrl_lead_init,
    input logic [                `DMI_LEAD_W-1:0] ctrl_lead_min,
    input logic [                `DMI_LEAD_W-1:0] ctrl_lead_max,
    input logic [                            3:0] ftq_pf_ptr,
    input logic [                            3:0] ftq_fetch_ptr,
    input logic [                            3:0] ftq_predict_ptr,
    input logic                                   ftq_pf_flush,
    input logic [                  `DMI_VA_W-1:0] ftq_pf_start,
    input logic                                   ftq_pf_taken,
    input logic [              `DMI_HW_IDX_W-1:0] ftq_pf_offset,
    input logic                                   fn_fencei,
    input logic                                   fn_sfence_valid,
    input logic                                   fn_satp_change,
    input logic [                `DMI_PRIV_W-1:0] csr_priv,
    input logic                                   pf_tlb_hit,
    input logic [                 `DMI_PPN_W-1:0] pf_tlb_ppn,
    input logic [               `DMI_FAULT_W-1:0] pf_tlb_fault,
    input logic [ PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input logic [PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input logic [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input logic [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input logic [PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    input logic [       `DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags,
    input logic [       `DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags,
    input logic [                  `DMI_WAYS-1:0] ic_probe_valid,
    input logic                                   ic_probe_done,
    input logic                                   pf_buffer_hit,
    input logic                                   pf_accept,
    input logic                                   pf_match,
    input logic                                   ic_pf_done,
    input logic                                   ic_pf_late,
    input logic                                   ic_pf_unused,
    input logic                                   m_hint_ready,
    input logic [                 `DMI_PPN_W-1:0] watched_ppn
);

  localparam int LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam int PROT_W = PMP_ENTRIES * (`DMI_PMP_CFG_W + `DMI_PMP_ADDR_W) +
      PMA_REGIONS * (2 * `DMI_PMA_PAGE_W + `DMI_PMA_ATTR_W);

  logic [    `DMI_LEAD_W-1:0] pf_lead;
  logic [                3:0] pf_rd_ptr;
  logic                       pf_advance;
  logic                       pf_stop_valid;
  logic [                3:0] pf_stop_ptr;
  logic                       pf_tlb_valid;
  logic [      `DMI_VA_W-1:0] pf_tlb_vaddr;
  logic                       pf_probe_en;
  logic [     `DMI_SET_W-1:0] pf_probe_set;
  logic [         LINE_W-1:0] pf_buffer_line;
  logic                       pf_valid;
  logic [         LINE_W-1:0] pf_line;
  logic [     `DMI_SET_W-1:0] pf_set;
  logic                       pf_crit;
  logic                       m_hint_valid;
  logic [`DMI_AXI_ADDR_W-1:0] m_hint_addr;

  dmi_prefetch #(
      .VARIANT       (0),
      .FTQ_ENTRIES   (8),
      .FTQ_IDX_W     (3),
      .FILTER_ENTRIES(2),
      .FILTER_IDX_W  (1),
      .PMP_ENTRIES   (PMP_ENTRIES),
      .PMA_REGIONS   (PMA_REGIONS)
  ) u_prefetch (
      .*
  );

  // Start in reset, after which reset may come in any cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (rst);

  // ENVIRONMENT
  // The watched page is fixed for a run. The protection registers may change
  // in any cycle, and a request is checked against those of the cycle before.
  logic [ PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] pmpcfg_reg;
  logic [PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] pmpaddr_reg;
  logic [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] pma_base_reg;
  logic [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] pma_limit_reg;
  logic [PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] pma_attr_reg;
  logic [                 `DMI_PPN_W-1:0] watched_reg;

  always_ff @(posedge clk) begin
    pmpcfg_reg    <= csr_pmpcfg;
    pmpaddr_reg   <= csr_pmpaddr;
    pma_base_reg  <= csr_pma_base;
    pma_limit_reg <= csr_pma_limit;
    pma_attr_reg  <= csr_pma_attr;
    watched_reg   <= watched_ppn;
  end

  always_comb begin
    if (!init_reg) begin
      assume (watched_ppn == watched_reg);
    end
  end

  // WATCHED PAGE
  // The watched page counts as translated only after a prefetch-port lookup
  // returned it with a hit and no fault, since the last sfence.vma, satp or
  // privilege change.
  logic [`DMI_PRIV_W-1:0] priv_reg;
  logic watched_ok_reg;
  wire context_change = fn_sfence_valid || fn_satp_change || (csr_priv != priv_reg);

  always_ff @(posedge clk) begin
    priv_reg <= csr_priv;
    if (rst || context_change) begin
      watched_ok_reg <= 1'b0;
    end else if (pf_tlb_valid && pf_tlb_hit && pf_tlb_fault == `DMI_FAULT_NONE &&
                 pf_tlb_ppn == watched_ppn) begin
      watched_ok_reg <= 1'b1;
    end
  end

  wire  watched_line = pf_line[LINE_W-1-:`DMI_PPN_W] == watched_ppn;

  // PROTECTION OF THE REQUESTED LINE
  logic pmp_allow;
  logic pma_exec;
  logic pma_cache;

  dmi_pmp_check #(
      .PMP_ENTRIES(PMP_ENTRIES)
  ) u_pmp (
      .paddr      ({pf_line, 6'd0}),
      .priv       (priv_reg),
      .csr_pmpcfg (pmpcfg_reg),
      .csr_pmpaddr(pmpaddr_reg),
      .allow      (pmp_allow)
  );

  dmi_pma_check #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_pma (
      .paddr        ({pf_line, 6'd0}),
      .csr_pma_base (pma_base_reg),
      .csr_pma_limit(pma_limit_reg),
      .csr_pma_attr (pma_attr_reg),
      .executable   (pma_exec),
      .cacheable    (pma_cache)
  );

  wire line_allowed = pmp_allow && pma_exec && pma_cache;

  // PROPERTIES
  always_comb begin
    if (!rst && !init_reg) begin
      p_translated : assert (!pf_valid || !watched_line || watched_ok_reg);
      p_allowed : assert (!pf_valid || line_allowed);
      p_disabled : assert (ctrl_pf_enable || !pf_valid);
    end
  end

  // INDUCTION INVARIANTS
  // The engine keeps its own copies of the protection registers and the
  // privilege, and a line in Q0 or Q1 that is to become a request has
  // already passed the checks that the properties repeat.
  wire [PROT_W-1:0] prot_copy = {
    pmpcfg_reg, pmpaddr_reg, pma_base_reg, pma_limit_reg, pma_attr_reg
  };

  always_comb begin
    if (!init_reg) begin
      i_prot_copy : assert (u_prefetch.prot_reg == prot_copy && u_prefetch.priv_reg == priv_reg);
      i_q0_translated :
      assert (!(u_prefetch.q0_valid_reg && !u_prefetch.q0_hint_reg && u_prefetch.q0_tlb_ok_reg &&
                u_prefetch.q0_ppn_reg == watched_ppn) || watched_ok_reg);
      i_q1_translated :
      assert (!(u_prefetch.q1_valid_reg && !u_prefetch.q1_hint_reg && watched_line) ||
              watched_ok_reg);
      i_q1_allowed :
      assert (!(u_prefetch.q1_valid_reg && !u_prefetch.q1_hint_reg && u_prefetch.q1_prot_ok_reg &&
                !u_prefetch.prot_change_reg) || line_allowed);
    end
  end

  // REACHABILITY
  always_comb begin
    if (!rst && !init_reg) begin
      c_request : cover (pf_valid && pf_accept);
      c_stop : cover (pf_stop_valid);
      c_watched : cover (pf_valid && watched_line);
      c_user_request : cover (pf_valid && priv_reg != `DMI_PRIV_M);
    end
  end

endmodule

// Bound checker of the prefetch engine: page rules, enable, lead bounds and the hint handshake.
`include "dmi_defs.vh"

module dmi_prefetch_checker #(
    parameter VARIANT = 0,
    parameter FTQ_IDX_W = 6,
    parameter PMP_ENTRIES = `DMI_PMP_ENTRIES,
    parameter PMA_REGIONS = `DMI_PMA_REGIONS,
    localparam int PROT_W = PMP_ENTRIES * (`DMI_PMP_CFG_W + `DMI_PMP_ADDR_W) +
        PMA_REGIONS * (2 * `DMI_PMA_PAGE_W + `DMI_PMA_ATTR_W)
) (
    input logic clk,
    input logic rst,

    input logic                   ctrl_pf_enable,
    input logic                   ctrl_hint_enable,
    input logic [`DMI_LEAD_W-1:0] ctrl_lead_init,
    input logic [`DMI_LEAD_W-1:0] ctrl_lead_min,
    input logic [`DMI_LEAD_W-1:0] ctrl_lead_max,
    input logic [`DMI_LEAD_W-1:0] pf_lead,

    input logic                   fn_fencei,
    input logic                   fn_sfence_valid,
    input logic                   fn_satp_change,
    input logic [`DMI_PRIV_W-1:0] csr_priv,

    input logic                    pf_tlb_valid,
    input logic [   `DMI_VA_W-1:0] pf_tlb_vaddr,
    input logic                    pf_tlb_hit,
    input logic [  `DMI_PPN_W-1:0] pf_tlb_ppn,
    input logic [`DMI_FAULT_W-1:0] pf_tlb_fault,

    input logic [ PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input logic [PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input logic [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input logic [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input logic [PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,

    input logic                                 ftq_pf_flush,
    input logic                                 pf_probe_en,
    input logic                                 pf_valid,
    input logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line,
    input logic [               `DMI_SET_W-1:0] pf_set,
    input logic                                 pf_accept,

    input logic                       m_hint_valid,
    input logic                       m_hint_ready,
    input logic [`DMI_AXI_ADDR_W-1:0] m_hint_addr,

    // ENGINE STATE
    input logic [                  FTQ_IDX_W:0] pf_rd_ptr,
    input logic [                `DMI_VA_W-1:0] ftq_pf_start,
    input logic                                 w_step,
    input logic                                 w_emit,
    input logic                                 second_reg,
    input logic                                 w_hint,
    input logic [                  FTQ_IDX_W:0] walk_ptr,
    input logic                                 pf_advance,
    input logic [                  FTQ_IDX_W:0] t_ptr_reg,
    input logic [`DMI_VA_W-`DMI_LINE_OFF_W-1:0] t_line_reg,
    input logic                                 q0_valid_reg,
    input logic                                 q0_hint_reg,
    input logic                                 q0_tlb_ok_reg,
    input logic [               `DMI_PPN_W-1:0] q0_ppn_reg,
    input logic                                 q1_valid_reg,
    input logic                                 q1_hint_reg,
    input logic                                 q1_prot_ok_reg,
    input logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] q1_line_reg,
    input logic                                 prot_change_reg,
    input logic [              `DMI_PRIV_W-1:0] priv_reg,
    input logic [                   PROT_W-1:0] prot_reg
);

  localparam int LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam int PPN_W = `DMI_PPN_W;

  // PAGES TRANSLATED WITHOUT FAULT SINCE THE LAST CONTEXT CHANGE
  // Every page that the prefetch port saw hit without a fault is recorded,
  // and the record is dropped by sfence.vma, a satp change or a privilege
  // change, after which the engine must translate again.
  logic [`DMI_PRIV_W-1:0] priv_last_reg;
  bit good_page[logic [PPN_W-1:0]];
  wire context_change = fn_sfence_valid || fn_satp_change || (csr_priv != priv_last_reg);

  always_ff @(posedge clk) begin
    priv_last_reg <= csr_priv;
    if (rst || context_change) begin
      good_page.delete();
    end else if (pf_tlb_valid && pf_tlb_hit && pf_tlb_fault == `DMI_FAULT_NONE) begin
      good_page[pf_tlb_ppn] = 1'b1;
    end
  end

  function automatic bit page_good(logic [PPN_W-1:0] ppn);
    return good_page.exists(ppn);
  endfunction

  // PROTECTION CONFIGURATION OF THE CYCLE BEFORE
  // A request is checked against the configuration one cycle old, and a
  // change of it stops requests and hints for the next cycle.
  wire [PROT_W-1:0] prot = {csr_pmpcfg, csr_pmpaddr, csr_pma_base, csr_pma_limit, csr_pma_attr};
  logic [PROT_W-1:0] prot_last_reg;
  logic prot_known_reg = 1'b0;

  always_ff @(posedge clk) begin
    prot_last_reg <= prot;
    prot_known_reg <= !rst;
  end

  wire prot_change = prot_known_reg && (prot != prot_last_reg);

  logic reset_edge_reg = 1'b0;
  always_ff @(posedge clk) reset_edge_reg <= rst;

  // PROTECTION OF THE REQUESTED LINE, CHECKED AGAIN HERE
  logic pmp_allow;
  logic pma_exec;
  logic pma_cache;

  dmi_pmp_check #(
      .PMP_ENTRIES(PMP_ENTRIES)
  ) u_pmp (
      .paddr      ({pf_line, 6'd0}),
      .priv       (priv_last_reg),
      .csr_pmpcfg (prot_last_reg[PROT_W-1-:PMP_ENTRIES*`DMI_PMP_CFG_W]),
      .csr_pmpaddr(prot_last_reg[PROT_W-1-PMP_ENTRIES*`DMI_PMP_CFG_W-:PMP_ENTRIES*`DMI_PMP_ADDR_W]),
      .allow      (pmp_allow)
  );

  dmi_pma_check #(
      .PMA_REGIONS(PMA_REGIONS)
  ) u_pma (
      .paddr        ({pf_line, 6'd0}),
      .csr_pma_base (prot_last_reg[PMA_REGIONS*(`DMI_PMA_PAGE_W+`DMI_PMA_ATTR_W)+:PMA_REGIONS*`DMI_PMA_PAGE_W]),
      .csr_pma_limit(prot_last_reg[PMA_REGIONS*`DMI_PMA_ATTR_W+:PMA_REGIONS*`DMI_PMA_PAGE_W]),
      .csr_pma_attr (prot_last_reg[PMA_REGIONS*`DMI_PMA_ATTR_W-1:0]),
      .executable   (pma_exec),
      .cacheable    (pma_cache)
  );

  // PAGE RULES
  a_request_translated :
  assert property (@(posedge clk) disable iff (rst) pf_valid |-> page_good(
      pf_line[LINE_W-1-:PPN_W]
  ));
  a_request_allowed :
  assert property (@(posedge clk) disable iff (rst)
                   pf_valid && prot_known_reg |-> pmp_allow && pma_exec && pma_cache);
  a_protection_change_quiet :
  assert property (@(posedge clk) disable iff (rst) prot_change |=> !pf_valid && !m_hint_valid);
  a_prot_copy :
  assert property (@(posedge clk) disable iff (rst)
                   prot_known_reg |-> prot_reg == prot_last_reg && priv_reg == priv_last_reg);
  a_request_set :
  assert property (@(posedge clk) disable iff (rst) pf_valid |-> !$isunknown({pf_line, pf_set}));

  // PIPELINE INVARIANTS
  // The same invariants close the induction of the page-rule proof. A line
  // in Q0 or Q1 that may become a request has passed the checks already.
  a_q0_translated :
  assert property (@(posedge clk) disable iff (rst)
                   q0_valid_reg && !q0_hint_reg && q0_tlb_ok_reg |-> page_good(
      q0_ppn_reg
  ));
  a_q1_translated :
  assert property (@(posedge clk) disable iff (rst) q1_valid_reg && !q1_hint_reg |-> page_good(
      q1_line_reg[LINE_W-1-:PPN_W]
  ));
  a_q1_allowed :
  assert property (@(posedge clk) disable iff (rst)
                   q1_valid_reg && !q1_hint_reg && q1_prot_ok_reg && !prot_change_reg &&
                   prot_known_reg |-> pmp_allow && pma_exec && pma_cache);

  // SECOND LINE OF A BLOCK
  // W takes a block's second line a cycle or more after its first, when the
  // FTQ may have moved the prefetch pointer on. The candidate must still be
  // the line after the first one, named by the same entry.
  localparam int VLINE_W = `DMI_VA_W - `DMI_LINE_OFF_W;
  logic [FTQ_IDX_W:0] first_ptr_reg;
  logic [VLINE_W-1:0] first_line_reg;

  always_ff @(posedge clk) begin
    if (w_step && !second_reg) begin
      first_ptr_reg  <= pf_rd_ptr;
      first_line_reg <= ftq_pf_start[`DMI_VA_W-1:`DMI_LINE_OFF_W];
    end
  end

  a_second_line :
  assert property (@(posedge clk) disable iff (rst)
                   w_emit && second_reg |=> t_line_reg == first_line_reg + 1'b1 &&
                   t_ptr_reg == first_ptr_reg);

  // A block that fetch pushed the pointer past meanwhile is not advanced again
  a_second_passed :
  assert property (@(posedge clk) disable iff (rst)
                   w_step && second_reg && !w_hint && walk_ptr != first_ptr_reg |=> !pf_advance);

  // ENABLE AND FENCES
  a_disabled_idle :
  assert property (@(posedge clk) disable iff (rst)
                   !ctrl_pf_enable |-> !pf_valid && !pf_tlb_valid && !pf_probe_en);
  // A request of the fence's cycle may be accepted and is made stale one
  // cycle later, which needs the engine to present nothing in between
  a_no_request_after_fence :
  assert property (@(posedge clk) disable iff (rst) fn_fencei |=> !pf_valid);
  a_reset_quiet :
  assert property (@(posedge clk) rst && reset_edge_reg |-> !pf_valid && !m_hint_valid);

  // PAYLOAD RESET
  // The lines must leave reset at zero although no valid bit is set, because
  // a gate-level netlist can join their compares with the load enables.
  a_payload_reset :
  assert property (@(posedge clk) reset_edge_reg && !rst |->
                   pf_line == '0 && t_line_reg == '0 && q0_ppn_reg == '0);

  // FTQ FLUSH
  // The flush comes a cycle after the redirect or override, so Q1 may hold a
  // block of the old path and its request is held back
  a_flush_holds_request :
  assert property (@(posedge clk) disable iff (rst) ftq_pf_flush |-> !pf_valid)
  else $error("prefetch request in a cycle of the FTQ's flush");

  // LEAD
  a_lead_limit :
  assert property (@(posedge clk) disable iff (rst) pf_lead <= 6'd32);
  // The lead register clears in reset and takes the initial lead one cycle
  // later, so the step rule starts from the second cycle after reset.
  // The lead is registered, so it follows the fields of the cycle before: a
  // reload takes the initial lead and a step is limited by the minimum and
  // maximum of that cycle. Two LEAD writes in a row change the fields in two
  // cycles, and the lead holds the first write's initial lead for a cycle.
  logic [`DMI_LEAD_W-1:0] init_last_reg;
  logic [`DMI_LEAD_W-1:0] min_last_reg;
  logic [`DMI_LEAD_W-1:0] max_last_reg;
  logic reset_late_reg = 1'b0;
  always_ff @(posedge clk) begin
    init_last_reg <= ctrl_lead_init;
    min_last_reg <= ctrl_lead_min;
    max_last_reg <= ctrl_lead_max;
    reset_late_reg <= reset_edge_reg;
  end
  a_lead_start :
  assert property (@(posedge clk) disable iff (rst)
                   reset_late_reg && !reset_edge_reg |-> pf_lead == init_last_reg);
  a_lead_move :
  assert property (@(posedge clk) disable iff (rst)
                   !reset_edge_reg && ctrl_pf_enable && $past(ctrl_pf_enable) &&
                   pf_lead != $past(pf_lead) |->
                   pf_lead == $past(pf_lead) + 6'd2 || pf_lead == $past(pf_lead) - 6'd2 ||
                   pf_lead == min_last_reg || pf_lead == max_last_reg ||
                   pf_lead == init_last_reg);

  // HINT PORT
  // fence.i, sfence.vma and a satp or privilege change empty the hint queue,
  // so no hint translated before one is presented after it.
  a_hint_cleared :
  assert property (@(posedge clk) disable iff (rst) fn_fencei || context_change |=> !m_hint_valid);
  a_hint_variant :
  assert property (@(posedge clk) (VARIANT == 0) |-> !m_hint_valid);
  a_hint_hold :
  assert property (@(posedge clk) disable iff (rst)
                   m_hint_valid && !m_hint_ready && !fn_fencei && !context_change &&
                   !prot_change |=> m_hint_valid && $stable(
      m_hint_addr
  ));
  // With CTRL bit 0 or 1 clear a hint already presented waits for ready, and
  // no other hint is presented.
  a_hint_off :
  assert property (@(posedge clk) disable iff (rst)
                   !(ctrl_pf_enable && ctrl_hint_enable) && !m_hint_valid |=> !m_hint_valid);
  a_hint_aligned :
  assert property (@(posedge clk) disable iff (rst) m_hint_valid |-> m_hint_addr[5:0] == 6'd0);

endmodule

bind dmi_prefetch dmi_prefetch_checker #(
    .VARIANT(VARIANT),
    .FTQ_IDX_W(FTQ_IDX_W),
    .PMP_ENTRIES(PMP_ENTRIES),
    .PMA_REGIONS(PMA_REGIONS)
) u_checker (.*);

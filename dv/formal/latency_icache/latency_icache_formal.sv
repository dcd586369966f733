// Proof harness for the L1I step of the redirect chain at two MSHRs.
`include "dmi_defs.vh"

module latency_icache_formal (
    input logic clk,
    input logic rst,

    // FREE INPUTS
    input logic                                       ftq_f0_valid,
    input logic [                                3:0] ftq_f0_ptr,
    input logic [                      `DMI_VA_W-1:0] ftq_f0_start,
    input logic                                       ftq_f0_redirect,
    input logic [                  `DMI_HW_IDX_W-1:0] ftq_f0_offset,
    input logic                                       ftq_target_exit_valid,
    input logic [                  `DMI_HW_IDX_W-1:0] ftq_target_offset,
    input logic                                       ftq_flush_all,
    input logic                                       ftq_partial_flush,
    input logic [                                3:0] ftq_partial_flush_ptr,
    input logic [                                1:0] tlb_hit,
    input logic [                   2*`DMI_PPN_W-1:0] tlb_ppn,
    input logic [                 2*`DMI_FAULT_W-1:0] tlb_fault,
    input logic                                       tlb_walk_done,
    input logic [                    `DMI_PRIV_W-1:0] csr_priv,
    input logic [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input logic [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input logic [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    input logic                                       dl_pkt_ready,
    input logic                                       fn_fencei,
    input logic                                       m_axi_arready,
    input logic                                       m_axi_rvalid,
    input logic [                  `DMI_AXI_ID_W-1:0] m_axi_rid,
    input logic [                `DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [                                1:0] m_axi_rresp,
    input logic                                       m_axi_rlast,
    input logic                                       pf_probe_en,
    input logic [                     `DMI_SET_W-1:0] pf_probe_set,
    input logic                                       pf_valid,
    input logic [       `DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line,
    input logic [                     `DMI_SET_W-1:0] pf_set,
    input logic                                       pf_crit
);

  // OUTPUTS
  logic                         ic_f0_ready;
  logic [                  1:0] ic_tlb_valid;
  logic [      2*`DMI_VA_W-1:0] ic_tlb_vaddr;
  logic                         ic_tlb_cancel;
  logic                         ic_pkt_valid;
  logic [                  3:0] ic_pkt_ptr;
  logic [        `DMI_VA_W-1:0] ic_pkt_start;
  logic [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data;
  logic [     `DMI_FAULT_W-1:0] ic_pkt_fault_lo;
  logic [     `DMI_FAULT_W-1:0] ic_pkt_fault_hi;
  logic                         ic_pkt_whole;
  logic                         m_axi_arvalid;
  logic [    `DMI_AXI_ID_W-1:0] m_axi_arid;
  logic [  `DMI_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [                  7:0] m_axi_arlen;
  logic [                  2:0] m_axi_arsize;
  logic [                  1:0] m_axi_arburst;
  logic [                  3:0] m_axi_arcache;
  logic [                  2:0] m_axi_arprot;
  logic                         m_axi_rready;
  logic                         ic_demand_miss;
  logic                         ic_miss_parked;

  // PREFETCH ENGINE SIDE
  // Probe reads and prefetch requests are free inputs, so the bound holds
  // under any prefetch traffic.
  logic [ `DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags;
  logic [ `DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags;
  logic [            `DMI_WAYS-1:0] ic_probe_valid;
  logic                             ic_probe_done;
  logic                             pf_accept;
  logic                             pf_match;
  logic                             ic_pf_issued;
  logic                             ic_pf_used;
  logic                             ic_pf_late;
  logic                             ic_pf_unused;
  logic                             ic_pf_done;

  // BACKEND PORT
  // A redirect with ftq_flush_all is the backend's, and its target is the F0 start. The L1I
  // sees the port's valid only for a redirect that transfers.
  wire                  backend_redirect = ftq_f0_valid && ftq_f0_redirect && ftq_flush_all;
  wire                  s_redirect_valid = backend_redirect;
  wire [`DMI_VA_W-1:0]  s_redirect_target = ftq_f0_start;
  wire                  ftq_redirect_ready = 1'b1;
  wire                  ftq_f0_pdr = ftq_f0_valid && ftq_f0_redirect && !ftq_flush_all;
  wire [`DMI_VA_W-1:0]  ftq_f0_read_start = ftq_f0_start;
  logic                     ic_whole_valid;
  logic [              3:0] ic_whole_ptr;

  // The harness drives no override, so no block takes a later exit
  wire                  ftq_ovr_valid = 1'b0;
  wire [           3:0] ftq_ovr_ptr = 4'd0;
  wire [           3:0] ftq_ovr_offset = 4'd0;

  dmi_icache #(
      .VARIANT    (0),
      .FTQ_ENTRIES(8),
      .FTQ_IDX_W  (3),
      .MSHR_COUNT (2),
      .PF_MSHR_CAP(1)
  ) u_icache (
      .*
  );

  // FTQ EXIT OFFSETS
  // The FTQ presents a redirect target with the full window, because P1
  // predicts its exit only in the next cycle. F1 looks the second page up
  // by this offset.
  always_comb begin
    if (!rst && ftq_f0_valid && ftq_f0_redirect) assume (ftq_f0_offset == {`DMI_HW_IDX_W{1'b1}});
  end

  // Start in reset, after which reset may come in any cycle
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  always_comb if (init_reg) assume (rst);

endmodule

// Delmar instruction fetch unit top level.
`include "dmi_defs.vh"

module dmi_ifu #(
    parameter VARIANT = 0,  // 0 is variant F, 1 is variant B
    parameter FTQ_ENTRIES = 64,
    parameter FTQ_IDX_W = 6,
    parameter MSHR_COUNT = 16,
    parameter PF_MSHR_CAP = 12,
    parameter ITLB_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // BACKEND REDIRECT
    input  wire                     s_redirect_valid,
    output wire                     s_redirect_ready,
    input  wire [FTQ_IDX_W-1:0]     s_redirect_idx,
    input  wire [`DMI_HW_IDX_W-1:0] s_redirect_offset,
    input  wire [`DMI_KIND_W-1:0]   s_redirect_kind,
    input  wire [`DMI_VA_W-1:0]     s_redirect_target,

    // COMMIT
    input  wire                 s_commit_valid,
    output wire                 s_commit_ready,
    input  wire [FTQ_IDX_W-1:0] s_commit_idx,

    // FENCE
    input  wire                    s_fence_valid,
    output wire                    s_fence_ready,
    input  wire [`DMI_FENCE_W-1:0] s_fence_kind,
    input  wire [`DMI_VA_W-1:0]    s_fence_vaddr,
    input  wire [`DMI_ASID_W-1:0]  s_fence_asid,
    input  wire                    s_fence_vaddr_valid,
    input  wire                    s_fence_asid_valid,

    // CSR STATE
    input wire [`DMI_PRIV_W-1:0]                     csr_priv,
    input wire [`DMI_SATP_W-1:0]                     csr_satp,
    input wire [`DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0]  csr_pmpcfg,
    input wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    input wire [`DMI_VA_W-1:0]                       csr_boot_addr,

    // DECODE PORT
    output wire                                m_dec_valid,
    input  wire                                m_dec_ready,
    output wire [`DMI_LANES-1:0]               m_dec_lane_valid,
    output wire [`DMI_LANES*`DMI_INST_W-1:0]   m_dec_inst,
    output wire [`DMI_LANES-1:0]               m_dec_rvc,
    output wire [`DMI_LANES*16-1:0]            m_dec_raw,
    output wire [`DMI_LANES*`DMI_VA_W-1:0]     m_dec_pc,
    output wire [`DMI_LANES*FTQ_IDX_W-1:0]     m_dec_ftq_idx,
    output wire [`DMI_LANES*`DMI_HW_IDX_W-1:0] m_dec_offset,
    output wire [`DMI_LANES*`DMI_CFI_W-1:0]    m_dec_cfi,
    output wire [`DMI_LANES-1:0]               m_dec_pred_taken,
    output wire [`DMI_LANES*`DMI_VA_W-1:0]     m_dec_pred_target,
    output wire [`DMI_LANES*`DMI_FAULT_W-1:0]  m_dec_fault,
    output wire [`DMI_LANES-1:0]               m_dec_fault_upper,

    // AXI4 READ
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [`DMI_AXI_ID_W-1:0]   m_axi_arid,
    output wire [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0]                 m_axi_arlen,
    output wire [2:0]                 m_axi_arsize,
    output wire [1:0]                 m_axi_arburst,
    output wire [3:0]                 m_axi_arcache,
    output wire [2:0]                 m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [`DMI_AXI_ID_W-1:0]   m_axi_rid,
    input  wire [`DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [1:0]                 m_axi_rresp,
    input  wire                       m_axi_rlast,

    // L2 TLB
    output wire                    m_tlb_req_valid,
    input  wire                    m_tlb_req_ready,
    output wire [`DMI_VPN_W-1:0]   m_tlb_req_vpn,
    output wire [`DMI_ASID_W-1:0]  m_tlb_req_asid,
    output wire [`DMI_SATP_W-1:0]  m_tlb_req_satp,
    input  wire                    m_tlb_resp_valid,
    input  wire [`DMI_VPN_W-1:0]   m_tlb_resp_vpn,
    input  wire [`DMI_ASID_W-1:0]  m_tlb_resp_asid,
    input  wire [63:0]             m_tlb_resp_pte,
    input  wire [`DMI_LEVEL_W-1:0] m_tlb_resp_level,
    input  wire [`DMI_FAULT_W-1:0] m_tlb_resp_fault,

    // L2 PREFETCH HINT
    output wire                       m_hint_valid,
    input  wire                       m_hint_ready,
    output wire [`DMI_AXI_ADDR_W-1:0] m_hint_addr,

    // REGISTERS
    input  wire                       s_reg_req_valid,
    output wire                       s_reg_req_ready,
    input  wire                       s_reg_req_write,
    input  wire [`DMI_REG_ADDR_W-1:0] s_reg_req_addr,
    input  wire [`DMI_REG_DATA_W-1:0] s_reg_req_wdata,
    output wire                       s_reg_resp_valid,
    output wire [`DMI_REG_DATA_W-1:0] s_reg_resp_rdata,
    output wire                       s_reg_resp_error
);

  // PORT GATES
  // Reset holds the block's readies and valids low here and nowhere inside,
  // so rst reaches no internal handshake. These are port-to-port paths.
  wire                       redirect_ready;
  wire                       commit_ready;
  wire                       fence_ready;
  wire                       reg_req_ready;
  wire                       reg_resp_valid;
  wire                       dec_valid;
  wire                       hint_valid;

  assign s_redirect_ready = redirect_ready && !rst;
  assign s_commit_ready   = commit_ready && !rst;
  assign s_fence_ready    = fence_ready && !rst;
  assign s_reg_req_ready  = reg_req_ready && !rst;
  assign s_reg_resp_valid = reg_resp_valid && !rst;
  assign m_dec_valid      = dec_valid && !rst;
  assign m_hint_valid     = hint_valid && !rst;

  // PREDICTION TO FTQ
  wire                       ftq_alloc_ready;
  wire [FTQ_IDX_W:0]         ftq_alloc_ptr;
  wire                       bp_p1_valid;
  wire [`DMI_VA_W-1:0]       bp_p1_start;
  wire                       bp_p1_taken;
  wire [`DMI_HW_IDX_W-1:0]   bp_p1_offset;
  wire [`DMI_CFI_W-1:0]      bp_p1_cfi;
  wire [`DMI_VA_W-1:0]       bp_p1_target;
  wire                       bp_p1_sweep;
  wire                       bp_p2_valid;
  wire [FTQ_IDX_W:0]         bp_p2_ptr;
  wire                       bp_p2_taken;
  wire [`DMI_HW_IDX_W-1:0]   bp_p2_offset;
  wire [`DMI_CFI_W-1:0]      bp_p2_cfi;
  wire [`DMI_VA_W-1:0]       bp_p2_target;
  wire                       bp_p3_valid;
  wire [FTQ_IDX_W:0]         bp_p3_ptr;
  wire                       bp_p3_taken;
  wire [`DMI_HW_IDX_W-1:0]   bp_p3_offset;
  wire [`DMI_CFI_W-1:0]      bp_p3_cfi;
  wire [`DMI_VA_W-1:0]       bp_p3_target;

  // RECOVERY AND TRAINING
  wire                       ftq_rec_valid;
  wire [`DMI_SRC_W-1:0]      ftq_rec_src;
  wire [FTQ_IDX_W:0]         ftq_rec_ptr;
  wire [`DMI_HW_IDX_W-1:0]   ftq_rec_offset;
  wire [`DMI_KIND_W-1:0]     ftq_rec_kind;
  wire [`DMI_VA_W-1:0]       ftq_rec_target;
  wire [`DMI_VA_W-1:0]       ftq_rec_start;
  wire                       ftq_cm_valid;
  wire                       bp_cm_ready;
  wire [FTQ_IDX_W:0]         ftq_cm_ptr;
  wire [`DMI_VA_W-1:0]       ftq_cm_start;
  wire                       ftq_cm_taken;
  wire [`DMI_HW_IDX_W-1:0]   ftq_cm_offset;
  wire [`DMI_CFI_W-1:0]      ftq_cm_cfi;
  wire [`DMI_VA_W-1:0]       ftq_cm_target;
  wire                       ftq_cm_redirected;
  wire [`DMI_KIND_W-1:0]     ftq_cm_kind;
  wire                       ftq_cm_sweep;
  wire [1:0]                 ftq_cm_br_valid;
  wire [2*`DMI_HW_IDX_W-1:0] ftq_cm_br_offset;
  wire [2*`DMI_CFI_W-1:0]    ftq_cm_br_cfi;
  wire [2*`DMI_VA_W-1:0]     ftq_cm_br_target;
  wire                       ftq_cm_br_more;
  wire                       bp_ras_drop;

  // FETCH
  wire                       ftq_f0_valid;
  wire                       ic_f0_ready;
  wire [FTQ_IDX_W:0]         ftq_f0_ptr;
  wire [`DMI_VA_W-1:0]       ftq_f0_start;
  wire                       ftq_f0_redirect;
  wire                       ftq_f0_pdr;
  wire [`DMI_VA_W-1:0]       ftq_f0_read_start;
  wire [`DMI_HW_IDX_W-1:0]   ftq_f0_offset;
  wire                       ftq_target_exit_valid;
  wire [`DMI_HW_IDX_W-1:0]   ftq_target_offset;
  wire                       ic_whole_valid;
  wire [FTQ_IDX_W:0]         ic_whole_ptr;
  wire                       ftq_flush_all;
  wire                       ftq_partial_flush;
  wire [FTQ_IDX_W:0]         ftq_partial_flush_ptr;
  wire                       ftq_ovr_valid;
  wire [FTQ_IDX_W:0]         ftq_ovr_ptr;
  wire [`DMI_HW_IDX_W-1:0]   ftq_ovr_offset;
  wire                       ic_tlb_cancel;
  wire [1:0]                 ic_tlb_valid;
  wire [2*`DMI_VA_W-1:0]     ic_tlb_vaddr;
  wire [1:0]                 tlb_hit;
  wire [2*`DMI_PPN_W-1:0]    tlb_ppn;
  wire [2*`DMI_FAULT_W-1:0]  tlb_fault;
  wire                       tlb_walk_done;
  wire                       ic_demand_miss;
  wire                       ic_miss_parked;

  // PREFETCH
  wire                       pf_tlb_valid;
  wire [`DMI_VA_W-1:0]       pf_tlb_vaddr;
  wire                       pf_tlb_hit;
  wire [`DMI_PPN_W-1:0]      pf_tlb_ppn;
  wire [`DMI_FAULT_W-1:0]    pf_tlb_fault;
  wire                       pf_issued;
  wire                       pf_used;
  wire                       pf_late;
  wire                       pf_unused;
  wire [`DMI_LEAD_W-1:0]     pf_lead;
  wire                       ctrl_pf_enable;
  wire                       ctrl_hint_enable;
  wire [`DMI_LEAD_W-1:0]     ctrl_lead_init;
  wire [`DMI_LEAD_W-1:0]     ctrl_lead_min;
  wire [`DMI_LEAD_W-1:0]     ctrl_lead_max;
  wire [FTQ_IDX_W:0]         ftq_pf_ptr;
  wire [FTQ_IDX_W:0]         ftq_fetch_ptr;
  wire [FTQ_IDX_W:0]         ftq_predict_ptr;
  wire                       ftq_pf_flush;
  wire [FTQ_IDX_W:0]         pf_rd_ptr;
  wire [`DMI_VA_W-1:0]       ftq_pf_start;
  wire                       ftq_pf_taken;
  wire [`DMI_HW_IDX_W-1:0]   ftq_pf_offset;
  wire                       pf_advance;
  wire                       pf_stop_valid;
  wire [FTQ_IDX_W:0]         pf_stop_ptr;
  wire                       pf_probe_en;
  wire [`DMI_SET_W-1:0]      pf_probe_set;
  wire [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_even_tags;
  wire [`DMI_WAYS*`DMI_TAG_W-1:0] ic_probe_odd_tags;
  wire [`DMI_WAYS-1:0]       ic_probe_valid;
  wire                       ic_probe_done;
  wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_buffer_line;
  wire                       pf_valid;
  wire [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] pf_line;
  wire [`DMI_SET_W-1:0]      pf_set;
  wire                       pf_crit;
  wire                       pf_accept;
  wire                       pf_match;
  wire                       ic_pf_done;

  // DELIVERY
  wire                         ic_pkt_valid;
  wire                         dl_pkt_ready;
  wire [FTQ_IDX_W:0]           ic_pkt_ptr;
  wire [`DMI_VA_W-1:0]         ic_pkt_start;
  wire [`DMI_BLOCK_DATA_W-1:0] ic_pkt_data;
  wire [`DMI_FAULT_W-1:0]      ic_pkt_fault_lo;
  wire [`DMI_FAULT_W-1:0]      ic_pkt_fault_hi;
  wire                         ic_pkt_whole;
  wire [FTQ_IDX_W:0]           dl_d1_ptr;
  wire                         dl_d2_load;
  wire [`DMI_VA_W-1:0]         ftq_d1_start;
  wire                         ftq_d1_taken;
  wire [`DMI_HW_IDX_W-1:0]     ftq_d1_offset;
  wire [`DMI_VA_W-1:0]         ftq_d1_target;
  wire [`DMI_VA_W-1:0]         ftq_d2_target;
  wire                         dl_pd_valid;
  wire [FTQ_IDX_W:0]           dl_pd_ptr;
  wire [1:0]                   dl_pd_br_valid;
  wire [2*`DMI_HW_IDX_W-1:0]   dl_pd_br_offset;
  wire [2*`DMI_CFI_W-1:0]      dl_pd_br_cfi;
  wire [2*`DMI_VA_W-1:0]       dl_pd_br_target;
  wire                         dl_pd_br_more;
  wire                         dl_pdr_valid;
  wire                         ftq_pdr_ready;
  wire [FTQ_IDX_W:0]           dl_pdr_ptr;
  wire                         dl_pdr_taken;
  wire [`DMI_HW_IDX_W-1:0]     dl_pdr_offset;
  wire [`DMI_CFI_W-1:0]        dl_pdr_cfi;
  wire [`DMI_VA_W-1:0]         dl_pdr_target;
  wire                         dl_ibuf_empty;

  // FENCE AND CONTROL
  wire                   fn_fencei;
  wire                   fn_sfence_valid;
  wire [`DMI_VA_W-1:0]   fn_sfence_vaddr;
  wire [`DMI_ASID_W-1:0] fn_sfence_asid;
  wire                   fn_sfence_vaddr_valid;
  wire                   fn_sfence_asid_valid;
  wire                   fn_satp_change;
  wire                   fn_flush;

  // PREFETCH ENGINE
  // The prefetch buffer of variant B answers the engine's Q1 line here.
  wire pf_buffer_hit = 1'b0;
  wire unused_pf_buffer_line = |pf_buffer_line;

  dmi_prefetch #(
      .VARIANT    (VARIANT),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .PMP_ENTRIES(`DMI_PMP_ENTRIES),
      .PMA_REGIONS(`DMI_PMA_REGIONS)
  ) u_prefetch (
      .clk               (clk),
      .rst               (rst),
      .ctrl_pf_enable    (ctrl_pf_enable),
      .ctrl_hint_enable  (ctrl_hint_enable),
      .ctrl_lead_init    (ctrl_lead_init),
      .ctrl_lead_min     (ctrl_lead_min),
      .ctrl_lead_max     (ctrl_lead_max),
      .pf_lead           (pf_lead),
      .ftq_pf_ptr        (ftq_pf_ptr),
      .ftq_fetch_ptr     (ftq_fetch_ptr),
      .ftq_predict_ptr   (ftq_predict_ptr),
      .ftq_pf_flush      (ftq_pf_flush),
      .pf_rd_ptr         (pf_rd_ptr),
      .ftq_pf_start      (ftq_pf_start),
      .ftq_pf_taken      (ftq_pf_taken),
      .ftq_pf_offset     (ftq_pf_offset),
      .pf_advance        (pf_advance),
      .pf_stop_valid     (pf_stop_valid),
      .pf_stop_ptr       (pf_stop_ptr),
      .fn_fencei         (fn_fencei),
      .fn_sfence_valid   (fn_sfence_valid),
      .fn_satp_change    (fn_satp_change),
      .csr_priv          (csr_priv),
      .pf_tlb_valid      (pf_tlb_valid),
      .pf_tlb_vaddr      (pf_tlb_vaddr),
      .pf_tlb_hit        (pf_tlb_hit),
      .pf_tlb_ppn        (pf_tlb_ppn),
      .pf_tlb_fault      (pf_tlb_fault),
      .csr_pmpcfg        (csr_pmpcfg),
      .csr_pmpaddr       (csr_pmpaddr),
      .csr_pma_base      (csr_pma_base),
      .csr_pma_limit     (csr_pma_limit),
      .csr_pma_attr      (csr_pma_attr),
      .pf_probe_en       (pf_probe_en),
      .pf_probe_set      (pf_probe_set),
      .ic_probe_even_tags(ic_probe_even_tags),
      .ic_probe_odd_tags (ic_probe_odd_tags),
      .ic_probe_valid    (ic_probe_valid),
      .ic_probe_done     (ic_probe_done),
      .pf_buffer_line    (pf_buffer_line),
      .pf_buffer_hit     (pf_buffer_hit),
      .pf_valid          (pf_valid),
      .pf_line           (pf_line),
      .pf_set            (pf_set),
      .pf_crit           (pf_crit),
      .pf_accept         (pf_accept),
      .pf_match          (pf_match),
      .ic_pf_done        (ic_pf_done),
      .ic_pf_late        (pf_late),
      .ic_pf_unused      (pf_unused),
      .m_hint_valid      (hint_valid),
      .m_hint_ready      (m_hint_ready),
      .m_hint_addr       (m_hint_addr)
  );

  // PREDICTION
  dmi_bpu #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_bpu (
      .clk              (clk),
      .rst              (rst),
      .csr_boot_addr    (csr_boot_addr),
      .ftq_alloc_ready  (ftq_alloc_ready),
      .ftq_alloc_ptr    (ftq_alloc_ptr),
      .bp_p1_valid      (bp_p1_valid),
      .bp_p1_start      (bp_p1_start),
      .bp_p1_taken      (bp_p1_taken),
      .bp_p1_offset     (bp_p1_offset),
      .bp_p1_cfi        (bp_p1_cfi),
      .bp_p1_target     (bp_p1_target),
      .bp_p1_sweep      (bp_p1_sweep),
      .bp_p2_valid      (bp_p2_valid),
      .bp_p2_ptr        (bp_p2_ptr),
      .bp_p2_taken      (bp_p2_taken),
      .bp_p2_offset     (bp_p2_offset),
      .bp_p2_cfi        (bp_p2_cfi),
      .bp_p2_target     (bp_p2_target),
      .bp_p3_valid      (bp_p3_valid),
      .bp_p3_ptr        (bp_p3_ptr),
      .bp_p3_taken      (bp_p3_taken),
      .bp_p3_offset     (bp_p3_offset),
      .bp_p3_cfi        (bp_p3_cfi),
      .bp_p3_target     (bp_p3_target),
      .ftq_rec_valid    (ftq_rec_valid),
      .ftq_rec_src      (ftq_rec_src),
      .ftq_rec_ptr      (ftq_rec_ptr),
      .ftq_rec_offset   (ftq_rec_offset),
      .ftq_rec_kind     (ftq_rec_kind),
      .ftq_rec_target   (ftq_rec_target),
      .ftq_rec_start    (ftq_rec_start),
      .ftq_cm_valid     (ftq_cm_valid),
      .bp_cm_ready      (bp_cm_ready),
      .ftq_cm_ptr       (ftq_cm_ptr),
      .ftq_cm_start     (ftq_cm_start),
      .ftq_cm_taken     (ftq_cm_taken),
      .ftq_cm_offset    (ftq_cm_offset),
      .ftq_cm_cfi       (ftq_cm_cfi),
      .ftq_cm_target    (ftq_cm_target),
      .ftq_cm_redirected(ftq_cm_redirected),
      .ftq_cm_kind      (ftq_cm_kind),
      .ftq_cm_sweep     (ftq_cm_sweep),
      .ftq_cm_br_valid  (ftq_cm_br_valid),
      .ftq_cm_br_offset (ftq_cm_br_offset),
      .ftq_cm_br_cfi    (ftq_cm_br_cfi),
      .ftq_cm_br_target (ftq_cm_br_target),
      .ftq_cm_br_more   (ftq_cm_br_more),
      .bp_ras_drop      (bp_ras_drop)
  );

  // FETCH TARGET QUEUE
  dmi_ftq #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_ftq (
      .clk              (clk),
      .rst              (rst),
      .s_redirect_valid (s_redirect_valid),
      .s_redirect_ready (redirect_ready),
      .s_redirect_idx   (s_redirect_idx),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_kind  (s_redirect_kind),
      .s_redirect_target(s_redirect_target),
      .s_commit_valid   (s_commit_valid),
      .s_commit_ready   (commit_ready),
      .s_commit_idx     (s_commit_idx),
      .ftq_alloc_ready  (ftq_alloc_ready),
      .ftq_alloc_ptr    (ftq_alloc_ptr),
      .bp_p1_valid      (bp_p1_valid),
      .bp_p1_start      (bp_p1_start),
      .bp_p1_taken      (bp_p1_taken),
      .bp_p1_offset     (bp_p1_offset),
      .bp_p1_cfi        (bp_p1_cfi),
      .bp_p1_target     (bp_p1_target),
      .bp_p1_sweep      (bp_p1_sweep),
      .bp_p2_valid      (bp_p2_valid),
      .bp_p2_ptr        (bp_p2_ptr),
      .bp_p2_taken      (bp_p2_taken),
      .bp_p2_offset     (bp_p2_offset),
      .bp_p2_cfi        (bp_p2_cfi),
      .bp_p2_target     (bp_p2_target),
      .bp_p3_valid      (bp_p3_valid),
      .bp_p3_ptr        (bp_p3_ptr),
      .bp_p3_taken      (bp_p3_taken),
      .bp_p3_offset     (bp_p3_offset),
      .bp_p3_cfi        (bp_p3_cfi),
      .bp_p3_target     (bp_p3_target),
      .ftq_rec_valid    (ftq_rec_valid),
      .ftq_rec_src      (ftq_rec_src),
      .ftq_rec_ptr      (ftq_rec_ptr),
      .ftq_rec_offset   (ftq_rec_offset),
      .ftq_rec_kind     (ftq_rec_kind),
      .ftq_rec_target   (ftq_rec_target),
      .ftq_rec_start    (ftq_rec_start),
      .ftq_cm_valid     (ftq_cm_valid),
      .bp_cm_ready      (bp_cm_ready),
      .ftq_cm_ptr       (ftq_cm_ptr),
      .ftq_cm_start     (ftq_cm_start),
      .ftq_cm_taken     (ftq_cm_taken),
      .ftq_cm_offset    (ftq_cm_offset),
      .ftq_cm_cfi       (ftq_cm_cfi),
      .ftq_cm_target    (ftq_cm_target),
      .ftq_cm_redirected(ftq_cm_redirected),
      .ftq_cm_kind      (ftq_cm_kind),
      .ftq_cm_sweep     (ftq_cm_sweep),
      .ftq_cm_br_valid  (ftq_cm_br_valid),
      .ftq_cm_br_offset (ftq_cm_br_offset),
      .ftq_cm_br_cfi    (ftq_cm_br_cfi),
      .ftq_cm_br_target (ftq_cm_br_target),
      .ftq_cm_br_more   (ftq_cm_br_more),
      .ftq_f0_valid     (ftq_f0_valid),
      .ic_f0_ready      (ic_f0_ready),
      .ftq_f0_ptr       (ftq_f0_ptr),
      .ftq_f0_start     (ftq_f0_start),
      .ftq_f0_redirect  (ftq_f0_redirect),
      .ftq_f0_pdr       (ftq_f0_pdr),
      .ftq_f0_read_start(ftq_f0_read_start),
      .ftq_f0_offset    (ftq_f0_offset),
      .ftq_target_exit_valid(ftq_target_exit_valid),
      .ftq_target_offset(ftq_target_offset),
      .ic_whole_valid   (ic_whole_valid),
      .ic_whole_ptr     (ic_whole_ptr),
      .ftq_flush_all    (ftq_flush_all),
      .ftq_partial_flush(ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .ftq_ovr_valid    (ftq_ovr_valid),
      .ftq_ovr_ptr      (ftq_ovr_ptr),
      .ftq_ovr_offset   (ftq_ovr_offset),
      .dl_d1_ptr        (dl_d1_ptr),
      .dl_d2_load       (dl_d2_load),
      .ftq_d1_start     (ftq_d1_start),
      .ftq_d1_taken     (ftq_d1_taken),
      .ftq_d1_offset    (ftq_d1_offset),
      .ftq_d1_target    (ftq_d1_target),
      .ftq_d2_target    (ftq_d2_target),
      .dl_pd_valid      (dl_pd_valid),
      .dl_pd_ptr        (dl_pd_ptr),
      .dl_pd_br_valid   (dl_pd_br_valid),
      .dl_pd_br_offset  (dl_pd_br_offset),
      .dl_pd_br_cfi     (dl_pd_br_cfi),
      .dl_pd_br_target  (dl_pd_br_target),
      .dl_pd_br_more    (dl_pd_br_more),
      .dl_pdr_valid     (dl_pdr_valid),
      .ftq_pdr_ready    (ftq_pdr_ready),
      .dl_pdr_ptr       (dl_pdr_ptr),
      .dl_pdr_taken     (dl_pdr_taken),
      .dl_pdr_offset    (dl_pdr_offset),
      .dl_pdr_cfi       (dl_pdr_cfi),
      .dl_pdr_target    (dl_pdr_target),
      .ftq_pf_ptr       (ftq_pf_ptr),
      .ftq_fetch_ptr    (ftq_fetch_ptr),
      .ftq_predict_ptr  (ftq_predict_ptr),
      .ftq_pf_flush     (ftq_pf_flush),
      .pf_rd_ptr        (pf_rd_ptr),
      .ftq_pf_start     (ftq_pf_start),
      .ftq_pf_taken     (ftq_pf_taken),
      .ftq_pf_offset    (ftq_pf_offset),
      .pf_advance       (pf_advance),
      .pf_stop_valid    (pf_stop_valid),
      .pf_stop_ptr      (pf_stop_ptr),
      .fn_flush         (fn_flush)
  );

  // L1I AND MISS UNIT
  dmi_icache #(
      .VARIANT    (VARIANT),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W),
      .MSHR_COUNT (MSHR_COUNT),
      .PF_MSHR_CAP(PF_MSHR_CAP)
  ) u_icache (
      .clk            (clk),
      .rst            (rst),
      .ftq_f0_valid   (ftq_f0_valid),
      .ic_f0_ready    (ic_f0_ready),
      .ftq_f0_ptr     (ftq_f0_ptr),
      .ftq_f0_start   (ftq_f0_start),
      .ftq_f0_redirect(ftq_f0_redirect),
      .ftq_f0_pdr     (ftq_f0_pdr),
      .ftq_f0_read_start(ftq_f0_read_start),
      .ftq_f0_offset  (ftq_f0_offset),
      .ftq_target_exit_valid(ftq_target_exit_valid),
      .ftq_target_offset(ftq_target_offset),
      .ic_whole_valid (ic_whole_valid),
      .ic_whole_ptr   (ic_whole_ptr),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_target(s_redirect_target),
      .ftq_redirect_ready(redirect_ready),
      .ftq_flush_all  (ftq_flush_all),
      .ftq_partial_flush(ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .ftq_ovr_valid  (ftq_ovr_valid),
      .ftq_ovr_ptr    (ftq_ovr_ptr),
      .ftq_ovr_offset (ftq_ovr_offset),
      .ic_tlb_valid   (ic_tlb_valid),
      .ic_tlb_vaddr   (ic_tlb_vaddr),
      .ic_tlb_cancel  (ic_tlb_cancel),
      .tlb_hit        (tlb_hit),
      .tlb_ppn        (tlb_ppn),
      .tlb_fault      (tlb_fault),
      .tlb_walk_done  (tlb_walk_done),
      .csr_priv       (csr_priv),
      .csr_pmpcfg     (csr_pmpcfg),
      .csr_pmpaddr    (csr_pmpaddr),
      .csr_pma_base   (csr_pma_base),
      .csr_pma_limit  (csr_pma_limit),
      .csr_pma_attr   (csr_pma_attr),
      .ic_pkt_valid   (ic_pkt_valid),
      .dl_pkt_ready   (dl_pkt_ready),
      .ic_pkt_ptr     (ic_pkt_ptr),
      .ic_pkt_start   (ic_pkt_start),
      .ic_pkt_data    (ic_pkt_data),
      .ic_pkt_fault_lo(ic_pkt_fault_lo),
      .ic_pkt_fault_hi(ic_pkt_fault_hi),
      .ic_pkt_whole   (ic_pkt_whole),
      .fn_fencei      (fn_fencei),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .pf_probe_en    (pf_probe_en),
      .pf_probe_set   (pf_probe_set),
      .ic_probe_even_tags(ic_probe_even_tags),
      .ic_probe_odd_tags(ic_probe_odd_tags),
      .ic_probe_valid (ic_probe_valid),
      .ic_probe_done  (ic_probe_done),
      .pf_valid       (pf_valid),
      .pf_line        (pf_line),
      .pf_set         (pf_set),
      .pf_crit        (pf_crit),
      .pf_accept      (pf_accept),
      .pf_match       (pf_match),
      .ic_demand_miss (ic_demand_miss),
      .ic_miss_parked (ic_miss_parked),
      .ic_pf_issued   (pf_issued),
      .ic_pf_used     (pf_used),
      .ic_pf_late     (pf_late),
      .ic_pf_unused   (pf_unused),
      .ic_pf_done     (ic_pf_done)
  );

  // TRANSLATION
  dmi_itlb #(
      .ITLB_ENTRIES(ITLB_ENTRIES)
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

  // PREDECODE AND DELIVERY
  dmi_deliver #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .FTQ_IDX_W  (FTQ_IDX_W)
  ) u_deliver (
      .clk              (clk),
      .rst              (rst),
      .ic_pkt_valid     (ic_pkt_valid),
      .dl_pkt_ready     (dl_pkt_ready),
      .ic_pkt_ptr       (ic_pkt_ptr),
      .ic_pkt_start     (ic_pkt_start),
      .ic_pkt_data      (ic_pkt_data),
      .ic_pkt_fault_lo  (ic_pkt_fault_lo),
      .ic_pkt_fault_hi  (ic_pkt_fault_hi),
      .ic_pkt_whole     (ic_pkt_whole),
      .ftq_flush_all    (ftq_flush_all),
      .ftq_partial_flush(ftq_partial_flush),
      .ftq_partial_flush_ptr(ftq_partial_flush_ptr),
      .dl_d1_ptr        (dl_d1_ptr),
      .dl_d2_load       (dl_d2_load),
      .ftq_d1_start     (ftq_d1_start),
      .ftq_d1_taken     (ftq_d1_taken),
      .ftq_d1_offset    (ftq_d1_offset),
      .ftq_d1_target    (ftq_d1_target),
      .ftq_d2_target    (ftq_d2_target),
      .dl_pd_valid      (dl_pd_valid),
      .dl_pd_ptr        (dl_pd_ptr),
      .dl_pd_br_valid   (dl_pd_br_valid),
      .dl_pd_br_offset  (dl_pd_br_offset),
      .dl_pd_br_cfi     (dl_pd_br_cfi),
      .dl_pd_br_target  (dl_pd_br_target),
      .dl_pd_br_more    (dl_pd_br_more),
      .dl_pdr_valid     (dl_pdr_valid),
      .ftq_pdr_ready    (ftq_pdr_ready),
      .dl_pdr_ptr       (dl_pdr_ptr),
      .dl_pdr_taken     (dl_pdr_taken),
      .dl_pdr_offset    (dl_pdr_offset),
      .dl_pdr_cfi       (dl_pdr_cfi),
      .dl_pdr_target    (dl_pdr_target),
      .dl_ibuf_empty    (dl_ibuf_empty),
      .m_dec_valid      (dec_valid),
      .m_dec_ready      (m_dec_ready),
      .m_dec_lane_valid (m_dec_lane_valid),
      .m_dec_inst       (m_dec_inst),
      .m_dec_rvc        (m_dec_rvc),
      .m_dec_raw        (m_dec_raw),
      .m_dec_pc         (m_dec_pc),
      .m_dec_ftq_idx    (m_dec_ftq_idx),
      .m_dec_offset     (m_dec_offset),
      .m_dec_cfi        (m_dec_cfi),
      .m_dec_pred_taken (m_dec_pred_taken),
      .m_dec_pred_target(m_dec_pred_target),
      .m_dec_fault      (m_dec_fault),
      .m_dec_fault_upper(m_dec_fault_upper)
  );

  // FENCES, REGISTERS AND COUNTERS
  dmi_fence_mon #(
      .VARIANT(VARIANT)
  ) u_fence_mon (
      .clk                  (clk),
      .rst                  (rst),
      .s_fence_valid        (s_fence_valid),
      .s_fence_ready        (fence_ready),
      .s_fence_kind         (s_fence_kind),
      .s_fence_vaddr        (s_fence_vaddr),
      .s_fence_asid         (s_fence_asid),
      .s_fence_vaddr_valid  (s_fence_vaddr_valid),
      .s_fence_asid_valid   (s_fence_asid_valid),
      .csr_satp             (csr_satp),
      .fn_fencei            (fn_fencei),
      .fn_sfence_valid      (fn_sfence_valid),
      .fn_sfence_vaddr      (fn_sfence_vaddr),
      .fn_sfence_asid       (fn_sfence_asid),
      .fn_sfence_vaddr_valid(fn_sfence_vaddr_valid),
      .fn_sfence_asid_valid (fn_sfence_asid_valid),
      .fn_satp_change       (fn_satp_change),
      .fn_flush             (fn_flush),
      .s_reg_req_valid      (s_reg_req_valid),
      .s_reg_req_ready      (reg_req_ready),
      .s_reg_req_write      (s_reg_req_write),
      .s_reg_req_addr       (s_reg_req_addr),
      .s_reg_req_wdata      (s_reg_req_wdata),
      .s_reg_resp_valid     (reg_resp_valid),
      .s_reg_resp_rdata     (s_reg_resp_rdata),
      .s_reg_resp_error     (s_reg_resp_error),
      .ic_demand_miss       (ic_demand_miss),
      .ic_miss_parked       (ic_miss_parked),
      .dl_ibuf_empty        (dl_ibuf_empty),
      .bp_ras_drop          (bp_ras_drop),
      .pf_issued            (pf_issued),
      .pf_used              (pf_used),
      .pf_late              (pf_late),
      .pf_unused            (pf_unused),
      .pf_lead              (pf_lead),
      .ctrl_pf_enable       (ctrl_pf_enable),
      .ctrl_hint_enable     (ctrl_hint_enable),
      .ctrl_lead_init       (ctrl_lead_init),
      .ctrl_lead_min        (ctrl_lead_min),
      .ctrl_lead_max        (ctrl_lead_max)
  );

endmodule

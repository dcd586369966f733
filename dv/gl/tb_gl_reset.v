// Leaves reset from an unknown state and checks that every control output is known.
`include "dmi_defs.vh"
`timescale 1ns / 10ps

module tb_gl_reset;

  localparam FTQ_IDX_W = 6;

  reg clk;
  reg rst;
  reg s_redirect_valid;
  wire s_redirect_ready;
  reg [FTQ_IDX_W-1:0] s_redirect_idx;
  reg [`DMI_HW_IDX_W-1:0] s_redirect_offset;
  reg [`DMI_KIND_W-1:0] s_redirect_kind;
  reg [`DMI_VA_W-1:0] s_redirect_target;
  reg s_commit_valid;
  wire s_commit_ready;
  reg [FTQ_IDX_W-1:0] s_commit_idx;
  reg s_fence_valid;
  wire s_fence_ready;
  reg [`DMI_FENCE_W-1:0] s_fence_kind;
  reg [`DMI_VA_W-1:0] s_fence_vaddr;
  reg [`DMI_ASID_W-1:0] s_fence_asid;
  reg s_fence_vaddr_valid;
  reg s_fence_asid_valid;
  reg [`DMI_PRIV_W-1:0] csr_priv;
  reg [`DMI_SATP_W-1:0] csr_satp;
  reg [`DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg;
  reg [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr;
  reg [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base;
  reg [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit;
  reg [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr;
  reg [`DMI_VA_W-1:0] csr_boot_addr;
  wire m_dec_valid;
  reg m_dec_ready;
  wire [`DMI_LANES-1:0] m_dec_lane_valid;
  wire [`DMI_LANES*`DMI_INST_W-1:0] m_dec_inst;
  wire [`DMI_LANES-1:0] m_dec_rvc;
  wire [`DMI_LANES*16-1:0] m_dec_raw;
  wire [`DMI_LANES*`DMI_VA_W-1:0] m_dec_pc;
  wire [`DMI_LANES*6-1:0] m_dec_ftq_idx;
  wire [`DMI_LANES*`DMI_HW_IDX_W-1:0] m_dec_offset;
  wire [`DMI_LANES*`DMI_CFI_W-1:0] m_dec_cfi;
  wire [`DMI_LANES-1:0] m_dec_pred_taken;
  wire [`DMI_LANES*`DMI_VA_W-1:0] m_dec_pred_target;
  wire [`DMI_LANES*`DMI_FAULT_W-1:0] m_dec_fault;
  wire [`DMI_LANES-1:0] m_dec_fault_upper;
  wire m_axi_arvalid;
  reg m_axi_arready;
  wire [`DMI_AXI_ID_W-1:0] m_axi_arid;
  wire [`DMI_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  reg m_axi_rvalid;
  wire m_axi_rready;
  reg [`DMI_AXI_ID_W-1:0] m_axi_rid;
  reg [`DMI_AXI_DATA_W-1:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  wire m_tlb_req_valid;
  reg m_tlb_req_ready;
  wire [`DMI_VPN_W-1:0] m_tlb_req_vpn;
  wire [`DMI_ASID_W-1:0] m_tlb_req_asid;
  wire [`DMI_SATP_W-1:0] m_tlb_req_satp;
  reg m_tlb_resp_valid;
  reg [`DMI_VPN_W-1:0] m_tlb_resp_vpn;
  reg [`DMI_ASID_W-1:0] m_tlb_resp_asid;
  reg [63:0] m_tlb_resp_pte;
  reg [`DMI_LEVEL_W-1:0] m_tlb_resp_level;
  reg [`DMI_FAULT_W-1:0] m_tlb_resp_fault;
  wire m_hint_valid;
  reg m_hint_ready;
  wire [`DMI_AXI_ADDR_W-1:0] m_hint_addr;
  reg s_reg_req_valid;
  wire s_reg_req_ready;
  reg s_reg_req_write;
  reg [`DMI_REG_ADDR_W-1:0] s_reg_req_addr;
  reg [`DMI_REG_DATA_W-1:0] s_reg_req_wdata;
  wire s_reg_resp_valid;
  wire [`DMI_REG_DATA_W-1:0] s_reg_resp_rdata;
  wire s_reg_resp_error;


  integer reset_cycles;
  integer run_cycles;
  integer cycle;
  integer errors;
  integer first_ar;  // cycle after reset of the first ARVALID, -1 before it

  dmi_ifu u_netlist (
      .clk(clk),
      .rst(rst),
      .s_redirect_valid(s_redirect_valid),
      .s_redirect_ready(s_redirect_ready),
      .s_redirect_idx(s_redirect_idx),
      .s_redirect_offset(s_redirect_offset),
      .s_redirect_kind(s_redirect_kind),
      .s_redirect_target(s_redirect_target),
      .s_commit_valid(s_commit_valid),
      .s_commit_ready(s_commit_ready),
      .s_commit_idx(s_commit_idx),
      .s_fence_valid(s_fence_valid),
      .s_fence_ready(s_fence_ready),
      .s_fence_kind(s_fence_kind),
      .s_fence_vaddr(s_fence_vaddr),
      .s_fence_asid(s_fence_asid),
      .s_fence_vaddr_valid(s_fence_vaddr_valid),
      .s_fence_asid_valid(s_fence_asid_valid),
      .csr_priv(csr_priv),
      .csr_satp(csr_satp),
      .csr_pmpcfg(csr_pmpcfg),
      .csr_pmpaddr(csr_pmpaddr),
      .csr_pma_base(csr_pma_base),
      .csr_pma_limit(csr_pma_limit),
      .csr_pma_attr(csr_pma_attr),
      .csr_boot_addr(csr_boot_addr),
      .m_dec_valid(m_dec_valid),
      .m_dec_ready(m_dec_ready),
      .m_dec_lane_valid(m_dec_lane_valid),
      .m_dec_inst(m_dec_inst),
      .m_dec_rvc(m_dec_rvc),
      .m_dec_raw(m_dec_raw),
      .m_dec_pc(m_dec_pc),
      .m_dec_ftq_idx(m_dec_ftq_idx),
      .m_dec_offset(m_dec_offset),
      .m_dec_cfi(m_dec_cfi),
      .m_dec_pred_taken(m_dec_pred_taken),
      .m_dec_pred_target(m_dec_pred_target),
      .m_dec_fault(m_dec_fault),
      .m_dec_fault_upper(m_dec_fault_upper),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_tlb_req_valid(m_tlb_req_valid),
      .m_tlb_req_ready(m_tlb_req_ready),
      .m_tlb_req_vpn(m_tlb_req_vpn),
      .m_tlb_req_asid(m_tlb_req_asid),
      .m_tlb_req_satp(m_tlb_req_satp),
      .m_tlb_resp_valid(m_tlb_resp_valid),
      .m_tlb_resp_vpn(m_tlb_resp_vpn),
      .m_tlb_resp_asid(m_tlb_resp_asid),
      .m_tlb_resp_pte(m_tlb_resp_pte),
      .m_tlb_resp_level(m_tlb_resp_level),
      .m_tlb_resp_fault(m_tlb_resp_fault),
      .m_hint_valid(m_hint_valid),
      .m_hint_ready(m_hint_ready),
      .m_hint_addr(m_hint_addr),
      .s_reg_req_valid(s_reg_req_valid),
      .s_reg_req_ready(s_reg_req_ready),
      .s_reg_req_write(s_reg_req_write),
      .s_reg_req_addr(s_reg_req_addr),
      .s_reg_req_wdata(s_reg_req_wdata),
      .s_reg_resp_valid(s_reg_resp_valid),
      .s_reg_resp_rdata(s_reg_resp_rdata),
      .s_reg_resp_error(s_reg_resp_error)
  );

  // STIMULUS
  // Every input is known from the start, and the flops and macro arrays are
  // left unknown. Valid inputs stay low and ready inputs high throughout.
  // One PMA region makes all memory executable and cacheable, so the first
  // fetch misses and waits on the L2, which never answers.
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 2;
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 16;
    clk = 0;
    rst = 1;
    errors = 0;
    first_ar = -1;
    cycle = 0;
    s_redirect_valid = 0;
    s_redirect_idx = 0;
    s_redirect_offset = 0;
    s_redirect_kind = 0;
    s_redirect_target = 0;
    s_commit_valid = 0;
    s_commit_idx = 0;
    s_fence_valid = 0;
    s_fence_kind = 0;
    s_fence_vaddr = 0;
    s_fence_asid = 0;
    s_fence_vaddr_valid = 0;
    s_fence_asid_valid = 0;
    csr_priv = `DMI_PRIV_M;
    csr_satp = 0;
    csr_pmpcfg = 0;
    csr_pmpaddr = 0;
    csr_pma_base = 0;
    csr_pma_limit = {`DMI_PMA_PAGE_W{1'b1}};
    csr_pma_attr = 3'b111;
    csr_boot_addr = 64'h8000_0000;
    m_dec_ready = 1;
    m_axi_arready = 1;
    m_axi_rvalid = 0;
    m_axi_rid = 0;
    m_axi_rdata = 0;
    m_axi_rresp = 0;
    m_axi_rlast = 0;
    m_tlb_req_ready = 1;
    m_tlb_resp_valid = 0;
    m_tlb_resp_vpn = 0;
    m_tlb_resp_asid = 0;
    m_tlb_resp_pte = 0;
    m_tlb_resp_level = 0;
    m_tlb_resp_fault = 0;
    m_hint_ready = 1;
    s_reg_req_valid = 0;
    s_reg_req_write = 0;
    s_reg_req_addr = 0;
    s_reg_req_wdata = 0;
  end

  always #5 clk = !clk;

  // CHECKS
  // Low in every reset cycle and known after it, sampled at the falling edge
  task check;
    input [8*24-1:0] name;
    input value;
    begin
      if (rst && value !== 1'b0) begin
        $display("FAIL gl-reset: %0s is %b in reset cycle %0d", name, value, cycle);
        errors = errors + 1;
      end else if (!rst && value !== 1'b0 && value !== 1'b1) begin
        $display("FAIL gl-reset: %0s is %b in cycle %0d after reset", name, value,
                 cycle - reset_cycles);
        errors = errors + 1;
      end
    end
  endtask

  always @(negedge clk) begin
    check("m_dec_valid", m_dec_valid);
    check("m_axi_arvalid", m_axi_arvalid);
    check("m_axi_rready", m_axi_rready);
    check("m_tlb_req_valid", m_tlb_req_valid);
    check("m_hint_valid", m_hint_valid);
    check("s_redirect_ready", s_redirect_ready);
    check("s_commit_ready", s_commit_ready);
    check("s_fence_ready", s_fence_ready);
    check("s_reg_req_ready", s_reg_req_ready);
    check("s_reg_resp_valid", s_reg_resp_valid);

    // The boot fetch misses, so ARVALID must rise with a known address
    if (!rst && first_ar < 0 && m_axi_arvalid === 1'b1) begin
      first_ar = cycle - reset_cycles;
      $display("gl-reset: first AR in cycle %0d after reset, ID %h, address %h", first_ar,
               m_axi_arid, m_axi_araddr);
      if (^{m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arburst} === 1'bx) begin
        $display("FAIL gl-reset: the first AR carries unknown bits");
        errors = errors + 1;
      end
    end

    cycle = cycle + 1;
    if (cycle == reset_cycles) rst = 0;
    if (cycle == reset_cycles + run_cycles) begin
      if (first_ar < 0) begin
        $display("FAIL gl-reset: no AR for the boot fetch in %0d cycles after reset", run_cycles);
        errors = errors + 1;
      end
      if (errors == 0)
        $display(
            "PASS gl-reset: controls low in %0d reset cycles and known in %0d cycles after",
            reset_cycles,
            run_cycles
        );
      else $display("FAIL gl-reset: %0d errors", errors);
      $finish;
    end
  end

endmodule

`include "dmi_defs.vh"

// PMP denies execution from one physical page
module dmi_pmp_check (
    input  wire [                       `DMI_PA_W-1:0] paddr,
    input  wire [                     `DMI_PRIV_W-1:0] priv,
    input  wire [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input  wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    output wire                                        allow
);
  assign allow = (paddr[`DMI_PA_W-1:12] != 44'h50000);
  wire unused = ^{priv, csr_pmpcfg, csr_pmpaddr, paddr[11:0]};
endmodule

// PMA marks one physical page executable but not cacheable
module dmi_pma_check (
    input  wire [                       `DMI_PA_W-1:0] paddr,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    output wire                                        executable,
    output wire                                        cacheable
);
  assign executable = 1'b1;
  assign cacheable  = (paddr[`DMI_PA_W-1:12] != 44'h60000);
  wire unused = ^{csr_pma_base, csr_pma_limit, csr_pma_attr, paddr[11:0]};
endmodule

// Small protection checks for the prefetch proof: one denied line and one non-executable and one uncached page, taken from the free registers.
`include "dmi_defs.vh"

// The engine only passes the checks' results along, so any fixed function of
// the line serves. Entry 0 of the PMP addresses names the denied line, and
// region 0's base and limit name the pages without execute and cache.

module dmi_pmp_check (
    input  wire [                       `DMI_PA_W-1:0] paddr,
    input  wire [                     `DMI_PRIV_W-1:0] priv,
    input  wire [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input  wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    output wire                                        allow
);

  localparam LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;

  assign allow = (paddr[`DMI_PA_W-1:`DMI_LINE_OFF_W] != csr_pmpaddr[LINE_W-1:0]) ||
      (priv == `DMI_PRIV_M && csr_pmpcfg[0]);

endmodule

module dmi_pma_check (
    input  wire [                       `DMI_PA_W-1:0] paddr,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    output wire                                        executable,
    output wire                                        cacheable
);

  localparam PAGE_W = `DMI_PMA_PAGE_W;

  wire [PAGE_W-1:0] page = paddr[`DMI_PA_W-1:`DMI_PAGE_OFF_W];

  assign executable = page != csr_pma_limit[PAGE_W-1:0];
  assign cacheable = (page != csr_pma_base[PAGE_W-1:0]) || csr_pma_attr[0];

endmodule

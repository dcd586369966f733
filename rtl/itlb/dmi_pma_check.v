// PMA lookup of one physical address in the eight configured regions.
`include "dmi_defs.vh"

module dmi_pma_check (
    input  wire [`DMI_PA_W-1:0]                     paddr,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    output wire                                     executable,
    output wire                                     cacheable
);

endmodule

// PMP execute check of one 64-byte line.
`include "dmi_defs.vh"

module dmi_pmp_check (
    input  wire [`DMI_PA_W-1:0]                       paddr,
    input  wire [`DMI_PRIV_W-1:0]                     priv,
    input  wire [`DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0]  csr_pmpcfg,
    input  wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    output wire                                       allow
);

endmodule

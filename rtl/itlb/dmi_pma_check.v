// PMA lookup of one physical address in the configured regions.
`include "dmi_defs.vh"

module dmi_pma_check #(
    parameter PMA_REGIONS = `DMI_PMA_REGIONS
) (
    input  wire [                  `DMI_PA_W-1:0] paddr,
    input  wire [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input  wire [PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input  wire [PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    output wire                                   executable,
    output wire                                   cacheable
);

  localparam REGIONS = PMA_REGIONS;
  localparam PAGE_W = `DMI_PMA_PAGE_W;
  localparam ATTR_W = `DMI_PMA_ATTR_W;

  /* verilator lint_off UNUSEDSIGNAL */
  // Regions are whole pages, so the page offset is not used
  wire [`DMI_PAGE_OFF_W-1:0] page_offset = paddr[`DMI_PAGE_OFF_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAGE_W-1:0] page = paddr[`DMI_PA_W-1:`DMI_PAGE_OFF_W];
  wire [REGIONS-1:0] match;

  // REGION MATCH
  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_region
      wire [PAGE_W-1:0] base = csr_pma_base[region*PAGE_W+:PAGE_W];
      wire [PAGE_W-1:0] limit = csr_pma_limit[region*PAGE_W+:PAGE_W];
      assign match[region] = csr_pma_attr[region*ATTR_W+`DMI_PMA_VALID] &&
          (page >= base) && (page < limit);
    end
  endgenerate

  // LOWEST MATCHING REGION
  reg executable_any;
  reg cacheable_any;
  integer index;
  always @(*) begin
    executable_any = 1'b0;
    cacheable_any  = 1'b0;
    for (index = REGIONS - 1; index >= 0; index = index - 1) begin
      if (match[index]) begin
        executable_any = csr_pma_attr[index*ATTR_W+`DMI_PMA_EXEC];
        cacheable_any  = csr_pma_attr[index*ATTR_W+`DMI_PMA_CACHE];
      end
    end
  end

  assign executable = executable_any;
  assign cacheable  = cacheable_any;

endmodule

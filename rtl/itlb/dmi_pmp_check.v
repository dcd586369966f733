// PMP execute check of one 64-byte line.
`include "dmi_defs.vh"

module dmi_pmp_check #(
    parameter PMP_ENTRIES = `DMI_PMP_ENTRIES
) (
    input  wire [                  `DMI_PA_W-1:0] paddr,
    input  wire [                `DMI_PRIV_W-1:0] priv,
    input  wire [ PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input  wire [PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    output wire                                   allow
);

  localparam ENTRIES = PMP_ENTRIES;
  localparam CFG_W = `DMI_PMP_CFG_W;
  localparam ADDR_W = `DMI_PMP_ADDR_W;
  localparam GRAIN_W = `DMI_LINE_OFF_W - 2;  // pmpaddr bits below the 64-byte grain
  localparam LINE_W = ADDR_W - GRAIN_W;

  // CONFIGURATION FIELDS
  localparam CFG_X = 2;
  localparam CFG_A_LO = 3;
  localparam CFG_L = 7;
  localparam [1:0] MODE_TOR = 2'd1;
  localparam [1:0] MODE_NA4 = 2'd2;
  localparam [1:0] MODE_NAPOT = 2'd3;

  /* verilator lint_off UNUSEDSIGNAL */
  // The check covers the whole line, so the offset bits are not used
  wire [`DMI_LINE_OFF_W-1:0] line_offset = paddr[`DMI_LINE_OFF_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_W-1:0] line = paddr[`DMI_PA_W-1:`DMI_LINE_OFF_W];
  wire [ENTRIES-1:0] match;
  wire [ENTRIES-1:0] permit;

  // ENTRY MATCH
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [CFG_W-1:0] cfg = csr_pmpcfg[entry*CFG_W+:CFG_W];
      wire [1:0] mode = cfg[CFG_A_LO+:2];
      wire [LINE_W-1:0] top = csr_pmpaddr[entry*ADDR_W+GRAIN_W+:LINE_W];
      wire grain_ones = csr_pmpaddr[entry*ADDR_W+GRAIN_W-1];
      wire tor_hit;

      if (entry == 0) begin : g_first
        assign tor_hit = (line < top);
      end else begin : g_next
        wire [LINE_W-1:0] bottom = csr_pmpaddr[(entry-1)*ADDR_W+GRAIN_W+:LINE_W];
        assign tor_hit = (line >= bottom) && (line < top);
      end

      // A NAPOT region below the grain reads as 64 bytes, and NA4 names the
      // 64-byte region that holds it. Only the trailing ones above bit 3
      // widen the region.
      wire napot_carry = (mode == MODE_NAPOT) && grain_ones;
      wire [LINE_W-1:0] care = ~(top ^ (top +{{LINE_W - 1{1'b0}}, napot_carry}));
      wire napot_hit = ((line ^ top) & care) == {LINE_W{1'b0}};

      assign match[entry]  = (mode == MODE_TOR) ? tor_hit : (mode == MODE_NA4 || mode == MODE_NAPOT) && napot_hit;
      assign permit[entry] = cfg[CFG_X] || (priv == `DMI_PRIV_M && !cfg[CFG_L]);
    end
  endgenerate

  // LOWEST MATCHING ENTRY
  reg allow_any;
  integer index;
  always @(*) begin
    allow_any = (priv == `DMI_PRIV_M);
    for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
      if (match[index]) begin
        allow_any = permit[index];
      end
    end
  end

  assign allow = allow_any;

endmodule

// One ITLB lookup port: match, permission check and physical page.
`include "dmi_defs.vh"

module dmi_itlb_lookup #(
    parameter ITLB_ENTRIES = 48
) (
    input wire [`DMI_VA_W-1:0] vaddr,
    input wire [`DMI_PRIV_W-1:0] priv,
    input wire translate,
    input wire sv48,
    input wire [`DMI_ASID_W-1:0] asid,

    // ENTRIES
    input wire [             ITLB_ENTRIES-1:0] entry_valid,
    input wire [  ITLB_ENTRIES*`DMI_VPN_W-1:0] entry_vpn,
    input wire [ ITLB_ENTRIES*`DMI_ASID_W-1:0] entry_asid,
    input wire [             ITLB_ENTRIES-1:0] entry_global,
    input wire [ITLB_ENTRIES*`DMI_LEVEL_W-1:0] entry_level,
    input wire [             ITLB_ENTRIES-1:0] entry_sv48,
    input wire [             ITLB_ENTRIES-1:0] entry_user,
    input wire [  ITLB_ENTRIES*`DMI_PPN_W-1:0] entry_ppn,

    // FAULT REGISTER
    input wire                    fault_valid,
    input wire [  `DMI_VPN_W-1:0] fault_vpn,
    input wire [ `DMI_ASID_W-1:0] fault_asid,
    input wire [`DMI_FAULT_W-1:0] fault_code,

    output wire                    hit,
    output wire [  `DMI_PPN_W-1:0] ppn,
    output wire [`DMI_FAULT_W-1:0] fault,
    output wire                    miss,
    output wire [  `DMI_VPN_W-1:0] vpn
);

  localparam VPN_W = `DMI_VPN_W;
  localparam PPN_W = `DMI_PPN_W;
  localparam LEVEL_W = `DMI_LEVEL_W;
  localparam ASID_W = `DMI_ASID_W;
  localparam PART_W = 9;  // VPN bits per page-table level
  localparam SV39_VPN_W = 27;
  localparam SV39_TOP = `DMI_PAGE_OFF_W + SV39_VPN_W - 1;
  localparam SV48_TOP = `DMI_PAGE_OFF_W + VPN_W - 1;

  // VIRTUAL PAGE AND CANONICAL FORM
  /* verilator lint_off UNUSEDSIGNAL */
  // Translation works on whole pages, so the page offset is not used
  wire [`DMI_PAGE_OFF_W-1:0] page_offset = vaddr[`DMI_PAGE_OFF_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VPN_W-1:0] vpn_sv39 = {{VPN_W - SV39_VPN_W{1'b0}}, vaddr[SV39_TOP:`DMI_PAGE_OFF_W]};
  wire [VPN_W-1:0] vpn_sv48 = vaddr[SV48_TOP:`DMI_PAGE_OFF_W];
  wire canonical_sv39 = (&vaddr[`DMI_VA_W-1:SV39_TOP]) || !(|vaddr[`DMI_VA_W-1:SV39_TOP]);
  wire canonical_sv48 = (&vaddr[`DMI_VA_W-1:SV48_TOP]) || !(|vaddr[`DMI_VA_W-1:SV48_TOP]);
  wire canonical = sv48 ? canonical_sv48 : canonical_sv39;
  wire physical_ok = !(|vaddr[`DMI_VA_W-1:`DMI_PA_W]);

  assign vpn = sv48 ? vpn_sv48 : vpn_sv39;

  // ENTRY MATCH
  wire [ITLB_ENTRIES-1:0] match;

  genvar entry;
  generate
    for (entry = 0; entry < ITLB_ENTRIES; entry = entry + 1) begin : g_entry
      wire [VPN_W-1:0] tag = entry_vpn[entry*VPN_W+:VPN_W];
      wire [LEVEL_W-1:0] level = entry_level[entry*LEVEL_W+:LEVEL_W];
      wire [VPN_W-1:0] differ = tag ^ vpn;
      wire same_top = !(|differ[VPN_W-1:3*PART_W]);
      wire same_part2 = !(|differ[3*PART_W-1:2*PART_W]) || (level == `DMI_LEVEL_512G);
      wire same_part1 = !(|differ[2*PART_W-1:PART_W]) || (level >= `DMI_LEVEL_1G);
      wire same_part0 = !(|differ[PART_W-1:0]) || (level != `DMI_LEVEL_4K);
      wire same_asid = entry_global[entry] || (entry_asid[entry*ASID_W+:ASID_W] == asid);
      assign match[entry] = entry_valid[entry] && (entry_sv48[entry] == sv48) && same_asid &&
          same_top && same_part2 && same_part1 && same_part0;
    end
  endgenerate

  // LOWEST MATCHING ENTRY
  // Overlapping entries only arise when software breaks the rules for global
  // or remapped pages, and then one of them must be used whole.
  wire [ITLB_ENTRIES-1:0] first = match & (~match + 1'b1);
  reg [PPN_W-1:0] hit_ppn;
  reg [LEVEL_W-1:0] hit_level;
  reg hit_user;
  integer index;

  always @(*) begin
    hit_ppn   = {PPN_W{1'b0}};
    hit_level = {LEVEL_W{1'b0}};
    hit_user  = 1'b0;
    for (index = 0; index < ITLB_ENTRIES; index = index + 1) begin
      hit_ppn   = hit_ppn | ({PPN_W{first[index]}} & entry_ppn[index*PPN_W+:PPN_W]);
      hit_level = hit_level | ({LEVEL_W{first[index]}} & entry_level[index*LEVEL_W+:LEVEL_W]);
      hit_user  = hit_user | (first[index] & entry_user[index]);
    end
  end

  // SUPERPAGE OFFSET
  reg [PPN_W-1:0] page_ppn;
  always @(*) begin
    page_ppn = hit_ppn;
    if (hit_level != `DMI_LEVEL_4K) begin
      page_ppn[PART_W-1:0] = vpn[PART_W-1:0];
    end
    if (hit_level >= `DMI_LEVEL_1G) begin
      page_ppn[2*PART_W-1:PART_W] = vpn[2*PART_W-1:PART_W];
    end
    if (hit_level == `DMI_LEVEL_512G) begin
      page_ppn[3*PART_W-1:2*PART_W] = vpn[3*PART_W-1:2*PART_W];
    end
  end

  // RESULT
  wire found = |match;
  wire fault_hit = fault_valid && (fault_vpn == vpn) && (fault_asid == asid);
  wire user_fault = hit_user ? (priv != `DMI_PRIV_U) : (priv == `DMI_PRIV_U);
  reg [`DMI_FAULT_W-1:0] fault_any;

  always @(*) begin
    fault_any = `DMI_FAULT_NONE;
    if (!translate) begin
      if (!physical_ok) begin
        fault_any = `DMI_FAULT_ACCESS;
      end
    end else if (!canonical) begin
      fault_any = `DMI_FAULT_PAGE;
    end else if (fault_hit) begin
      fault_any = fault_code;
    end else if (found && user_fault) begin
      fault_any = `DMI_FAULT_PAGE;
    end
  end

  assign fault = fault_any;
  assign hit   = (fault_any == `DMI_FAULT_NONE) && (!translate || found);
  assign miss  = translate && canonical && !fault_hit && !found;
  assign ppn   = translate ? page_ppn : vaddr[`DMI_PA_W-1:`DMI_PAGE_OFF_W];

endmodule

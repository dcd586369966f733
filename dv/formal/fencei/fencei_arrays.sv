// Reduced RAM, mark and protection models for the fence.i proof.
`include "dmi_defs.vh"

// The harness keeps every fetch, fill and probe in sets 0 and 1, so a model
// that holds only the rows selected by address bit 0 behaves like the full
// macro for those rows. A read of another row, such as the next set of a
// window that does not cross, returns a free value, and a write to one (only
// the miss unit's writes during reset) is dropped. Rows wider than 64 bits
// are data rows. The harness asserts that every data write after reset is a
// replicated bit, so one stored bit stands for the whole row.
module dmi_ram_1rw #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam KEEP_W = (WIDTH > 64) ? 1 : WIDTH;

  reg  [KEEP_W-1:0] row_reg                                            [0:1];
  reg  [KEEP_W-1:0] rdata_reg;
  wire [KEEP_W-1:0] free_row;  // left undriven, made free by setundef
  wire              kept = (addr[ADDR_W-1:1] == {(ADDR_W - 1) {1'b0}});

  always @(posedge clk) begin
    if (en && we && kept) begin
      row_reg[addr[0]] <= wdata[KEEP_W-1:0];
    end
    if (en && !we) begin
      rdata_reg <= kept ? row_reg[addr[0]] : free_row;
    end
  end

  assign rdata = (WIDTH > 64) ? {WIDTH{rdata_reg[0]}} : rdata_reg;

endmodule

// The prefetched marks only feed the event counters, so free values cover them.
module dmi_ic_mark #(
    parameter COUNT_W = 11
) (
    input wire clk,
    input wire rst,
    input wire fencei,

    input  wire [`DMI_SET_W-1:0] rd_set_a,
    input  wire [`DMI_SET_W-1:0] rd_set_b,
    input  wire [`DMI_SET_W-1:0] rd_set_c,
    output wire [ `DMI_WAYS-1:0] rd_mark_a,
    output wire [ `DMI_WAYS-1:0] rd_mark_b,
    output wire [ `DMI_WAYS-1:0] rd_mark_c,

    input wire [             1:0] use_valid,
    input wire [2*`DMI_SET_W-1:0] use_set,
    input wire [2*`DMI_WAY_W-1:0] use_way,

    input  wire                  evict_en,
    input  wire [`DMI_SET_W-1:0] evict_set,
    input  wire [`DMI_WAY_W-1:0] evict_way,
    input  wire                  evict_marked,
    input  wire                  mark_en,
    input  wire [`DMI_SET_W-1:0] mark_set,
    input  wire [`DMI_WAY_W-1:0] mark_way,

    output wire [COUNT_W-1:0] marked_count
);

  wire [`DMI_WAYS-1:0] free_a;  // left undriven, made free by setundef
  wire [`DMI_WAYS-1:0] free_b;
  wire [`DMI_WAYS-1:0] free_c;
  wire [COUNT_W-1:0] free_count;

  assign rd_mark_a = free_a;
  assign rd_mark_b = free_b;
  assign rd_mark_c = free_c;
  assign marked_count = free_count;

endmodule

// PMP and PMA results are free in every cycle. This covers every
// configuration and every change of it, so the real checks are not needed.
module dmi_pmp_check (
    input  wire [                       `DMI_PA_W-1:0] paddr,
    input  wire [                     `DMI_PRIV_W-1:0] priv,
    input  wire [ `DMI_PMP_ENTRIES*`DMI_PMP_CFG_W-1:0] csr_pmpcfg,
    input  wire [`DMI_PMP_ENTRIES*`DMI_PMP_ADDR_W-1:0] csr_pmpaddr,
    output wire                                        allow
);

  wire free_allow;

  assign allow = free_allow;

endmodule

module dmi_pma_check (
    input  wire [                       `DMI_PA_W-1:0] paddr,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_base,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_PAGE_W-1:0] csr_pma_limit,
    input  wire [`DMI_PMA_REGIONS*`DMI_PMA_ATTR_W-1:0] csr_pma_attr,
    output wire                                        executable,
    output wire                                        cacheable
);

  wire free_executable;
  wire free_cacheable;

  assign executable = free_executable;
  assign cacheable  = free_cacheable;

endmodule

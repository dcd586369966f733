// AR select of the miss unit, with the lock that holds an AR until it is accepted.
`include "dmi_defs.vh"

module dmi_miss_ar #(
    parameter MSHR_COUNT = 16,
    parameter IDX_W = 4,
    parameter LINE_W = 50
) (
    input wire clk,
    input wire rst,

    // MSHRS
    input wire [       MSHR_COUNT-1:0] ar_st,
    input wire [       MSHR_COUNT-1:0] check_st,
    input wire [       MSHR_COUNT-1:0] deny,
    input wire [       MSHR_COUNT-1:0] unc_now,
    input wire [       MSHR_COUNT-1:0] demand_reg,
    input wire [       MSHR_COUNT-1:0] crit_reg,
    input wire [MSHR_COUNT*LINE_W-1:0] line_reg,

    // SELECTED MSHR
    output wire             ar_valid,
    output wire [IDX_W-1:0] ar_sel,
    output wire             ar_fire,
    output reg              lock_reg,

    // AXI4 READ ADDRESS
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `DMI_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot
);

  // AR LOCK
  reg lock_next;
  reg [IDX_W-1:0] lock_idx_reg;
  reg [IDX_W-1:0] lock_idx_next;
  integer i;

  // AR SELECT
  reg [MSHR_COUNT-1:0] eligible;
  reg [     IDX_W-1:0] pick_demand;
  reg [     IDX_W-1:0] pick_prefetch;
  reg                  any_demand;

  always @(*) begin
    pick_demand = {IDX_W{1'b0}};
    pick_prefetch = {IDX_W{1'b0}};
    any_demand = 1'b0;
    for (i = MSHR_COUNT - 1; i >= 0; i = i - 1) begin
      eligible[i] = ar_st[i] || (check_st[i] && !deny[i]);
      if (eligible[i] && demand_reg[i]) begin
        pick_demand = i[IDX_W-1:0];
        any_demand  = 1'b1;
      end
      if (eligible[i] && !demand_reg[i]) begin
        pick_prefetch = i[IDX_W-1:0];
      end
    end
  end

  assign ar_sel = lock_reg ? lock_idx_reg : any_demand ? pick_demand : pick_prefetch;
  assign ar_valid = lock_reg || (|eligible);
  assign ar_fire = ar_valid && m_axi_arready;

  assign m_axi_arvalid = ar_valid && !rst;
  assign m_axi_arid = {{(`DMI_AXI_ID_W - IDX_W) {1'b0}}, ar_sel};
  assign m_axi_araddr = {line_reg[ar_sel*LINE_W+:LINE_W], crit_reg[ar_sel], 5'd0};
  assign m_axi_arlen = 8'd1;
  assign m_axi_arsize = `DMI_AXI_SIZE_32B;
  assign m_axi_arburst = `DMI_AXI_BURST_WRAP;
  assign m_axi_arcache = unc_now[ar_sel] ? `DMI_AXI_CACHE_NC : `DMI_AXI_CACHE_WB;
  assign m_axi_arprot = `DMI_AXI_PROT_INST;

  always @(*) begin
    lock_next = ar_valid && !m_axi_arready;
    lock_idx_next = ar_sel;
  end

  always @(posedge clk) begin
    if (rst) begin
      lock_reg <= 1'b0;
      lock_idx_reg <= {IDX_W{1'b0}};
    end else begin
      lock_reg <= lock_next;
      lock_idx_reg <= lock_idx_next;
    end
  end

endmodule

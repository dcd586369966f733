// No stale line delivered after fence.i, checked against the data of fresh refills.
`include "dmi_defs.vh"

module dmi_fencei_checker (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 fn_fencei,
    input logic                                 ic_pkt_valid,
    input logic                                 dl_pkt_ready,
    input logic [                `DMI_VA_W-1:0] ic_pkt_start,
    input logic [        `DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input logic [             `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    input logic [             `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    input logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] line_lo,
    input logic [`DMI_PA_W-`DMI_LINE_OFF_W-1:0] line_hi,
    input logic                                 m_axi_arvalid,
    input logic                                 m_axi_arready,
    input logic [            `DMI_AXI_ID_W-1:0] m_axi_arid,
    input logic [          `DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic                                 m_axi_rvalid,
    input logic                                 m_axi_rready,
    input logic [            `DMI_AXI_ID_W-1:0] m_axi_rid,
    input logic [          `DMI_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [                          1:0] m_axi_rresp,
    input logic                                 m_axi_rlast
);

  localparam LINE_W = `DMI_PA_W - `DMI_LINE_OFF_W;
  localparam IDS = 1 << `DMI_AXI_ID_W;
  localparam HALF_W = `DMI_HALF_LINE_W;
  localparam HW = `DMI_BLOCK_HW;

  // WATCHED LINE
  // Every fence.i watches the first line of the last packet taken before it,
  // which is the line most likely to be fetched again.
  logic [LINE_W-1:0] last_line_reg;
  logic [LINE_W-1:0] watch_line_reg;
  logic armed_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      armed_reg <= 1'b0;
    end else if (fn_fencei) begin
      armed_reg <= 1'b1;
      watch_line_reg <= last_line_reg;
    end
    if (ic_pkt_valid && dl_pkt_ready) last_line_reg <= line_lo;
  end

  // FRESH REFILLS OF THE WATCHED LINE
  // A burst counts when its AR was accepted after the fence and both beats
  // came back without an error.
  logic [IDS-1:0] fresh_ar_reg;
  logic [IDS-1:0] beat_seen_reg;
  logic [IDS-1:0] beat_error_reg;
  logic [IDS-1:0] crit_half_reg;
  logic [2*HALF_W-1:0] burst_reg[IDS];
  logic fresh_valid_reg;
  logic [2*HALF_W-1:0] fresh_data_reg;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire ar_watched = armed_reg && !fn_fencei && (m_axi_araddr[`DMI_AXI_ADDR_W-1:6] == watch_line_reg);
  wire beat_half = crit_half_reg[m_axi_rid] ^ beat_seen_reg[m_axi_rid];
  wire beat_ok = (m_axi_rresp == `DMI_AXI_RESP_OKAY) && !beat_error_reg[m_axi_rid];

  always_ff @(posedge clk) begin
    if (rst || fn_fencei) begin
      fresh_ar_reg <= '0;
      fresh_valid_reg <= 1'b0;
    end else begin
      if (r_fire && m_axi_rlast) begin
        fresh_ar_reg[m_axi_rid] <= 1'b0;
        if (fresh_ar_reg[m_axi_rid] && beat_ok) begin
          fresh_valid_reg <= 1'b1;
          fresh_data_reg <= beat_half ? {m_axi_rdata, burst_reg[m_axi_rid][0+:HALF_W]} :
              {burst_reg[m_axi_rid][HALF_W+:HALF_W], m_axi_rdata};
        end
      end
      if (ar_fire) fresh_ar_reg[m_axi_arid] <= ar_watched;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      beat_seen_reg <= '0;
    end else begin
      if (r_fire) begin
        beat_seen_reg[m_axi_rid] <= !m_axi_rlast;
        beat_error_reg[m_axi_rid] <= !m_axi_rlast && (m_axi_rresp != `DMI_AXI_RESP_OKAY);
        burst_reg[m_axi_rid][beat_half*HALF_W+:HALF_W] <= m_axi_rdata;
      end
      if (ar_fire) crit_half_reg[m_axi_arid] <= m_axi_araddr[5];
    end
  end

  // PACKET BYTES OF THE WATCHED LINE
  wire pkt_cross = ic_pkt_start[5] && (ic_pkt_start[4:1] != 4'd0);
  wire check_lo = armed_reg && ic_pkt_valid && (ic_pkt_fault_lo == `DMI_FAULT_NONE) &&
      (line_lo == watch_line_reg);
  wire check_hi = armed_reg && ic_pkt_valid && pkt_cross &&
      (ic_pkt_fault_lo == `DMI_FAULT_NONE) && (ic_pkt_fault_hi == `DMI_FAULT_NONE) &&
      (line_hi == watch_line_reg);

  logic [HW-1:0] lo_part;
  logic [HW-1:0] same;
  logic [5:0] position;

  always_comb begin
    for (int h = 0; h < HW; h++) begin
      position = {1'b0, ic_pkt_start[5:1]} + h[5:0];
      lo_part[h] = !(pkt_cross && position[5]);
      same[h] = (ic_pkt_data[h*16+:16] == fresh_data_reg[position[4:0]*16+:16]);
    end
  end

  // NO STALE LINE DELIVERED AFTER FENCE.I
  assert property (@(posedge clk) disable iff (rst)
                   check_lo |-> fresh_valid_reg && ((same | ~lo_part) == {HW{1'b1}}))
  else $error("first line of a packet not from a refill after fence.i");

  assert property (@(posedge clk) disable iff (rst)
                   check_hi |-> fresh_valid_reg && ((same | lo_part) == {HW{1'b1}}))
  else $error("second line of a packet not from a refill after fence.i");

  cover property (@(posedge clk) disable iff (rst) check_lo && fresh_valid_reg);

endmodule

bind dmi_icache dmi_fencei_checker u_fencei_checker (.*);

// No stale line delivered after fence.i or reset, checked against the data of fresh refills.
`include "dmi_defs.vh"

module dmi_fencei_checker (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 fn_fencei,
    input logic                                 fencei_reg,
    input logic                                 fill_data_we,
    input logic                                 fill_tag_we,
    input logic                                 fill_valid_set,
    input logic                                 ic_pkt_valid,
    input logic [                `DMI_VA_W-1:0] ic_pkt_start,
    input logic [        `DMI_BLOCK_DATA_W-1:0] ic_pkt_data,
    input logic [             `DMI_FAULT_W-1:0] ic_pkt_fault_lo,
    input logic [             `DMI_FAULT_W-1:0] ic_pkt_fault_hi,
    input logic                                 ic_pkt_whole,
    input logic [            `DMI_HW_IDX_W-1:0] f2_exit_offset,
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

  // FRESH REFILLS
  // A burst counts when its AR was accepted after the last fence.i or reset
  // and both beats came back without an error. The L2 changes a line only at
  // a fence.i, so every fresh burst of a line holds the same data. An ID can
  // have several ARs outstanding after a reclaim, and their bursts come back
  // in order.
  typedef struct {
    logic [LINE_W-1:0] line;
    logic crit;
    logic fresh;
  } request_t;

  request_t requests[IDS][$];
  logic [IDS-1:0] beat_seen_reg;
  logic [IDS-1:0] beat_error_reg;
  logic [2*HALF_W-1:0] burst_reg[IDS];
  logic [2*HALF_W-1:0] fresh_data[logic [LINE_W-1:0]];

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire head_crit = (requests[m_axi_rid].size() != 0) && requests[m_axi_rid][0].crit;
  wire beat_half = head_crit ^ beat_seen_reg[m_axi_rid];
  wire beat_ok = (m_axi_rresp == `DMI_AXI_RESP_OKAY) && !beat_error_reg[m_axi_rid];

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (requests[i]) requests[i].delete();
      fresh_data.delete();
    end else begin
      if (fn_fencei) begin
        foreach (requests[i]) foreach (requests[i][k]) requests[i][k].fresh = 1'b0;
        fresh_data.delete();
      end
      if (r_fire && m_axi_rlast && requests[m_axi_rid].size() != 0) begin
        if (requests[m_axi_rid][0].fresh && beat_ok && !fn_fencei) begin
          fresh_data[requests[m_axi_rid][0].line] = beat_half ?
              {m_axi_rdata, burst_reg[m_axi_rid][0+:HALF_W]} :
              {burst_reg[m_axi_rid][HALF_W+:HALF_W], m_axi_rdata};
        end
        void'(requests[m_axi_rid].pop_front());
      end
      if (ar_fire)
        requests[m_axi_arid].push_back('{m_axi_araddr[`DMI_AXI_ADDR_W-1:6], m_axi_araddr[5], !fn_fencei});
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
    end
  end

  // PACKET BYTES
  wire pkt_cross = ic_pkt_start[5] && (ic_pkt_start[4:1] != 4'd0);
  wire check_lo = ic_pkt_valid && (ic_pkt_fault_lo == `DMI_FAULT_NONE);
  // only a whole block that needs its second line delivers it
  wire [5:0] pkt_last = {1'b0, ic_pkt_start[5:1]} + {2'b00, f2_exit_offset};
  wire pkt_second = pkt_last[5] || (&ic_pkt_start[5:1]);
  wire check_hi = ic_pkt_valid && ic_pkt_whole && pkt_second && (ic_pkt_fault_lo == `DMI_FAULT_NONE) &&
      (ic_pkt_fault_hi == `DMI_FAULT_NONE);

  logic lo_fresh;
  logic hi_fresh;
  logic [2*HALF_W-1:0] lo_line_data;
  logic [2*HALF_W-1:0] hi_line_data;
  logic [HW-1:0] lo_part;
  logic [HW-1:0] same;
  logic [5:0] position;

  always_comb begin
    lo_fresh = fresh_data.exists(line_lo);
    hi_fresh = fresh_data.exists(line_hi);
    lo_line_data = lo_fresh ? fresh_data[line_lo] : '0;
    hi_line_data = hi_fresh ? fresh_data[line_hi] : '0;
    for (int h = 0; h < HW; h++) begin
      position = {1'b0, ic_pkt_start[5:1]} + h[5:0];
      lo_part[h] = !(pkt_cross && position[5]);
      same[h] = ic_pkt_data[h*16+:16] ==
          (lo_part[h] ? lo_line_data[position[4:0]*16+:16] : hi_line_data[position[4:0]*16+:16]);
    end
  end

  // STALE WINDOW
  // The valid bits clear in the fence's cycle and the stale marks land one
  // cycle later, and no refill or move writes the arrays in between
  assert property (@(posedge clk) disable iff (rst)
                   fencei_reg |-> !fill_data_we && !fill_tag_we && !fill_valid_set)
  else $error("array write between the valid clear and the stale mark");

  // NO STALE LINE DELIVERED AFTER FENCE.I
  assert property (@(posedge clk) disable iff (rst)
                   check_lo |-> lo_fresh && ((same | ~lo_part) == {HW{1'b1}}))
  else $error("first line of a packet not from a refill after the last fence.i");

  assert property (@(posedge clk) disable iff (rst)
                   check_hi |-> hi_fresh && ((same | lo_part) == {HW{1'b1}}))
  else $error("second line of a packet not from a refill after the last fence.i");

endmodule

bind dmi_icache dmi_fencei_checker u_fencei_checker (.*);

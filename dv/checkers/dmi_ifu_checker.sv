// Port rules and test-plan cover points of the IFU top level.
`include "dmi_defs.vh"

module dmi_ifu_checker #(
    parameter int FTQ_IDX_W = 6
) (
    input logic clk,
    input logic rst,

    input logic s_redirect_valid,
    input logic s_redirect_ready,
    input logic [FTQ_IDX_W-1:0] s_redirect_idx,
    input logic [`DMI_HW_IDX_W-1:0] s_redirect_offset,
    input logic s_commit_valid,
    input logic s_commit_ready,
    input logic [FTQ_IDX_W-1:0] s_commit_idx,
    input logic s_fence_valid,
    input logic s_fence_ready,
    input logic [`DMI_FENCE_W-1:0] s_fence_kind,

    input logic m_dec_valid,
    input logic m_dec_ready,
    input logic [`DMI_LANES-1:0] m_dec_lane_valid,
    input logic [`DMI_LANES*FTQ_IDX_W-1:0] m_dec_ftq_idx,
    input logic [`DMI_LANES*`DMI_HW_IDX_W-1:0] m_dec_offset,
    input logic [`DMI_LANES-1:0] m_dec_rvc,
    input logic [`DMI_LANES*`DMI_FAULT_W-1:0] m_dec_fault,
    input logic [`DMI_LANES-1:0] m_dec_fault_upper,

    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [`DMI_AXI_ID_W-1:0] m_axi_arid,
    input logic [`DMI_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [3:0] m_axi_arcache,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [1:0] m_axi_rresp,

    input logic m_tlb_req_valid,
    input logic m_tlb_req_ready,
    input logic [`DMI_VPN_W-1:0] m_tlb_req_vpn,
    input logic m_tlb_resp_valid,
    input logic [`DMI_FAULT_W-1:0] m_tlb_resp_fault,

    input logic s_reg_req_valid,
    input logic s_reg_req_ready,
    input logic s_reg_resp_valid,

    input logic bp_p2_valid,
    input logic bp_ras_drop,
    input logic dl_pdr_valid,
    input logic ftq_pdr_ready,
    input logic ic_miss_parked
);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_redirect_ready && !s_commit_ready &&
                   !s_fence_ready && !s_reg_req_ready && !m_dec_valid && !m_axi_arvalid &&
                   !m_tlb_req_valid && !s_reg_resp_valid);

  // AXI READ ADDRESS HELD UNTIL TAKEN
  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable(m_axi_arid) && $stable(m_axi_araddr) && $stable(m_axi_arcache));

  // L2 TLB REQUEST HELD UNTIL TAKEN
  a_tlb_req_held :
  assert property (@(posedge clk) disable iff (rst)
                   m_tlb_req_valid && !m_tlb_req_ready |=> m_tlb_req_valid &&
                   $stable(m_tlb_req_vpn));

  // DECODE LANES CONTIGUOUS FROM LANE 0
  a_dec_lanes :
  assert property (@(posedge clk) disable iff (rst)
                   m_dec_valid |-> m_dec_lane_valid[0] &&
                   ((m_dec_lane_valid & (m_dec_lane_valid + 1'b1)) == '0));

  // REGISTER RESPONSE ONE CYCLE AFTER EACH ACCESS
  a_reg_resp :
  assert property (@(posedge clk) disable iff (rst)
                   s_reg_req_valid && s_reg_req_ready |=> s_reg_resp_valid);

  // LIVE REDIRECTS
  // Every delivered instruction gets a number in delivery order. A redirect drops the
  // instructions numbered after the one it names, so an older one stays live for the next
  // redirect. A commit drops its entry, and a bundle taken beside a redirect is old path.
  localparam int FTQ_ENTRIES = 1 << FTQ_IDX_W;
  localparam int OFFSETS = 1 << `DMI_HW_IDX_W;

  wire redirect_fire = s_redirect_valid && s_redirect_ready;
  wire commit_fire = s_commit_valid && s_commit_ready;
  wire bundle_fire = m_dec_valid && m_dec_ready && !redirect_fire;

  logic [OFFSETS-1:0] live_reg[FTQ_ENTRIES];
  longint unsigned order_reg[FTQ_ENTRIES][OFFSETS];
  longint unsigned order_next_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int entry = 0; entry < FTQ_ENTRIES; entry++) live_reg[entry] <= '0;
      order_next_reg <= 0;
    end else begin
      logic [OFFSETS-1:0] live[FTQ_ENTRIES];
      longint unsigned named;
      longint unsigned order;
      int unsigned entry;
      int unsigned offset;
      live = live_reg;
      if (commit_fire) live[s_commit_idx] = '0;

      if (redirect_fire) begin
        named = order_reg[s_redirect_idx][s_redirect_offset];
        for (int e = 0; e < FTQ_ENTRIES; e++)
          for (int o = 0; o < OFFSETS; o++)
            if (order_reg[e][o] > named) live[e][o] = 1'b0;
      end

      order = order_next_reg;
      if (bundle_fire)
        for (int lane = 0; lane < `DMI_LANES; lane++)
          if (m_dec_lane_valid[lane]) begin
            entry = m_dec_ftq_idx[lane*FTQ_IDX_W+:FTQ_IDX_W];
            offset = m_dec_offset[lane*`DMI_HW_IDX_W+:`DMI_HW_IDX_W];
            live[entry][offset] = 1'b1;
            order_reg[entry][offset] <= order;
            order++;
          end
      live_reg <= live;
      order_next_reg <= order;
    end
  end

  a_redirect_live :
  assert property (@(posedge clk) disable iff (rst)
                   redirect_fire |-> live_reg[s_redirect_idx][s_redirect_offset]);

  // TEST-PLAN COVER POINTS
  logic [`DMI_LANES-1:0] lane_fault;
  always_comb begin
    for (int lane = 0; lane < `DMI_LANES; lane++) begin
      lane_fault[lane] = m_dec_lane_valid[lane] &&
          (m_dec_fault[lane*`DMI_FAULT_W+:`DMI_FAULT_W] != `DMI_FAULT_NONE);
    end
  end

  c_redirect_with_beat :
  cover property (@(posedge clk) disable iff (rst)
                  s_redirect_valid && s_redirect_ready && m_axi_rvalid);
  c_redirect_waits :
  cover property (@(posedge clk) disable iff (rst) s_redirect_valid && !s_redirect_ready);
  c_commit_with_redirect :
  cover property (@(posedge clk) disable iff (rst)
                  s_redirect_valid && s_redirect_ready && s_commit_valid && s_commit_ready);
  c_fence_i_with_miss :
  cover property (@(posedge clk) disable iff (rst)
                  s_fence_valid && s_fence_ready && (s_fence_kind == `DMI_FENCE_I) &&
                  ic_miss_parked);
  c_full_bundle :
  cover property (@(posedge clk) disable iff (rst)
                  m_dec_valid && m_dec_ready && (&m_dec_lane_valid));
  c_rvc_lane :
  cover property (@(posedge clk) disable iff (rst)
                  m_dec_valid && m_dec_ready && |(m_dec_rvc & m_dec_lane_valid));
  c_fault_lane :
  cover property (@(posedge clk) disable iff (rst) m_dec_valid && m_dec_ready && |lane_fault);
  c_fault_upper :
  cover property (@(posedge clk) disable iff (rst)
                  m_dec_valid && m_dec_ready && |(lane_fault & m_dec_fault_upper));
  c_decode_stall :
  cover property (@(posedge clk) disable iff (rst) m_dec_valid && !m_dec_ready);
  c_axi_error :
  cover property (@(posedge clk) disable iff (rst)
                  m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  c_uncached_ar :
  cover property (@(posedge clk) disable iff (rst)
                  m_axi_arvalid && m_axi_arready && (m_axi_arcache == `DMI_AXI_CACHE_NC));
  c_tlb_fault :
  cover property (@(posedge clk) disable iff (rst)
                  m_tlb_resp_valid && (m_tlb_resp_fault != `DMI_FAULT_NONE));
  c_p2_override :
  cover property (@(posedge clk) disable iff (rst) bp_p2_valid);
  c_predecode_correction :
  cover property (@(posedge clk) disable iff (rst) dl_pdr_valid && ftq_pdr_ready);
  c_ras_drop :
  cover property (@(posedge clk) disable iff (rst) bp_ras_drop);

endmodule

bind dmi_ifu dmi_ifu_checker #(.FTQ_IDX_W(FTQ_IDX_W)) u_ifu_checker (.*);

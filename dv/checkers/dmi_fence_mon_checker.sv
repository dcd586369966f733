// Assertions on the fence port, the register port and the control outputs.
`include "dmi_defs.vh"

module dmi_fence_mon_checker #(
    parameter VARIANT = 0
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_fence_valid,
    input logic                       s_fence_ready,
    input logic                       fn_fencei,
    input logic                       fn_sfence_valid,
    input logic                       fn_satp_change,
    input logic                       fn_flush,
    input logic                       s_reg_req_valid,
    input logic                       s_reg_req_ready,
    input logic                       s_reg_req_write,
    input logic [`DMI_REG_ADDR_W-1:0] s_reg_req_addr,
    input logic                       s_reg_resp_valid,
    input logic [`DMI_REG_DATA_W-1:0] s_reg_resp_rdata,
    input logic                       s_reg_resp_error,
    input logic                       ctrl_hint_enable,
    input logic [    `DMI_LEAD_W-1:0] ctrl_lead_init,
    input logic [    `DMI_LEAD_W-1:0] ctrl_lead_min,
    input logic [    `DMI_LEAD_W-1:0] ctrl_lead_max
);

  wire reg_accept = s_reg_req_valid && s_reg_req_ready;

  // RESET
  logic reset_edge_reg = 1'b0;
  always_ff @(posedge clk) reset_edge_reg <= rst;

  a_reset_quiet :
  assert property (@(posedge clk) rst && reset_edge_reg |-> !s_reg_resp_valid);
  a_ready_after_reset :
  assert property (@(posedge clk) !rst |-> s_fence_ready && s_reg_req_ready);

  // FENCE PORT
  a_flush_from_fence :
  assert property (@(posedge clk) fn_flush |-> s_fence_valid && s_fence_ready);
  a_flush_kind :
  assert property (@(posedge clk) fn_flush |-> fn_fencei != fn_sfence_valid);
  a_kind_flushes :
  assert property (@(posedge clk) fn_fencei || fn_sfence_valid |-> fn_flush);

  // REGISTER PORT
  a_resp_after_req :
  assert property (@(posedge clk) disable iff (rst) reg_accept |=> s_reg_resp_valid);
  a_resp_only_after_req :
  assert property (@(posedge clk) disable iff (rst) !reg_accept |=> !s_reg_resp_valid);
  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (rst)
      reg_accept && s_reg_req_write |=> s_reg_resp_rdata == '0);
  a_status_read_only :
  assert property (@(posedge clk) disable iff (rst)
      reg_accept && s_reg_req_write && s_reg_req_addr == `DMI_REG_STATUS |=> s_reg_resp_error);
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (rst)
      s_reg_resp_valid && s_reg_resp_error |-> s_reg_resp_rdata == '0);

  // CONTROL OUTPUTS
  a_lead_limit :
  assert property (@(posedge clk) disable iff (rst)
      ctrl_lead_init <= 6'd32 && ctrl_lead_min <= 6'd32 && ctrl_lead_max <= 6'd32);
  a_hint_variant :
  assert property (@(posedge clk) disable iff (rst) VARIANT == 0 |-> !ctrl_hint_enable);

endmodule

bind dmi_fence_mon dmi_fence_mon_checker #(.VARIANT(VARIANT)) u_fence_mon_checker (.*);

// Redirect handoff of the FTQ in the same cycle, bound into dmi_ftq in simulation.
`include "dmi_defs.vh"

module dmi_ftq_latency_checker #(
    parameter int FTQ_IDX_W = 6
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 s_redirect_valid,
    input logic                 s_redirect_ready,
    input logic [`DMI_VA_W-1:0] s_redirect_target,
    input logic [  FTQ_IDX_W:0] redirect_ptr,
    input logic                 ftq_f0_valid,
    input logic                 ftq_f0_redirect,
    input logic [  FTQ_IDX_W:0] ftq_f0_ptr,
    input logic [`DMI_VA_W-1:0] ftq_f0_start,
    input logic                 ftq_flush_all
);

  // A redirect transfers with valid and ready, and names a live entry
  a_f0_same_cycle :
  assert property (@(posedge clk) disable iff (rst)
    s_redirect_valid && s_redirect_ready |->
      ftq_f0_valid && ftq_f0_redirect && ftq_f0_start == s_redirect_target &&
      ftq_f0_ptr == redirect_ptr + 1'b1 && ftq_flush_all);

  c_f0_same_cycle :
  cover property (@(posedge clk) disable iff (rst)
    s_redirect_valid && s_redirect_ready && ftq_f0_redirect);

endmodule

bind dmi_ftq dmi_ftq_latency_checker #(.FTQ_IDX_W(FTQ_IDX_W)) u_latency_checker (.*);

// Test-plan cover points seen at the ITLB.
`include "dmi_defs.vh"

module dmi_itlb_cover (
    input logic clk,
    input logic rst,
    input logic fn_sfence_valid,
    input logic fn_satp_change,
    input logic m_tlb_req_valid,
    input logic m_tlb_req_ready,
    input logic m_tlb_resp_valid
);

  // WALK IN FLIGHT
  logic walk_out_reg;
  always_ff @(posedge clk) begin
    if (rst || m_tlb_resp_valid) begin
      walk_out_reg <= 1'b0;
    end else if (m_tlb_req_valid && m_tlb_req_ready) begin
      walk_out_reg <= 1'b1;
    end
  end

  c_sfence_with_walk :
  cover property (@(posedge clk) disable iff (rst)
                  fn_sfence_valid && (walk_out_reg || m_tlb_req_valid));
  c_satp_change_with_walk :
  cover property (@(posedge clk) disable iff (rst)
                  fn_satp_change && (walk_out_reg || m_tlb_req_valid));

endmodule

bind dmi_itlb dmi_itlb_cover u_itlb_cover (.*);

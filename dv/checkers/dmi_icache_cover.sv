// Test-plan cover points seen at the L1I.
module dmi_icache_cover (
    input logic clk,
    input logic rst,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic ftq_f0_valid,
    input logic ftq_f0_redirect
);

  c_rready_low :
  cover property (@(posedge clk) disable iff (rst) m_axi_rvalid && !m_axi_rready);
  c_redirect_beat_held :
  cover property (@(posedge clk) disable iff (rst)
                  ftq_f0_valid && ftq_f0_redirect && m_axi_rvalid && !m_axi_rready);

endmodule

bind dmi_icache dmi_icache_cover u_icache_cover (.*);

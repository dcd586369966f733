// Predecode corrections taken by the FTQ, seen at the delivery ports.
package tb_pdr_pkg;

  // Values of the cycle that ends at the next rising edge, sampled at the falling edge
  bit accepted = 0;
  bit offered = 0;  // also refused by the FTQ
  int ptr = 0;  // with its wrap bit
  longint unsigned target = 0;
  bit ibuf_empty = 0;

endpackage

module tb_pdr_tap #(
    parameter int FTQ_IDX_W = 6
) (
    input logic clk,
    input logic rst,
    input logic dl_pdr_valid,
    input logic ftq_pdr_ready,
    input logic [FTQ_IDX_W:0] dl_pdr_ptr,
    input logic [63:0] dl_pdr_target,
    input logic dl_ibuf_empty
);

  always @(negedge clk) begin
    tb_pdr_pkg::accepted = !rst && dl_pdr_valid && ftq_pdr_ready;
    tb_pdr_pkg::offered = !rst && dl_pdr_valid;
    tb_pdr_pkg::ptr = int'(dl_pdr_ptr);
    tb_pdr_pkg::target = dl_pdr_target;
    tb_pdr_pkg::ibuf_empty = dl_ibuf_empty;
  end

endmodule

`ifndef TB_SELFTEST
bind dmi_deliver tb_pdr_tap #(.FTQ_IDX_W(FTQ_IDX_W)) u_pdr_tap (.*);
`endif

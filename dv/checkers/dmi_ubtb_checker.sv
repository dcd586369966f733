// Micro BTB properties.
module dmi_ubtb_checker #(
    parameter ENTRIES = 64
) (
    input logic               clk,
    input logic               rst,
    input logic [ENTRIES-1:0] lookup_match,
    input logic               upd_allocate,
    input logic               upd_hit
);

  // ONE ENTRY PER TAG
  assert property (@(posedge clk) disable iff (rst) $onehot0(lookup_match));
  assert property (@(posedge clk) disable iff (rst) upd_allocate |-> !upd_hit);

endmodule

bind dmi_ubtb dmi_ubtb_checker #(
    .ENTRIES(ENTRIES)
) u_ubtb_checker (
    .clk         (clk),
    .rst         (rst),
    .lookup_match(lookup_match),
    .upd_allocate(upd_allocate),
    .upd_hit     (upd_hit)
);

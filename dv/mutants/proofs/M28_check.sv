// The value that an abandon or the registered flush leaves in park_own_reg is never read.
module m28_check (
    input logic clk,
    input logic rst,
    input logic abandon,
    input logic flush_all_reg,
    input logic f2_park,
    input logic park_active_reg
);
  logic started = 1'b0;
  logic from_clear = 1'b0;  // park_own_reg still holds the value of the clear

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      from_clear <= 1'b0;
    end else if (abandon || flush_all_reg) begin
      from_clear <= 1'b1;
    end else if (f2_park) begin
      from_clear <= 1'b0;
    end
  end

  // The mask is read only while a block is parked, by the wake test and by the abandon
  // conversion in the miss unit, and both are gated by park_active_reg.
  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assert (!(from_clear && park_active_reg));
    end
  end
endmodule

bind dmi_ic_park m28_check u_m28_check (.*);

// The value that reset leaves in req_stale_reg is never read.
module m09_check (
    input logic clk,
    input logic rst,
    input logic start,
    input logic busy,
    input logic flush,
    input logic resp_take,
    input logic req_valid_reg,
    input logic req_wait_reg
);
  logic started = 1'b0;
  logic from_reset = 1'b0;  // req_stale_reg still holds its reset value

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      from_reset <= 1'b1;
    end else if (start || (busy && flush)) begin
      from_reset <= 1'b0;
    end
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assert (!(from_reset && resp_take));
      assert (!(from_reset && (req_valid_reg || req_wait_reg)));
    end
  end
endmodule

bind dmi_itlb m09_check u_m09_check (.*);

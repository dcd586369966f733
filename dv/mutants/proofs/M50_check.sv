// The value that reset leaves in reclaim_reg is read only in the first two cycles after reset.
// In the first, rec_avail chooses an MSHR only for a lookup that allocates, and no lookup fires.
module m50_miss_check (
    input logic clk,
    input logic rst,
    input logic lk_fire
);
  logic started = 1'b0;
  logic after_reset = 1'b0;  // first cycle after a reset cycle

  always_ff @(posedge clk) begin
    started <= 1'b1;
    after_reset <= rst;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else if (!rst && after_reset) begin
      assert (!lk_fire);
    end
  end
endmodule

// In both cycles the value reaches only any_freed, which the park reads through
// park_seen_free_reg while a block is parked. A park start clears that register, so
// no block may be parked in either cycle.
module m50_park_check (
    input logic clk,
    input logic rst,
    input logic park_active_reg
);
  logic started = 1'b0;
  logic [1:0] after_reset = 2'b00;  // first and second cycle after a reset cycle

  always_ff @(posedge clk) begin
    started <= 1'b1;
    after_reset <= {after_reset[0] && !rst, rst};
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else if (!rst && (after_reset != 2'b00)) begin
      assert (!park_active_reg);
    end
  end
endmodule

bind dmi_miss m50_miss_check u_m50_miss_check (.*);
bind dmi_ic_park m50_park_check u_m50_park_check (.*);

// Occupancy and liveness invariants of the return stack.
module dmi_ras_checker #(
    parameter NODE_W = 5
) (
    input logic            clk,
    input logic            rst,
    input logic [NODE_W:0] top_reg,
    input logic            top_live_reg,
    input logic [NODE_W:0] wptr_reg,
    input logic [NODE_W:0] bptr_reg,
    input logic            spec_valid,
    input logic            restore_valid,
    input logic            do_push,
    input logic            full,
    input logic            cancel,
    input logic            drop
);

  wire [NODE_W:0] occupancy = wptr_reg - bptr_reg;
  wire [NODE_W:0] top_distance = top_reg - bptr_reg;

  // LIVE WINDOW
  assert property (@(posedge clk) disable iff (rst) occupancy <= (1 << NODE_W));
  assert property (@(posedge clk) disable iff (rst) top_live_reg |-> top_distance < occupancy);

  // PUSH AND DROP
  assert property (@(posedge clk) disable iff (rst) drop |-> do_push && full && !cancel);
  assert property (@(posedge clk) disable iff (rst) do_push && !full && !cancel |=> wptr_reg == $past(
      wptr_reg
  ) + 1'b1 || $past(
      restore_valid
  ));
  assert property (@(posedge clk) disable iff (rst) !(spec_valid && restore_valid));

endmodule

bind dmi_ras dmi_ras_checker #(
    .NODE_W(NODE_W)
) u_ras_checker (
    .clk          (clk),
    .rst          (rst),
    .top_reg      (top_reg),
    .top_live_reg (top_live_reg),
    .wptr_reg     (wptr_reg),
    .bptr_reg     (bptr_reg),
    .spec_valid   (spec_valid),
    .restore_valid(restore_valid),
    .do_push      (do_push),
    .full         (full),
    .cancel       (cancel),
    .drop         (drop)
);

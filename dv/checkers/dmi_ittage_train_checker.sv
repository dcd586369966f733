// Write queue properties of the ITTAGE training unit.
module dmi_ittage_train_checker #(
    parameter TABLES = 5,
    parameter QUEUE_DEPTH = 4,
    parameter QUEUE_W = 2
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          stage_valid,
    input logic                          ready,
    input logic [            TABLES-1:0] wr_valid,
    input logic [            TABLES-1:0] wr_ready,
    input logic [TABLES*(QUEUE_W+1)-1:0] count,
    input logic [    TABLES*QUEUE_W-1:0] head,
    input logic [    TABLES*QUEUE_W-1:0] tail,
    input logic [            TABLES-1:0] push,
    input logic [            TABLES-1:0] pop
);

  wire [QUEUE_W:0] stage = {{QUEUE_W{1'b0}}, stage_valid};

  genvar queue;
  generate
    for (queue = 0; queue < TABLES; queue = queue + 1) begin : g_queue
      wire [  QUEUE_W:0] queue_count = count[queue*(QUEUE_W+1)+:QUEUE_W+1];
      wire [QUEUE_W-1:0] queue_head = head[queue*QUEUE_W+:QUEUE_W];
      wire [QUEUE_W-1:0] queue_tail = tail[queue*QUEUE_W+:QUEUE_W];

      // BOUNDS
      assert property (@(posedge clk) disable iff (rst) queue_count + stage <= QUEUE_DEPTH);
      assert property (@(posedge clk) disable iff (rst)
                       queue_tail == queue_head + queue_count[QUEUE_W-1:0]);
      assert property (@(posedge clk) disable iff (rst)
                       push[queue] && !pop[queue] |-> queue_count < QUEUE_DEPTH);
      assert property (@(posedge clk) disable iff (rst) (queue_count == QUEUE_DEPTH) |-> !ready);

      // A WRITE WAITS, NEVER DROPS
      assert property (@(posedge clk) disable iff (rst)
                       wr_valid[queue] == (queue_count != {(QUEUE_W + 1) {1'b0}}));
      assert property (@(posedge clk) disable iff (rst)
                       wr_valid[queue] && !wr_ready[queue] |=> wr_valid[queue]);
    end
  endgenerate

endmodule

bind dmi_ittage_train dmi_ittage_train_checker #(
    .TABLES     (TABLES),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QUEUE_W    (QUEUE_W)
) u_ittage_train_checker (
    .clk(clk),
    .rst(rst),
    .stage_valid(stage_valid),
    .ready(ready),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .count({
      g_queue[4].count_reg,
      g_queue[3].count_reg,
      g_queue[2].count_reg,
      g_queue[1].count_reg,
      g_queue[0].count_reg
    }),
    .head({
      g_queue[4].head_reg,
      g_queue[3].head_reg,
      g_queue[2].head_reg,
      g_queue[1].head_reg,
      g_queue[0].head_reg
    }),
    .tail({
      g_queue[4].tail_reg,
      g_queue[3].tail_reg,
      g_queue[2].tail_reg,
      g_queue[1].tail_reg,
      g_queue[0].tail_reg
    }),
    .push({g_queue[4].push, g_queue[3].push, g_queue[2].push, g_queue[1].push, g_queue[0].push}),
    .pop({g_queue[4].pop, g_queue[3].pop, g_queue[2].pop, g_queue[1].pop, g_queue[0].pop})
);

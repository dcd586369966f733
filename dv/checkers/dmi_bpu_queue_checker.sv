// Every queued table update is written exactly once and in order.
module dmi_bpu_queue_checker #(
    parameter WIDTH   = 48,
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2
) (
    input logic             clk,
    input logic             rst,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             head_valid,
    input logic             head_ready,
    input logic [WIDTH-1:0] head_data,
    input logic [DEPTH_W:0] count
);

  // SHADOW QUEUE
  logic [WIDTH-1:0] shadow[$];
  wire pop = head_valid && head_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow.delete();
    end else begin
      assert (shadow.size() == int'(count))
      else $error("update queue count %0d, %0d updates pending", count, shadow.size());
      if (pop) begin
        assert (shadow.size() > 0 && shadow[0] == head_data)
        else $error("table update written without a matching queued update");
        if (shadow.size() > 0) void'(shadow.pop_front());
      end
      if (push) shadow.push_back(push_data);
    end
  end

  // COUNT
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);
  assert property (@(posedge clk) disable iff (rst) head_valid == (count != 0));
  assert property (@(posedge clk) disable iff (rst) count == DEPTH && !pop |-> !push);

endmodule

bind dmi_bpu_queue dmi_bpu_queue_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .DEPTH_W(DEPTH_W)
) u_queue_checker (
    .clk       (clk),
    .rst       (rst),
    .push      (accept_push),
    .push_data (push_data),
    .head_valid(head_valid),
    .head_ready(head_ready),
    .head_data (head_data),
    .count     (count)
);

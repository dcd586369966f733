// Update queue of one predictor table, written in commit order, that drops repeated updates.
module dmi_bpu_queue #(
    parameter WIDTH   = 48,
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2
) (
    input wire clk,
    input wire rst,

    // PUSH
    input wire             push,
    input wire [WIDTH-1:0] push_data,

    // HEAD
    output wire             head_valid,
    input  wire             head_ready,
    input  wire             head_kept,   // a leaving head is written, not lost to the sweep
    output wire [WIDTH-1:0] head_data,

    output wire [DEPTH_W:0] count
);

  reg  [  WIDTH-1:0] entry_reg                                                          [0:DEPTH-1];
  reg  [DEPTH_W-1:0] head_reg;
  reg  [DEPTH_W-1:0] tail_reg;
  reg  [  DEPTH_W:0] count_reg;
  wire               pop = head_valid && head_ready;

  // REPEATED UPDATES
  // Commits of a block predicted before the previous update of the same row
  // landed form that update again from the same stale snapshot. An update
  // equal to the one just before it (the newest queued, or the last written
  // when the queue is empty) is dropped, because a lookup of the same row
  // blocks the bank in every cycle of a tight loop.
  reg  [  WIDTH-1:0] last_reg;
  reg                last_valid_reg;
  wire [DEPTH_W-1:0] newest_index = tail_reg - 1'b1;
  wire               queued = count_reg != {(DEPTH_W + 1) {1'b0}};
  wire [  WIDTH-1:0] previous = queued ? entry_reg[newest_index] : last_reg;
  wire               previous_valid = queued || last_valid_reg;
  wire               accept_push = push && !(previous_valid && (previous == push_data));

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else if (pop) begin
      last_valid_reg <= head_kept;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      last_reg <= head_data;
    end
  end

  assign head_valid = count_reg != {(DEPTH_W + 1) {1'b0}};
  assign head_data  = entry_reg[head_reg];
  assign count      = count_reg;

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {DEPTH_W{1'b0}};
      tail_reg  <= {DEPTH_W{1'b0}};
      count_reg <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      if (accept_push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + {{DEPTH_W{1'b0}}, accept_push} - {{DEPTH_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (accept_push) begin
      entry_reg[tail_reg] <= push_data;
    end
  end

endmodule

// L2 hint queue that drops the newest line when full.
module dmi_pf_hint #(
    parameter LINE_W  = 50,
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2
) (
    input wire clk,
    input wire rst,
    input wire clear,

    input  wire              push,
    input  wire [LINE_W-1:0] push_line,
    output wire              dropped,

    output wire              m_hint_valid,
    input  wire              m_hint_ready,
    output wire [LINE_W-1:0] m_hint_line
);

  reg [LINE_W-1:0] line_mem[0:DEPTH-1];
  reg [DEPTH_W:0] head_reg;
  reg [DEPTH_W:0] head_next;
  reg [DEPTH_W:0] tail_reg;
  reg [DEPTH_W:0] tail_next;

  wire [DEPTH_W:0] count = tail_reg - head_reg;
  wire full = count == DEPTH;
  wire not_empty = count != {(DEPTH_W + 1) {1'b0}};
  wire pop = not_empty && m_hint_ready;
  wire write = push && !full;

  always @(*) begin
    head_next = pop ? head_reg + 1'b1 : head_reg;
    tail_next = write ? tail_reg + 1'b1 : tail_reg;
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      head_reg <= {(DEPTH_W + 1) {1'b0}};
      tail_reg <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      head_reg <= head_next;
      tail_reg <= tail_next;
    end
  end

  always @(posedge clk) begin
    if (write) begin
      line_mem[tail_reg[DEPTH_W-1:0]] <= push_line;
    end
  end

  assign dropped = push && full;
  assign m_hint_valid = not_empty;
  assign m_hint_line = line_mem[head_reg[DEPTH_W-1:0]];

endmodule

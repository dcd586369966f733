// L2 hint queue that drops the newest line when full.
module dmi_pf_hint #(
    parameter LINE_W  = 50,
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2
) (
    input wire clk,
    input wire rst,
    input wire clear,
    input wire enable,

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
  reg presented_reg;  // head shown and not yet taken

  wire [DEPTH_W:0] count = tail_reg - head_reg;
  wire full = count == DEPTH;
  wire not_empty = count != {(DEPTH_W + 1) {1'b0}};
  wire hint_valid = not_empty && (enable || presented_reg);
  wire pop = hint_valid && m_hint_ready;
  wire write = push && enable && !full;

  // DISABLED QUEUE
  // With the port disabled only a hint already presented is kept, so that
  // valid never drops before ready. Every line behind it is dropped.
  always @(*) begin
    head_next = pop ? head_reg + 1'b1 : head_reg;
    tail_next = write ? tail_reg + 1'b1 : tail_reg;
    if (!enable) begin
      tail_next = (hint_valid && !pop) ? head_reg + 1'b1 : head_next;
    end
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      head_reg      <= {(DEPTH_W + 1) {1'b0}};
      tail_reg      <= {(DEPTH_W + 1) {1'b0}};
      presented_reg <= 1'b0;
    end else begin
      head_reg      <= head_next;
      tail_reg      <= tail_next;
      presented_reg <= hint_valid && !m_hint_ready;
    end
  end

  always @(posedge clk) begin
    if (write) begin
      line_mem[tail_reg[DEPTH_W-1:0]] <= push_line;
    end
  end

  assign dropped = push && enable && full;
  assign m_hint_valid = hint_valid;
  assign m_hint_line = line_mem[head_reg[DEPTH_W-1:0]];

endmodule

// 64-bit event counter that software can load.
module dmi_event_counter #(
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             event_pulse,
    input  wire             load,
    input  wire [WIDTH-1:0] load_value,
    output wire [WIDTH-1:0] count
);

  reg [WIDTH-1:0] count_reg;
  reg [WIDTH-1:0] count_next;
  reg event_reg;  // counted one cycle after the event
  // A software write wins over an event counted in the same cycle
  always @(*) begin
    count_next = count_reg;
    if (load) begin
      count_next = load_value;
    end else if (event_reg) begin
      count_next = count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {WIDTH{1'b0}};
      event_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      event_reg <= event_pulse;
    end
  end

  assign count = count_reg;

endmodule

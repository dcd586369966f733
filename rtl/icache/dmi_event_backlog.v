// Backlog that passes several events a cycle to a counter one at a time.
module dmi_event_backlog #(
    parameter IN_W  = 2,
    parameter WIDTH = 4
) (
    input  wire            clk,
    input  wire            rst,
    input  wire [IN_W-1:0] amount,
    output wire            event_pulse
);

  reg  [WIDTH-1:0] backlog_reg;
  reg  [WIDTH-1:0] backlog_next;
  reg              pulse_reg;

  wire [  WIDTH:0] sum = {1'b0, backlog_reg} + {{(WIDTH + 1 - IN_W) {1'b0}}, amount};
  wire             take = sum != {(WIDTH + 1) {1'b0}};
  wire [  WIDTH:0] left = sum - {{WIDTH{1'b0}}, take};

  // Each instance is wide enough never to overflow, which the checker asserts
  always @(*) begin
    backlog_next = left[WIDTH-1:0];
  end

  always @(posedge clk) begin
    if (rst) begin
      backlog_reg <= {WIDTH{1'b0}};
      pulse_reg   <= 1'b0;
    end else begin
      backlog_reg <= backlog_next;
      pulse_reg   <= take;
    end
  end

  assign event_pulse = pulse_reg;

  // The overflow bit is for the checker
  wire unused_overflow = left[WIDTH];

endmodule

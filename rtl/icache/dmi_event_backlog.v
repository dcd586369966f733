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

  // The backlog saturates, which the checker reports as a lost event
  always @(*) begin
    backlog_next = left[WIDTH] ? {WIDTH{1'b1}} : left[WIDTH-1:0];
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

endmodule

// Assertions on an event backlog.
module dmi_event_backlog_checker #(
    parameter WIDTH = 4
) (
    input logic           clk,
    input logic           rst,
    input logic [WIDTH:0] left
);

  // An overflow would lose every event held in the backlog
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !left[WIDTH])
  else $error("event backlog overflow loses events");

endmodule

bind dmi_event_backlog dmi_event_backlog_checker #(.WIDTH(WIDTH)) u_event_backlog_checker (.*);

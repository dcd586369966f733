// Assertions on the occupancy and pointers of the instruction buffer.
module dmi_ibuf_checker (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       in_write,
    input logic [3:0] in_count,
    input logic       space_ok,
    input logic       empty,
    input logic       dec_valid,
    input logic [5:0] head,
    input logic [5:0] tail,
    input logic [6:0] count,
    input logic [3:0] write_count,
    input logic [3:0] read_count
);

  localparam int DEPTH = 48;

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH)
  else $error("buffer holds more than its depth");

  assert property (@(posedge clk) disable iff (rst) head < DEPTH && tail < DEPTH)
  else $error("buffer pointer out of range");

  assert property (@(posedge clk) disable iff (rst)
      ((tail + DEPTH - head) % DEPTH) == (count % DEPTH))
  else $error("buffer count disagrees with its pointers");

  assert property (@(posedge clk) disable iff (rst) read_count <= count)
  else $error("buffer read past its contents");

  assert property (@(posedge clk) disable iff (rst) empty == (count == 0 && !dec_valid))
  else $error("empty flag disagrees with the buffer");

  // WRITES FIT
  assert property (@(posedge clk) disable iff (rst) in_count != 0 |-> space_ok)
  else $error("lanes offered with no room in the buffer");

  assert property (@(posedge clk) disable iff (rst) in_count <= 8)
  else $error("more than eight lanes offered");

  assert property (@(posedge clk) disable iff (rst) in_write |-> space_ok)
  else $error("buffer written with no room past its tail");

  assert property (@(posedge clk) disable iff (rst) in_count != 0 |-> in_write)
  else $error("lanes counted without a write");

  assert property (@(posedge clk) disable iff (rst || flush) 1'b1 |=> count == $past(
      count
  ) + $past(
      write_count
  ) - $past(
      read_count
  ))
  else $error("buffer count lost an entry");

endmodule

bind dmi_ibuf dmi_ibuf_checker u_ibuf_checker (
    .clk        (clk),
    .rst        (rst),
    .flush      (flush),
    .in_write   (in_write),
    .in_count   (in_count),
    .space_ok   (space_ok),
    .empty      (empty),
    .dec_valid  (dec_valid_reg),
    .head       (head_reg),
    .tail       (tail_reg),
    .count      (count_reg),
    .write_count(write_count),
    .read_count (read_count)
);

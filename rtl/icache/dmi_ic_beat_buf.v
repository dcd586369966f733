// Small FIFO of AXI R beats waiting for a refill write cycle.
module dmi_ic_beat_buf #(
    parameter DEPTH   = 4,
    parameter DEPTH_W = 2,
    parameter WIDTH   = 262,
    parameter TAG_W   = 1,
    parameter RESET_W = 1  // top bits of each entry that reset clears
) (
    input wire clk,
    input wire rst,

    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    output wire             full,

    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,

    // TOP BITS OF EVERY WAITING ENTRY
    output reg [      DEPTH-1:0] entry_valid,
    output reg [DEPTH*TAG_W-1:0] entry_tag
);

  reg  [WIDTH-RESET_W-1:0] entry_reg           [0:DEPTH-1];
  reg  [RESET_W-1:0] entry_top_reg              [0:DEPTH-1];
  reg  [DEPTH_W-1:0] rd_idx_reg;
  reg  [DEPTH_W-1:0] wr_idx_reg;
  reg  [  DEPTH_W:0] count_reg;

  wire               do_push = push && !full;
  wire               do_pop = pop && head_valid;

  assign full       = (count_reg == DEPTH);
  assign head_valid = (count_reg != 0);
  assign head_data  = {entry_top_reg[rd_idx_reg], entry_reg[rd_idx_reg]};

  integer k;
  integer slot;
  reg [DEPTH_W-1:0] place;  // entries ahead of entry k

  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      place = k[DEPTH_W-1:0] - rd_idx_reg;
      entry_valid[k] = {1'b0, place} < count_reg;
      entry_tag[k*TAG_W+:TAG_W] = entry_top_reg[k][RESET_W-1-:TAG_W];
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      entry_reg[wr_idx_reg] <= push_data[WIDTH-RESET_W-1:0];
    end
  end

  // The top bits carry the beat's ID and flags, which select MSHR state even
  // while the buffer is empty, so they are reset to keep a netlist started
  // from X known there.
  always @(posedge clk) begin
    if (rst) begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        entry_top_reg[slot] <= {RESET_W{1'b0}};
      end
    end else if (do_push) begin
      entry_top_reg[wr_idx_reg] <= push_data[WIDTH-1-:RESET_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_idx_reg <= {DEPTH_W{1'b0}};
      wr_idx_reg <= {DEPTH_W{1'b0}};
      count_reg  <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_idx_reg <= wr_idx_reg + 1'b1;
      end
      if (do_pop) begin
        rd_idx_reg <= rd_idx_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

endmodule

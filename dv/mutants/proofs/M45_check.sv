// The held way that the mutated line gives the prefetch victim is never read.
// It is set only while the move record is live, which happens only in variant B.
module m45_move_check #(
    parameter VARIANT = 0
) (
    input logic clk,
    input logic rst,
    input logic mv_live
);
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (rst);
    end else if (!rst && (VARIANT == 0)) begin
      assert (!mv_live);
    end
  end
endmodule

// In variant B the prefetch victim reaches only the way of the MSHR that a
// prefetch takes, which fills the buffer: pf_two_unheld is not used there and
// the prefetched mark of a prefetch allocation is cleared. held_lo, held_hi and
// held_pf skip buffer MSHRs, and used_now is read only together with
// marked_reg, so a buffer MSHR must hold no mark.
module m45_mark_check #(
    parameter MSHR_COUNT = 16
) (
    input logic                  clk,
    input logic                  rst,
    input logic [MSHR_COUNT-1:0] to_buffer_reg,
    input logic [MSHR_COUNT-1:0] marked_reg
);
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (rst);
    end else if (!rst) begin
      assert ((to_buffer_reg & marked_reg) == {MSHR_COUNT{1'b0}});
    end
  end
endmodule

// fill_way takes the head MSHR's way only for a write of the L1I arrays, so no
// such write may come from a buffer MSHR.
module m45_fill_check #(
    parameter MSHR_COUNT = 16,
    parameter IDX_W = 4
) (
    input logic                  clk,
    input logic                  rst,
    input logic [MSHR_COUNT-1:0] to_buffer_reg,
    input logic [     IDX_W-1:0] head_id,
    input logic                  mv_go,
    input logic                  fill_data_we,
    input logic                  fill_tag_we,
    input logic                  fill_valid_set
);
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (rst);
    end else if (!rst && (fill_data_we || fill_tag_we || fill_valid_set) && !mv_go) begin
      assert (!to_buffer_reg[head_id]);
    end
  end
endmodule

bind dmi_miss m45_move_check #(.VARIANT(VARIANT)) u_m45_move_check (.*);
bind dmi_miss_alloc m45_mark_check #(.MSHR_COUNT(MSHR_COUNT)) u_m45_mark_check (.*);
bind dmi_miss_beat m45_fill_check #(
    .MSHR_COUNT(MSHR_COUNT),
    .IDX_W(IDX_W)
) u_m45_fill_check (.*);

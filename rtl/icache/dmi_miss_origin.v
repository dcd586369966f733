// Prefetch origin of each MSHR, for the late, used and completion counts.
module dmi_miss_origin #(
    parameter MSHR_COUNT = 16,
    parameter IDX_W = 4
) (
    input wire clk,
    input wire rst,

    input  wire                  lk_fire,
    input  wire [           1:0] own_now,
    input  wire [MSHR_COUNT-1:0] match_lo,
    input  wire [MSHR_COUNT-1:0] match_hi,
    input  wire                  pf_accept,
    input  wire [     IDX_W-1:0] first_free,
    input  wire                  alloc_lo,
    input  wire [     IDX_W-1:0] alloc_lo_idx,
    input  wire                  alloc_hi,
    input  wire [     IDX_W-1:0] alloc_hi_idx,
    input  wire [MSHR_COUNT-1:0] restore,  // merge of a dropped lookup undone
    output reg  [MSHR_COUNT-1:0] origin_reg,
    output reg  [MSHR_COUNT-1:0] untouched_reg,
    output reg  [MSHR_COUNT-1:0] untouched_next
);

  // Origin is set for an MSHR that the engine allocated, so that completions
  // leave out converted demand misses. Untouched clears at the first demand
  // merge and stays clear through a later conversion, so such a line is late
  // once and filled unmarked.
  reg [MSHR_COUNT-1:0] merge_now;
  integer i;

  always @(*) begin
    untouched_next = untouched_reg;
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      merge_now[i] = lk_fire && ((own_now[0] && match_lo[i]) || (own_now[1] && match_hi[i]));
      if (merge_now[i]) begin
        untouched_next[i] = 1'b0;
      end
      if (restore[i]) begin
        untouched_next[i] = 1'b1;
      end
      if (pf_accept && (first_free == i[IDX_W-1:0])) begin
        untouched_next[i] = 1'b1;
      end else if ((alloc_lo && (alloc_lo_idx == i[IDX_W-1:0])) ||
                   (alloc_hi && (alloc_hi_idx == i[IDX_W-1:0]))) begin
        untouched_next[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      origin_reg <= {MSHR_COUNT{1'b0}};
      untouched_reg <= {MSHR_COUNT{1'b0}};
    end else begin
      untouched_reg <= untouched_next;
      for (i = 0; i < MSHR_COUNT; i = i + 1) begin
        if (pf_accept && (first_free == i[IDX_W-1:0])) begin
          origin_reg[i] <= 1'b1;
        end else if ((alloc_lo && (alloc_lo_idx == i[IDX_W-1:0])) ||
                     (alloc_hi && (alloc_hi_idx == i[IDX_W-1:0]))) begin
          origin_reg[i] <= 1'b0;
        end
      end
    end
  end

endmodule

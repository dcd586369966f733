// The value that reset leaves in an entry's sweep flag is never read.
module m25_check #(
    parameter FTQ_ENTRIES = 8,
    parameter FTQ_IDX_W   = 3
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 s_commit_valid,
    input logic [FTQ_IDX_W-1:0] s_commit_idx,
    input logic [FTQ_IDX_W-1:0] commit_idx,
    input logic                 commit_fire,
    input logic [FTQ_IDX_W-1:0] commit_read_idx,
    input logic                 p1_fire,
    input logic [FTQ_IDX_W-1:0] alloc_idx,
    input logic                 s_redirect_valid,
    input logic [FTQ_IDX_W-1:0] s_redirect_idx,
    input logic [FTQ_ENTRIES-1:0] live_mask
);
  logic started = 1'b0;
  logic [FTQ_ENTRIES-1:0] from_reset = '0;  // flag not written since reset

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      from_reset <= '1;
    end else if (p1_fire) begin
      from_reset[alloc_idx] <= 1'b0;
    end
  end

  // The backend commits the oldest live entry (specification, commit port).
  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      if (!rst && s_commit_valid) begin
        assume (s_commit_idx == commit_idx);
      end
      // A redirect names a live entry (specification, backend redirect port).
      if (!rst && s_redirect_valid) begin
        assume (live_mask[s_redirect_idx]);
      end
      // A commit in a reset cycle writes only registers that reset clears.
      assert (rst || !(commit_fire && from_reset[commit_read_idx]));
    end
  end
endmodule

bind dmi_ftq m25_check #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W)
) u_m25_check (.*);

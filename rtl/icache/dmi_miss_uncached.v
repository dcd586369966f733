// Line buffers that hold the two lines of an uncached fetch for the head block.
`include "dmi_defs.vh"

module dmi_miss_uncached #(
    parameter MSHR_COUNT = 16,
    parameter IDX_W = 4,
    parameter LINE_W = 50
) (
    input wire clk,
    input wire rst,
    input wire fencei,

    // BINDING AT THE PROTECTION CHECK
    input wire [       MSHR_COUNT-1:0] check_st,
    input wire [       MSHR_COUNT-1:0] deny,
    input wire [       MSHR_COUNT-1:0] unc_now,
    input wire [       MSHR_COUNT-1:0] slot_reg,
    input wire [MSHR_COUNT*LINE_W-1:0] line_reg,

    // REFILL BEATS
    input wire                       wr_fire,
    input wire                       wr_unc,
    input wire                       wr_stale,
    input wire                       wr_first,
    input wire [          IDX_W-1:0] head_id,
    input wire                       head_err,
    input wire                       fill_half,
    input wire [`DMI_AXI_DATA_W-1:0] fill_data,

    // HEAD BLOCK
    input  wire                          uc_clear,
    input  wire [                   1:0] uc_consume,
    output reg  [                   1:0] uc_pending_reg,
    output reg  [                   1:0] uc_valid_reg,
    output reg  [          2*LINE_W-1:0] uc_line_reg,
    output reg  [4*`DMI_HALF_LINE_W-1:0] uc_data_reg
);

  localparam HALF_W = `DMI_HALF_LINE_W;

  reg     [        1:0] uc_err_reg;
  reg     [2*IDX_W-1:0] uc_owner_reg;
  reg     [        1:0] uc_bind;
  reg     [2*IDX_W-1:0] uc_bind_idx;
  integer               i;
  integer               k;

  always @(*) begin
    uc_bind = 2'b00;
    uc_bind_idx = {2 * IDX_W{1'b0}};
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      if (check_st[i] && !deny[i] && unc_now[i]) begin
        uc_bind[slot_reg[i]] = 1'b1;
        uc_bind_idx[slot_reg[i]*IDX_W+:IDX_W] = i[IDX_W-1:0];
      end
    end
  end

  wire uc_slot = slot_reg[head_id];
  wire uc_write = wr_fire && wr_unc && !wr_stale && uc_pending_reg[uc_slot] &&
      (uc_owner_reg[uc_slot*IDX_W+:IDX_W] == head_id);

  always @(posedge clk) begin
    if (rst) begin
      uc_pending_reg <= 2'b00;
      uc_valid_reg <= 2'b00;
      uc_err_reg <= 2'b00;
      uc_owner_reg <= {2 * IDX_W{1'b0}};
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        if (uc_clear || uc_consume[k] || fencei) begin
          uc_pending_reg[k] <= 1'b0;
          uc_valid_reg[k]   <= 1'b0;
        end else if (uc_bind[k]) begin
          uc_pending_reg[k] <= 1'b1;
          uc_valid_reg[k] <= 1'b0;
          uc_err_reg[k] <= 1'b0;
          uc_owner_reg[k*IDX_W+:IDX_W] <= uc_bind_idx[k*IDX_W+:IDX_W];
        end else if (uc_write && (uc_slot == k[0])) begin
          uc_err_reg[k] <= uc_err_reg[k] || head_err;
          if (!wr_first) begin
            uc_pending_reg[k] <= 1'b0;
            uc_valid_reg[k]   <= !(uc_err_reg[k] || head_err);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      if (uc_bind[k]) begin
        uc_line_reg[k*LINE_W+:LINE_W] <= line_reg[uc_bind_idx[k*IDX_W+:IDX_W]*LINE_W+:LINE_W];
      end
      if (uc_write && (uc_slot == k[0])) begin
        uc_data_reg[(2*k+fill_half)*HALF_W+:HALF_W] <= fill_data;
      end
    end
  end

endmodule

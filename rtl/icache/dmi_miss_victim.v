// Ways held by records in flight and the PLRU victim of each allocation port.
`include "dmi_defs.vh"

module dmi_miss_victim #(
    parameter VARIANT = 0,
    parameter MSHR_COUNT = 16
) (
    input wire clk,
    input wire rst,

    // RECORDS
    input wire [           MSHR_COUNT-1:0] live,
    input wire [           MSHR_COUNT-1:0] stale_reg,
    input wire [           MSHR_COUNT-1:0] uncached_reg,
    input wire [           MSHR_COUNT-1:0] to_buffer_reg,
    input wire [MSHR_COUNT*`DMI_SET_W-1:0] set_reg,
    input wire [MSHR_COUNT*`DMI_WAY_W-1:0] way_reg,
    input wire                             mv_live,
    input wire [           `DMI_SET_W-1:0] mv_set_reg,
    input wire [           `DMI_WAY_W-1:0] mv_way_reg,

    // SETS LOOKED UP
    input wire [2*`DMI_SET_W-1:0] lk_set,
    input wire [  `DMI_SET_W-1:0] pf_set,

    // HELD WAYS AND VICTIMS
    output reg  [ `DMI_WAYS-1:0] held_lo,
    output reg  [ `DMI_WAYS-1:0] held_hi,
    output wire                  pf_two_unheld,
    output wire                  pf_one_unheld,
    output wire [`DMI_WAY_W-1:0] victim_lo,
    output wire [`DMI_WAY_W-1:0] victim_hi,
    output wire [`DMI_WAY_W-1:0] victim_pf,

    // PLRU UPDATES
    input wire                    alloc_lo,
    input wire                    alloc_hi,
    input wire                    mv_start_lo,
    input wire                    mv_start_hi,
    input wire                    mv_start_pend,
    input wire                    pf_accept,
    input wire [             1:0] touch_valid,
    input wire [2*`DMI_SET_W-1:0] touch_set,
    input wire [2*`DMI_WAY_W-1:0] touch_way
);

  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam WAYS = `DMI_WAYS;
  localparam BUFFERED = (VARIANT != 0);

  reg [WAYS-1:0] held_pf;
  integer i;

  // WAYS HELD BY LIVE RECORDS
  // A stale MSHR never writes again, so it holds no way.
  always @(*) begin
    held_lo = {WAYS{1'b0}};
    held_hi = {WAYS{1'b0}};
    held_pf = {WAYS{1'b0}};
    if (mv_live) begin
      if (mv_set_reg == lk_set[0+:SET_W]) begin
        held_lo[mv_way_reg] = 1'b1;
      end
      if (mv_set_reg == lk_set[SET_W+:SET_W]) begin
        held_hi[mv_way_reg] = 1'b1;
      end
      if (mv_set_reg == pf_set) begin
        held_pf[mv_way_reg] = 1'b1;
      end
    end
    for (i = 0; i < MSHR_COUNT; i = i + 1) begin
      if (live[i] && !stale_reg[i] && !uncached_reg[i] && !to_buffer_reg[i]) begin
        if (set_reg[i*SET_W+:SET_W] == lk_set[0+:SET_W]) begin
          held_lo[way_reg[i*WAY_W+:WAY_W]] = 1'b1;
        end
        if (set_reg[i*SET_W+:SET_W] == lk_set[SET_W+:SET_W]) begin
          held_hi[way_reg[i*WAY_W+:WAY_W]] = 1'b1;
        end
        if (set_reg[i*SET_W+:SET_W] == pf_set) begin
          held_pf[way_reg[i*WAY_W+:WAY_W]] = 1'b1;
        end
      end
    end
  end

  // VICTIM CHOICE
  wire [2:0] tree_lo;
  wire [2:0] tree_hi;
  wire [2:0] tree_pf;

  function [WAY_W-1:0] pick;
    input [2:0] tree;
    input [WAYS-1:0] avail;
    reg go_right;
    begin
      go_right = tree[0] ? (avail[2] || avail[3]) : !(avail[0] || avail[1]);
      if (go_right) begin
        pick = (tree[2] ? avail[3] : !avail[2]) ? 2'd3 : 2'd2;
      end else begin
        pick = (tree[1] ? avail[1] : !avail[0]) ? 2'd1 : 2'd0;
      end
    end
  endfunction

  function two_or_more;
    input [WAYS-1:0] avail;
    begin
      two_or_more = (avail[0] && (avail[1] || avail[2] || avail[3])) ||
          (avail[1] && (avail[2] || avail[3])) || (avail[2] && avail[3]);
    end
  endfunction

  assign victim_lo = pick(tree_lo, ~held_lo);
  assign victim_hi = pick(tree_hi, ~held_hi);
  assign victim_pf = pick(tree_pf, ~held_pf);
  assign pf_two_unheld = two_or_more(~held_pf);
  assign pf_one_unheld = !(&held_pf);

  // PLRU
  dmi_ic_plru u_plru (
      .clk(clk),
      .rst(rst),
      .rd_set_a(lk_set[0+:SET_W]),
      .rd_set_b(lk_set[SET_W+:SET_W]),
      .rd_set_c(pf_set),
      .rd_tree_a(tree_lo),
      .rd_tree_b(tree_hi),
      .rd_tree_c(tree_pf),
      .upd_a_valid(alloc_lo || touch_valid[0] || mv_start_lo),
      .upd_a_set(alloc_lo || mv_start_lo ? lk_set[0+:SET_W] : touch_set[0+:SET_W]),
      .upd_a_way(alloc_lo || mv_start_lo ? victim_lo : touch_way[0+:WAY_W]),
      .upd_b_valid(alloc_hi || touch_valid[1] || mv_start_hi || mv_start_pend ||
                   (pf_accept && !BUFFERED)),
      .upd_b_set(alloc_hi || mv_start_hi ? lk_set[SET_W+:SET_W] :
                 touch_valid[1] ? touch_set[SET_W+:SET_W] : pf_set),
      .upd_b_way(alloc_hi || mv_start_hi ? victim_hi :
                 touch_valid[1] ? touch_way[WAY_W+:WAY_W] : victim_pf)
  );

endmodule

// Tree PLRU state of every L1I set, with a victim pick that skips held ways.
`include "dmi_defs.vh"

module dmi_ic_plru (
    input wire clk,
    input wire rst,

    // READ
    input  wire [`DMI_SET_W-1:0] rd_set_a,
    input  wire [`DMI_SET_W-1:0] rd_set_b,
    input  wire [`DMI_SET_W-1:0] rd_set_c,
    output wire [           2:0] rd_tree_a,
    output wire [           2:0] rd_tree_b,
    output wire [           2:0] rd_tree_c,

    // UPDATE
    input wire                  upd_a_valid,
    input wire [`DMI_SET_W-1:0] upd_a_set,
    input wire [`DMI_WAY_W-1:0] upd_a_way,
    input wire                  upd_b_valid,
    input wire [`DMI_SET_W-1:0] upd_b_set,
    input wire [`DMI_WAY_W-1:0] upd_b_way
);

  localparam SETS = 1 << `DMI_SET_W;
  localparam TREE_W = 3;

  reg [SETS*TREE_W-1:0] tree_reg;
  reg [SETS*TREE_W-1:0] tree_next;

  // Bit 0 points the victim at ways 2-3, bit 1 at way 1, bit 2 at way 3
  function [TREE_W-1:0] touch;
    input [TREE_W-1:0] tree;
    input [`DMI_WAY_W-1:0] way;
    begin
      touch = tree;
      touch[0] = ~way[1];
      if (way[1]) begin
        touch[2] = ~way[0];
      end else begin
        touch[1] = ~way[0];
      end
    end
  endfunction

  assign rd_tree_a = tree_reg[rd_set_a*TREE_W+:TREE_W];
  assign rd_tree_b = tree_reg[rd_set_b*TREE_W+:TREE_W];
  assign rd_tree_c = tree_reg[rd_set_c*TREE_W+:TREE_W];

  always @(*) begin
    tree_next = tree_reg;
    if (upd_a_valid) begin
      tree_next[upd_a_set*TREE_W+:TREE_W] = touch(tree_reg[upd_a_set*TREE_W+:TREE_W], upd_a_way);
    end
    if (upd_b_valid) begin
      tree_next[upd_b_set*TREE_W+:TREE_W] = touch(tree_reg[upd_b_set*TREE_W+:TREE_W], upd_b_way);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tree_reg <= {SETS * TREE_W{1'b0}};
    end else begin
      tree_reg <= tree_next;
    end
  end

endmodule

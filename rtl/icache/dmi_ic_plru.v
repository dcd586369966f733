// Tree PLRU state of every L1I set, with updates applied one cycle late.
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

  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam SETS = 1 << SET_W;
  localparam TREE_W = 3;

  reg [SETS*TREE_W-1:0] tree_reg;
  reg [SETS*TREE_W-1:0] tree_next;

  // PENDING UPDATES
  reg                   pend_a_valid_reg;
  reg [      SET_W-1:0] pend_a_set_reg;
  reg [      WAY_W-1:0] pend_a_way_reg;
  reg                   pend_b_valid_reg;
  reg [      SET_W-1:0] pend_b_set_reg;
  reg [      WAY_W-1:0] pend_b_way_reg;

  // Bit 0 points the victim at ways 2-3, bit 1 at way 1, bit 2 at way 3
  function [TREE_W-1:0] touch;
    input [TREE_W-1:0] tree;
    input [WAY_W-1:0] way;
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

  // Two updates to one set in one cycle apply port a first and port b on top
  // of it. Reads apply the pending updates by the same rule, so a lookup sees
  // exactly the tree that an update in the cycle of the allocation would have
  // left.
  function [TREE_W-1:0] settled;
    input [TREE_W-1:0] stored;
    input hit_a;
    input [WAY_W-1:0] way_a;
    input hit_b;
    input [WAY_W-1:0] way_b;
    reg [TREE_W-1:0] after_a;
    begin
      after_a = hit_a ? touch(stored, way_a) : stored;
      settled = hit_b ? touch(after_a, way_b) : after_a;
    end
  endfunction

  wire [2:0] pend_a_hit = {
    pend_a_valid_reg && (pend_a_set_reg == rd_set_c),
    pend_a_valid_reg && (pend_a_set_reg == rd_set_b),
    pend_a_valid_reg && (pend_a_set_reg == rd_set_a)
  };
  wire [2:0] pend_b_hit = {
    pend_b_valid_reg && (pend_b_set_reg == rd_set_c),
    pend_b_valid_reg && (pend_b_set_reg == rd_set_b),
    pend_b_valid_reg && (pend_b_set_reg == rd_set_a)
  };

  assign rd_tree_a = settled(
      tree_reg[rd_set_a*TREE_W+:TREE_W],
      pend_a_hit[0],
      pend_a_way_reg,
      pend_b_hit[0],
      pend_b_way_reg
  );
  assign rd_tree_b = settled(
      tree_reg[rd_set_b*TREE_W+:TREE_W],
      pend_a_hit[1],
      pend_a_way_reg,
      pend_b_hit[1],
      pend_b_way_reg
  );
  assign rd_tree_c = settled(
      tree_reg[rd_set_c*TREE_W+:TREE_W],
      pend_a_hit[2],
      pend_a_way_reg,
      pend_b_hit[2],
      pend_b_way_reg
  );

  // TREE WRITE
  always @(*) begin
    tree_next = tree_reg;
    if (pend_a_valid_reg) begin
      tree_next[pend_a_set_reg*TREE_W+:TREE_W] =
          touch(tree_reg[pend_a_set_reg*TREE_W+:TREE_W], pend_a_way_reg);
    end
    if (pend_b_valid_reg) begin
      tree_next[pend_b_set_reg*TREE_W+:TREE_W] = settled(
          tree_reg[pend_b_set_reg*TREE_W+:TREE_W],
          pend_a_valid_reg && (pend_a_set_reg == pend_b_set_reg),
          pend_a_way_reg,
          1'b1,
          pend_b_way_reg
      );
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tree_reg <= {SETS * TREE_W{1'b0}};
      pend_a_valid_reg <= 1'b0;
      pend_b_valid_reg <= 1'b0;
    end else begin
      tree_reg <= tree_next;
      pend_a_valid_reg <= upd_a_valid;
      pend_b_valid_reg <= upd_b_valid;
    end
  end

  // The set and way are read only while their valid bit is set
  always @(posedge clk) begin
    pend_a_set_reg <= upd_a_set;
    pend_a_way_reg <= upd_a_way;
    pend_b_set_reg <= upd_b_set;
    pend_b_way_reg <= upd_b_way;
  end

endmodule

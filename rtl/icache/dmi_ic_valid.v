// Valid bits of every L1I line, held in flops so that fence.i clears them in one cycle.
`include "dmi_defs.vh"

module dmi_ic_valid (
    input wire clk,
    input wire rst,
    input wire fencei,

    // READ
    input  wire [`DMI_SET_W-1:0] rd_set_a,
    input  wire [`DMI_SET_W-1:0] rd_set_b,
    output wire [ `DMI_WAYS-1:0] rd_valid_a,
    output wire [ `DMI_WAYS-1:0] rd_valid_b,
    input  wire [`DMI_SET_W-1:0] rd_set_c,
    output wire [ `DMI_WAYS-1:0] rd_valid_c,

    // REFILL
    input wire                  clr_en,
    input wire [`DMI_SET_W-1:0] clr_set,
    input wire [`DMI_WAY_W-1:0] clr_way,
    input wire                  set_en,
    input wire [`DMI_SET_W-1:0] set_set,
    input wire [`DMI_WAY_W-1:0] set_way
);

  localparam SET_W = `DMI_SET_W;
  localparam WAY_W = `DMI_WAY_W;
  localparam WAYS = `DMI_WAYS;
  localparam SETS = 1 << SET_W;
  localparam BITS = SETS * WAYS;

  reg [ BITS-1:0] valid_reg;
  reg [ BITS-1:0] valid_next;

  // PENDING REFILL WRITES
  // A refill's clear or set is registered and written into the bit array in
  // the next cycle, so the late beat enable does not fan out to every bit.
  // Every read applies the pending writes of its set, so it sees the bits
  // that an immediate write would have left. fence.i drops them.
  reg             pend_clr_valid_reg;
  reg [SET_W-1:0] pend_clr_set_reg;
  reg [WAY_W-1:0] pend_clr_way_reg;
  reg             pend_set_valid_reg;
  reg [SET_W-1:0] pend_set_set_reg;
  reg [WAY_W-1:0] pend_set_way_reg;

  function [WAYS-1:0] settled;
    input [WAYS-1:0] stored;
    input clr_hit;
    input [WAY_W-1:0] clr_at;
    input set_hit;
    input [WAY_W-1:0] set_at;
    begin
      settled = stored;
      if (clr_hit) begin
        settled[clr_at] = 1'b0;
      end
      if (set_hit) begin
        settled[set_at] = 1'b1;
      end
    end
  endfunction

  wire [2:0] clr_match = {
    pend_clr_valid_reg && (pend_clr_set_reg == rd_set_c),
    pend_clr_valid_reg && (pend_clr_set_reg == rd_set_b),
    pend_clr_valid_reg && (pend_clr_set_reg == rd_set_a)
  };
  wire [2:0] set_match = {
    pend_set_valid_reg && (pend_set_set_reg == rd_set_c),
    pend_set_valid_reg && (pend_set_set_reg == rd_set_b),
    pend_set_valid_reg && (pend_set_set_reg == rd_set_a)
  };

  assign rd_valid_a = settled(
      valid_reg[rd_set_a*WAYS+:WAYS], clr_match[0], pend_clr_way_reg, set_match[0], pend_set_way_reg
  );
  assign rd_valid_b = settled(
      valid_reg[rd_set_b*WAYS+:WAYS], clr_match[1], pend_clr_way_reg, set_match[1], pend_set_way_reg
  );
  assign rd_valid_c = settled(
      valid_reg[rd_set_c*WAYS+:WAYS], clr_match[2], pend_clr_way_reg, set_match[2], pend_set_way_reg
  );

  // BIT WRITE
  // fence.i wins over a refill in the same cycle
  always @(*) begin
    valid_next = valid_reg;
    if (pend_clr_valid_reg) begin
      valid_next[{pend_clr_set_reg, pend_clr_way_reg}] = 1'b0;
    end
    if (pend_set_valid_reg) begin
      valid_next[{pend_set_set_reg, pend_set_way_reg}] = 1'b1;
    end
    if (fencei) begin
      valid_next = {BITS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {BITS{1'b0}};
      pend_clr_valid_reg <= 1'b0;
      pend_set_valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      pend_clr_valid_reg <= clr_en && !fencei;
      pend_set_valid_reg <= set_en && !fencei;
    end
  end

  // The set and way are read only while their valid bit is set
  always @(posedge clk) begin
    pend_clr_set_reg <= clr_set;
    pend_clr_way_reg <= clr_way;
    pend_set_set_reg <= set_set;
    pend_set_way_reg <= set_way;
  end

endmodule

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

  localparam SETS = 1 << `DMI_SET_W;
  localparam BITS = SETS * `DMI_WAYS;

  reg [BITS-1:0] valid_reg;
  reg [BITS-1:0] valid_next;

  assign rd_valid_a = valid_reg[rd_set_a*`DMI_WAYS+:`DMI_WAYS];
  assign rd_valid_b = valid_reg[rd_set_b*`DMI_WAYS+:`DMI_WAYS];
  assign rd_valid_c = valid_reg[rd_set_c*`DMI_WAYS+:`DMI_WAYS];

  // fence.i wins over a refill in the same cycle
  always @(*) begin
    valid_next = valid_reg;
    if (clr_en) begin
      valid_next[{clr_set, clr_way}] = 1'b0;
    end
    if (set_en) begin
      valid_next[{set_set, set_way}] = 1'b1;
    end
    if (fencei) begin
      valid_next = {BITS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {BITS{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

endmodule

// D2 instruction registers and lane data select.
`include "dmi_defs.vh"

module dmi_d2_lanes (
    input wire clk,

    // FROM D1
    input wire                      block_load,
    input wire [17*`DMI_INST_W-1:0] d1_rec_inst,
    input wire [              16:0] d1_rec_rvc,
    input wire [         17*16-1:0] d1_rec_raw,
    input wire [  17*`DMI_VA_W-1:0] d1_rec_pc,

    // LANE SELECT
    input wire [`DMI_LANES*5-1:0] lane_slot,
    input wire [  `DMI_LANES-1:0] lane_is_fault,

    // LANES TO THE BUFFER
    output reg [`DMI_LANES*`DMI_INST_W-1:0] lane_inst,
    output reg [            `DMI_LANES-1:0] lane_rvc,
    output reg [         `DMI_LANES*16-1:0] lane_raw,
    output reg [  `DMI_LANES*`DMI_VA_W-1:0] lane_pc
);

  localparam SLOTS = 17;
  localparam LANES = `DMI_LANES;
  localparam VA_W = `DMI_VA_W;
  localparam INST_W = `DMI_INST_W;

  // INSTRUCTION REGISTERS
  reg [SLOTS*INST_W-1:0] rec_inst_reg;
  reg [       SLOTS-1:0] rec_rvc_reg;
  reg [    SLOTS*16-1:0] rec_raw_reg;
  reg [  SLOTS*VA_W-1:0] rec_pc_reg;

  always @(posedge clk) begin
    if (block_load) begin
      rec_inst_reg <= d1_rec_inst;
      rec_rvc_reg  <= d1_rec_rvc;
      rec_raw_reg  <= d1_rec_raw;
      rec_pc_reg   <= d1_rec_pc;
    end
  end

  // LANE SELECT
  reg [4:0] slot;
  integer lane_index;

  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      slot = lane_slot[5*lane_index+:5];
      lane_inst[INST_W*lane_index+:INST_W] = lane_is_fault[lane_index] ? {INST_W{1'b0}} :
          rec_inst_reg[INST_W*slot+:INST_W];
      lane_rvc[lane_index] = !lane_is_fault[lane_index] && rec_rvc_reg[slot];
      lane_raw[16*lane_index+:16] = lane_is_fault[lane_index] ? 16'd0 : rec_raw_reg[16*slot+:16];
      lane_pc[VA_W*lane_index+:VA_W] = rec_pc_reg[VA_W*slot+:VA_W];
    end
  end

endmodule

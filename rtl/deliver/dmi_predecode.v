// Predecodes the instruction that starts at one parcel.
`include "dmi_defs.vh"

module dmi_predecode (
    input  wire [           31:0] window,       // parcel in 15:0, the next one in 31:16
    input  wire [  `DMI_VA_W-1:0] base,
    input  wire [            5:0] base_offset,  // signed byte offset of the parcel from base
    output wire                   rvc,
    output wire [`DMI_INST_W-1:0] inst,
    output wire [ `DMI_CFI_W-1:0] cfi,
    output wire [  `DMI_VA_W-1:0] target
);

  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam IMM_W = 21;

  // RVC EXPANSION
  wire [15:0] parcel = window[15:0];
  wire [`DMI_INST_W-1:0] expanded;
  wire expand_illegal;

  dmi_rvc_expand u_expand (
      .parcel (parcel),
      .inst   (expanded),
      .illegal(expand_illegal)
  );

  assign rvc  = (parcel[1:0] != 2'b11);
  assign inst = rvc ? expanded : window;

  // LINK REGISTERS
  function automatic is_link;
    input [4:0] register;
    begin
      is_link = (register == 5'd1) || (register == 5'd5);
    end
  endfunction

  function automatic [`DMI_CFI_W-1:0] jalr_type;
    input [4:0] destination;
    input [4:0] source;
    begin
      if (is_link(destination)) begin
        if (is_link(source) && (source != destination)) jalr_type = `DMI_CFI_RETCALL;
        else jalr_type = `DMI_CFI_ICALL;
      end else begin
        if (is_link(source)) jalr_type = `DMI_CFI_RET;
        else jalr_type = `DMI_CFI_IJUMP;
      end
    end
  endfunction

  // FULL-LENGTH CONTROL FLOW
  wire [6:0] opcode = window[6:0];
  wire [2:0] funct3 = window[14:12];
  wire [4:0] rd = window[11:7];
  wire [4:0] rs1 = window[19:15];
  wire full_jal = (opcode == OPC_JAL);
  wire full_jalr = (opcode == OPC_JALR) && (funct3 == 3'b000);
  wire full_branch = (opcode == OPC_BRANCH) && (funct3[2:1] != 2'b01);
  wire [IMM_W-1:0] jal_imm = {window[31], window[19:12], window[20], window[30:21], 1'b0};
  wire [IMM_W-1:0] branch_imm = {
    {8{window[31]}}, window[31], window[7], window[30:25], window[11:8], 1'b0
  };

  // COMPRESSED CONTROL FLOW
  wire c_j = (parcel[1:0] == 2'b01) && (parcel[15:13] == 3'b101);
  wire c_branch = (parcel[1:0] == 2'b01) && (parcel[15:14] == 2'b11);
  wire c_jump_reg = (parcel[1:0] == 2'b10) && (parcel[15:13] == 3'b100) &&
      (parcel[6:2] == 5'd0) && (parcel[11:7] != 5'd0);
  wire [IMM_W-1:0] cj_imm = {
    {10{parcel[12]}},
    parcel[8],
    parcel[10:9],
    parcel[6],
    parcel[7],
    parcel[2],
    parcel[11],
    parcel[5:3],
    1'b0
  };
  wire [IMM_W-1:0] cb_imm = {
    {13{parcel[12]}}, parcel[6:5], parcel[2], parcel[11:10], parcel[4:3], 1'b0
  };

  // TYPE AND TARGET
  reg [`DMI_CFI_W-1:0] cfi_type;
  reg [IMM_W-1:0] offset;

  always @* begin
    cfi_type = `DMI_CFI_NONE;
    offset   = cb_imm;
    if (rvc) begin
      if (c_j) begin
        cfi_type = `DMI_CFI_JUMP;
        offset   = cj_imm;
      end else if (c_branch) begin
        cfi_type = `DMI_CFI_BRANCH;
      end else if (c_jump_reg) begin
        cfi_type = jalr_type(parcel[12] ? 5'd1 : 5'd0, parcel[11:7]);
      end
    end else begin
      if (full_jal) begin
        cfi_type = is_link(rd) ? `DMI_CFI_CALL : `DMI_CFI_JUMP;
        offset   = jal_imm;
      end else if (full_branch) begin
        cfi_type = `DMI_CFI_BRANCH;
        offset   = branch_imm;
      end else if (full_jalr) begin
        cfi_type = jalr_type(rd, rs1);
      end
    end
  end

  assign cfi = cfi_type;
  // The parcel offset is folded into the immediate so that only one carry
  // chain runs across the address.
  wire [IMM_W:0] relative = {offset[IMM_W-1], offset} + {{(IMM_W - 5) {base_offset[5]}}, base_offset};

  assign target = base + {{(`DMI_VA_W - IMM_W - 1) {relative[IMM_W]}}, relative};

  // Illegal parcels are already zero in the expanded word.
  wire unused_illegal = expand_illegal;

endmodule

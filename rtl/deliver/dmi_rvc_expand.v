// Expands one RV64C parcel to its 32-bit instruction.
module dmi_rvc_expand (
    input  wire [15:0] parcel,
    output reg  [31:0] inst,
    output reg         illegal
);

  // BASE OPCODES
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [31:0] INST_EBREAK = 32'h00100073;

  localparam [1:0] QUADRANT_0 = 2'b00;
  localparam [1:0] QUADRANT_1 = 2'b01;
  localparam [1:0] QUADRANT_2 = 2'b10;

  localparam [4:0] REG_ZERO = 5'd0;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_SP = 5'd2;

  // FIELDS
  wire [2:0] funct3 = parcel[15:13];
  wire [4:0] rd_full = parcel[11:7];
  wire [4:0] rs2_full = parcel[6:2];
  wire [4:0] rs1_prime = {2'b01, parcel[9:7]};
  wire [4:0] rs2_prime = {2'b01, parcel[4:2]};
  wire bit12 = parcel[12];

  // IMMEDIATES
  wire [9:0] addi4spn_imm = {parcel[10:7], parcel[12:11], parcel[5], parcel[6], 2'b00};
  wire [7:0] ld_imm = {parcel[6:5], parcel[12:10], 3'b000};
  wire [6:0] lw_imm = {parcel[5], parcel[12:10], parcel[6], 2'b00};
  wire [11:0] imm6_sext = {{7{bit12}}, parcel[6:2]};
  wire [5:0] shamt = {bit12, parcel[6:2]};
  wire [9:0] addi16sp_imm = {bit12, parcel[4:3], parcel[5], parcel[2], parcel[6], 4'b0000};
  wire [19:0] lui_imm = {{15{bit12}}, parcel[6:2]};
  wire [10:0] cj_imm = {
    parcel[8], parcel[10:9], parcel[6], parcel[7], parcel[2], parcel[11], parcel[5:3], bit12
  };  // jal imm[10:1] then imm[11]
  wire [8:0] fldsp_imm = {parcel[4:2], bit12, parcel[6:5], 3'b000};
  wire [7:0] lwsp_imm = {parcel[3:2], bit12, parcel[6:4], 2'b00};
  wire [8:0] fsdsp_imm = {parcel[9:7], parcel[12:10], 3'b000};
  wire [7:0] swsp_imm = {parcel[8:7], parcel[12:9], 2'b00};

  always @* begin
    inst = 32'd0;
    illegal = 1'b0;
    case (parcel[1:0])

      // QUADRANT 0
      QUADRANT_0: begin
        case (funct3)
          3'b000: begin
            inst = {2'b00, addi4spn_imm, REG_SP, 3'b000, rs2_prime, OPC_OP_IMM};
            illegal = (addi4spn_imm == 10'd0);
          end
          3'b001:  inst = {4'b0000, ld_imm, rs1_prime, 3'b011, rs2_prime, OPC_LOAD_FP};
          3'b010:  inst = {5'b00000, lw_imm, rs1_prime, 3'b010, rs2_prime, OPC_LOAD};
          3'b011:  inst = {4'b0000, ld_imm, rs1_prime, 3'b011, rs2_prime, OPC_LOAD};
          3'b101: begin
            inst = {4'b0000, ld_imm[7:5], rs2_prime, rs1_prime, 3'b011, ld_imm[4:0], OPC_STORE_FP};
          end
          3'b110: begin
            inst = {5'b00000, lw_imm[6:5], rs2_prime, rs1_prime, 3'b010, lw_imm[4:0], OPC_STORE};
          end
          3'b111: begin
            inst = {4'b0000, ld_imm[7:5], rs2_prime, rs1_prime, 3'b011, ld_imm[4:0], OPC_STORE};
          end
          default: illegal = 1'b1;
        endcase
      end

      // QUADRANT 1
      QUADRANT_1: begin
        case (funct3)
          3'b000: inst = {imm6_sext, rd_full, 3'b000, rd_full, OPC_OP_IMM};
          3'b001: begin
            inst = {imm6_sext, rd_full, 3'b000, rd_full, OPC_OP_IMM_32};
            illegal = (rd_full == REG_ZERO);
          end
          3'b010: inst = {imm6_sext, REG_ZERO, 3'b000, rd_full, OPC_OP_IMM};
          3'b011: begin
            if (rd_full == REG_SP) begin
              inst = {{2{addi16sp_imm[9]}}, addi16sp_imm, REG_SP, 3'b000, REG_SP, OPC_OP_IMM};
              illegal = (addi16sp_imm == 10'd0);
            end else begin
              inst = {lui_imm, rd_full, OPC_LUI};
              illegal = (shamt == 6'd0);
            end
          end
          3'b100: begin
            case (parcel[11:10])
              2'b00: inst = {6'b000000, shamt, rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM};
              2'b01: inst = {6'b010000, shamt, rs1_prime, 3'b101, rs1_prime, OPC_OP_IMM};
              2'b10: inst = {imm6_sext, rs1_prime, 3'b111, rs1_prime, OPC_OP_IMM};
              default: begin
                case ({
                  bit12, parcel[6:5]
                })
                  3'b000:  inst = {7'b0100000, rs2_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP};
                  3'b001:  inst = {7'b0000000, rs2_prime, rs1_prime, 3'b100, rs1_prime, OPC_OP};
                  3'b010:  inst = {7'b0000000, rs2_prime, rs1_prime, 3'b110, rs1_prime, OPC_OP};
                  3'b011:  inst = {7'b0000000, rs2_prime, rs1_prime, 3'b111, rs1_prime, OPC_OP};
                  3'b100:  inst = {7'b0100000, rs2_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP_32};
                  3'b101:  inst = {7'b0000000, rs2_prime, rs1_prime, 3'b000, rs1_prime, OPC_OP_32};
                  default: illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101: inst = {bit12, cj_imm[10:1], cj_imm[0], {8{bit12}}, REG_ZERO, OPC_JAL};
          3'b110: begin
            inst = {
              {4{bit12}},
              parcel[6:5],
              parcel[2],
              REG_ZERO,
              rs1_prime,
              3'b000,
              parcel[11:10],
              parcel[4:3],
              bit12,
              OPC_BRANCH
            };
          end
          default: begin
            inst = {
              {4{bit12}},
              parcel[6:5],
              parcel[2],
              REG_ZERO,
              rs1_prime,
              3'b001,
              parcel[11:10],
              parcel[4:3],
              bit12,
              OPC_BRANCH
            };
          end
        endcase
      end

      // QUADRANT 2
      QUADRANT_2: begin
        case (funct3)
          3'b000: inst = {6'b000000, shamt, rd_full, 3'b001, rd_full, OPC_OP_IMM};
          3'b001: inst = {3'b000, fldsp_imm, REG_SP, 3'b011, rd_full, OPC_LOAD_FP};
          3'b010: begin
            inst = {4'b0000, lwsp_imm, REG_SP, 3'b010, rd_full, OPC_LOAD};
            illegal = (rd_full == REG_ZERO);
          end
          3'b011: begin
            inst = {3'b000, fldsp_imm, REG_SP, 3'b011, rd_full, OPC_LOAD};
            illegal = (rd_full == REG_ZERO);
          end
          3'b100: begin
            if (!bit12) begin
              if (rs2_full == REG_ZERO) begin
                inst = {12'd0, rd_full, 3'b000, REG_ZERO, OPC_JALR};
                illegal = (rd_full == REG_ZERO);
              end else begin
                inst = {7'b0000000, rs2_full, REG_ZERO, 3'b000, rd_full, OPC_OP};
              end
            end else begin
              if (rs2_full == REG_ZERO) begin
                if (rd_full == REG_ZERO) inst = INST_EBREAK;
                else inst = {12'd0, rd_full, 3'b000, REG_RA, OPC_JALR};
              end else begin
                inst = {7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OPC_OP};
              end
            end
          end
          3'b101: begin
            inst = {3'b000, fsdsp_imm[8:5], rs2_full, REG_SP, 3'b011, fsdsp_imm[4:0], OPC_STORE_FP};
          end
          3'b110: begin
            inst = {4'b0000, swsp_imm[7:5], rs2_full, REG_SP, 3'b010, swsp_imm[4:0], OPC_STORE};
          end
          default: begin
            inst = {3'b000, fsdsp_imm[8:5], rs2_full, REG_SP, 3'b011, fsdsp_imm[4:0], OPC_STORE};
          end
        endcase
      end

      default: illegal = 1'b1;
    endcase

    // Reserved encodings leave decode a zero word to trap on.
    if (illegal) inst = 32'd0;
  end

endmodule

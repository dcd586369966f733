package deliver_ref_pkg;

  // CONTROL-FLOW TYPES
  localparam int CFI_NONE = 0;
  localparam int CFI_BRANCH = 1;
  localparam int CFI_JUMP = 2;
  localparam int CFI_CALL = 3;
  localparam int CFI_IJUMP = 4;
  localparam int CFI_ICALL = 5;
  localparam int CFI_RET = 6;
  localparam int CFI_RETCALL = 7;

  // INSTRUCTION FORMATS
  function automatic logic [31:0] enc_r(int funct7, int rs2, int rs1, int funct3, int rd,
                                        int opcode);
    return {funct7[6:0], rs2[4:0], rs1[4:0], funct3[2:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] enc_i(longint imm, int rs1, int funct3, int rd, int opcode);
    logic [63:0] v = imm;
    return {v[11:0], rs1[4:0], funct3[2:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] enc_s(longint imm, int rs2, int rs1, int funct3, int opcode);
    logic [63:0] v = imm;
    return {v[11:5], rs2[4:0], rs1[4:0], funct3[2:0], v[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] enc_b(longint imm, int rs2, int rs1, int funct3);
    logic [63:0] v = imm;
    return {v[12], v[10:5], rs2[4:0], rs1[4:0], funct3[2:0], v[4:1], v[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_u(longint imm20, int rd, int opcode);
    logic [63:0] v = imm20;
    return {v[19:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic logic [31:0] enc_j(longint imm, int rd);
    logic [63:0] v = imm;
    return {v[20], v[10:1], v[11], v[19:12], rd[4:0], 7'b1101111};
  endfunction

  function automatic int field(logic [31:0] x, int hi, int lo);
    return int'((x >> lo) & ((32'd1 << (hi - lo + 1)) - 1));
  endfunction

  function automatic longint sext(longint value, int bits);
    longint m = longint'(1) << (bits - 1);
    value = value & ((longint'(1) << bits) - 1);
    return (value ^ m) - m;
  endfunction

  // RVC EXPANSION
  // Written from the RVC instruction listings of the C extension, for RV64.
  function automatic void expand(input logic [15:0] c, output logic [31:0] inst,
                                 output bit illegal);
    int op = field(c, 1, 0);
    int f3 = field(c, 15, 13);
    int rd = field(c, 11, 7);
    int rs2 = field(c, 6, 2);
    int rdp = 8 + field(c, 4, 2);
    int rs1p = 8 + field(c, 9, 7);
    int b12 = field(c, 12, 12);
    longint imm;
    inst = 0;
    illegal = 0;
    if (op == 0) begin
      case (f3)
        0: begin
          imm = (field(c, 12, 11) << 4) | (field(c, 10, 7) << 6) | (field(c, 6, 6) << 2) |
              (field(c, 5, 5) << 3);
          if (imm == 0) illegal = 1;
          else inst = enc_i(imm, 2, 0, rdp, 'h13);
        end
        1: inst = enc_i((field(c, 12, 10) << 3) | (field(c, 6, 5) << 6), rs1p, 3, rdp, 'h07);
        2: begin
          imm  = (field(c, 12, 10) << 3) | (field(c, 6, 6) << 2) | (field(c, 5, 5) << 6);
          inst = enc_i(imm, rs1p, 2, rdp, 'h03);
        end
        3: inst = enc_i((field(c, 12, 10) << 3) | (field(c, 6, 5) << 6), rs1p, 3, rdp, 'h03);
        5: inst = enc_s((field(c, 12, 10) << 3) | (field(c, 6, 5) << 6), rdp, rs1p, 3, 'h27);
        6: begin
          imm  = (field(c, 12, 10) << 3) | (field(c, 6, 6) << 2) | (field(c, 5, 5) << 6);
          inst = enc_s(imm, rdp, rs1p, 2, 'h23);
        end
        7: inst = enc_s((field(c, 12, 10) << 3) | (field(c, 6, 5) << 6), rdp, rs1p, 3, 'h23);
        default: illegal = 1;
      endcase
    end else if (op == 1) begin
      imm = sext((b12 << 5) | rs2, 6);
      case (f3)
        0: inst = enc_i(imm, rd, 0, rd, 'h13);
        1: begin
          if (rd == 0) illegal = 1;
          else inst = enc_i(imm, rd, 0, rd, 'h1b);
        end
        2: inst = enc_i(imm, 0, 0, rd, 'h13);
        3: begin
          if (rd == 2) begin
            imm = (b12 << 9) | (field(c, 4, 3) << 7) | (field(c, 5, 5) << 6) |
                (field(c, 2, 2) << 5) | (field(c, 6, 6) << 4);
            if (imm == 0) illegal = 1;
            else inst = enc_i(sext(imm, 10), 2, 0, 2, 'h13);
          end else begin
            if (imm == 0) illegal = 1;
            else inst = enc_u(imm, rd, 'h37);
          end
        end
        4: begin
          case (field(
              c, 11, 10
          ))
            0: inst = enc_i((b12 << 5) | rs2, rs1p, 5, rs1p, 'h13);
            1: inst = enc_i('h400 | (b12 << 5) | rs2, rs1p, 5, rs1p, 'h13);
            2: inst = enc_i(imm, rs1p, 7, rs1p, 'h13);
            default: begin
              case ((b12 << 2) | field(
                  c, 6, 5
              ))
                0: inst = enc_r('h20, rdp, rs1p, 0, rs1p, 'h33);
                1: inst = enc_r(0, rdp, rs1p, 4, rs1p, 'h33);
                2: inst = enc_r(0, rdp, rs1p, 6, rs1p, 'h33);
                3: inst = enc_r(0, rdp, rs1p, 7, rs1p, 'h33);
                4: inst = enc_r('h20, rdp, rs1p, 0, rs1p, 'h3b);
                5: inst = enc_r(0, rdp, rs1p, 0, rs1p, 'h3b);
                default: illegal = 1;
              endcase
            end
          endcase
        end
        5: begin
          imm = (b12 << 11) | (field(c, 11, 11) << 4) | (field(c, 10, 9) << 8) |
              (field(c, 8, 8) << 10) | (field(c, 7, 7) << 6) | (field(c, 6, 6) << 7) |
              (field(c, 5, 3) << 1) | (field(c, 2, 2) << 5);
          inst = enc_j(sext(imm, 12), 0);
        end
        default: begin
          imm = (b12 << 8) | (field(c, 11, 10) << 3) | (field(c, 6, 5) << 6) |
              (field(c, 4, 3) << 1) | (field(c, 2, 2) << 5);
          inst = enc_b(sext(imm, 9), 0, rs1p, f3 == 6 ? 0 : 1);
        end
      endcase
    end else if (op == 2) begin
      case (f3)
        0: inst = enc_i((b12 << 5) | rs2, rd, 1, rd, 'h13);
        1: inst = enc_i((b12 << 5) | (field(c, 6, 5) << 3) | (field(c, 4, 2) << 6), 2, 3, rd, 'h07);
        2: begin
          if (rd == 0) illegal = 1;
          else
            inst = enc_i(
                (b12 << 5) | (field(c, 6, 4) << 2) | (field(c, 3, 2) << 6), 2, 2, rd, 'h03
            );
        end
        3: begin
          if (rd == 0) illegal = 1;
          else
            inst = enc_i(
                (b12 << 5) | (field(c, 6, 5) << 3) | (field(c, 4, 2) << 6), 2, 3, rd, 'h03
            );
        end
        4: begin
          if (b12 == 0 && rs2 == 0) begin
            if (rd == 0) illegal = 1;
            else inst = enc_i(0, rd, 0, 0, 'h67);
          end else if (b12 == 0) begin
            inst = enc_r(0, rs2, 0, 0, rd, 'h33);
          end else if (rs2 == 0) begin
            if (rd == 0) inst = 32'h00100073;
            else inst = enc_i(0, rd, 0, 1, 'h67);
          end else begin
            inst = enc_r(0, rs2, rd, 0, rd, 'h33);
          end
        end
        5: inst = enc_s((field(c, 12, 10) << 3) | (field(c, 9, 7) << 6), rs2, 2, 3, 'h27);
        6: inst = enc_s((field(c, 12, 9) << 2) | (field(c, 8, 7) << 6), rs2, 2, 2, 'h23);
        default: inst = enc_s((field(c, 12, 10) << 3) | (field(c, 9, 7) << 6), rs2, 2, 3, 'h23);
      endcase
    end else begin
      illegal = 1;
    end
    if (illegal) inst = 0;
  endfunction

  // CONTROL-FLOW CLASSIFICATION
  // Works on the 32-bit form. Link registers are x1 and x5.
  function automatic bit link(int r);
    return r == 1 || r == 5;
  endfunction

  function automatic int classify(logic [31:0] inst);
    int opcode = field(inst, 6, 0);
    int rd = field(inst, 11, 7);
    int rs1 = field(inst, 19, 15);
    int f3 = field(inst, 14, 12);
    if (opcode == 'h6f) return link(rd) ? CFI_CALL : CFI_JUMP;
    if (opcode == 'h67 && f3 == 0) begin
      if (link(rd) && link(rs1) && rd != rs1) return CFI_RETCALL;
      if (link(rd)) return CFI_ICALL;
      if (link(rs1)) return CFI_RET;
      return CFI_IJUMP;
    end
    if (opcode == 'h63 && f3 != 2 && f3 != 3) return CFI_BRANCH;
    return CFI_NONE;
  endfunction

  function automatic bit direct(int cfi);
    return cfi == CFI_BRANCH || cfi == CFI_JUMP || cfi == CFI_CALL;
  endfunction

  function automatic logic [63:0] direct_target(logic [31:0] inst, logic [63:0] pc);
    longint imm;
    if (field(inst, 6, 0) == 'h6f) begin
      imm = (field(inst, 31, 31) << 20) | (field(inst, 19, 12) << 12) |
          (field(inst, 20, 20) << 11) | (field(inst, 30, 21) << 1);
      imm = sext(imm, 21);
    end else begin
      imm = (field(inst, 31, 31) << 12) | (field(inst, 7, 7) << 11) | (field(inst, 30, 25) << 5) |
          (field(inst, 11, 8) << 1);
      imm = sext(imm, 13);
    end
    return pc + imm;
  endfunction

endpackage

`timescale 1ns / 1ps

module tb_predecode;
  import deliver_ref_pkg::*;

  logic [31:0] window;
  logic [63:0] pc;
  logic rvc;
  logic [31:0] inst;
  logic [2:0] cfi;
  logic [63:0] target;
  logic [31:0] expanded;
  logic illegal;

  dmi_predecode u_dut (
      .window     (window),
      .base       (pc),
      .base_offset(6'd0),
      .rvc        (rvc),
      .inst       (inst),
      .cfi        (cfi),
      .target     (target)
  );

  dmi_rvc_expand u_expand (
      .parcel (window[15:0]),
      .inst   (expanded),
      .illegal(illegal)
  );

  int errors = 0;
  int checked_16 = 0;
  int illegal_count = 0;
  int checked_32 = 0;
  int cfi_count[8];

  task automatic check(string what);
    logic [31:0] ref_inst;
    bit ref_illegal;
    bit ref_rvc;
    int ref_cfi;
    logic [63:0] ref_target;
    ref_rvc = window[1:0] != 2'b11;
    if (ref_rvc) expand(window[15:0], ref_inst, ref_illegal);
    else begin
      ref_inst = window;
      ref_illegal = 0;
    end
    ref_cfi = classify(ref_inst);
    ref_target = direct(ref_cfi) ? direct_target(ref_inst, pc) : 64'd0;
    cfi_count[ref_cfi]++;
    if (rvc !== ref_rvc || inst !== ref_inst || cfi !== ref_cfi[2:0] || (direct(
            ref_cfi
        ) && target !== ref_target) ||
            (ref_rvc && (illegal !== ref_illegal || expanded !== ref_inst))) begin
      errors++;
      if (errors <= 10)
        $display(
            "mismatch %s window %08h pc %016h: rvc %0d/%0d inst %08h/%08h cfi %0d/%0d target %016h/%016h illegal %0d/%0d",
            what,
            window,
            pc,
            rvc,
            ref_rvc,
            inst,
            ref_inst,
            cfi,
            ref_cfi,
            target,
            ref_target,
            illegal,
            ref_illegal
        );
    end
    if (ref_rvc && ref_illegal) illegal_count++;
  endtask

  // Random 32-bit words, weighted to control flow and link registers.
  function automatic logic [31:0] random_full();
    logic [31:0] word = $urandom;
    int pick = $urandom_range(0, 9);
    int regs[4] = '{0, 1, 5, 2};
    if (pick < 2) word[6:0] = 7'b1101111;
    else if (pick < 4) word[6:0] = 7'b1100111;
    else if (pick < 6) word[6:0] = 7'b1100011;
    else word[1:0] = 2'b11;
    if ($urandom_range(0, 1)) word[11:7] = regs[$urandom_range(0, 3)];
    if ($urandom_range(0, 1)) word[19:15] = regs[$urandom_range(0, 3)];
    if (pick >= 2 && pick < 4 && $urandom_range(0, 3) != 0) word[14:12] = 3'b000;
    return word;
  endfunction

  function automatic logic [63:0] random_pc();
    logic [63:0] value = {$urandom, $urandom};
    value[0] = 1'b0;
    case ($urandom_range(
        0, 3
    ))
      0: value[63:21] = '1;
      1: value[63:21] = '0;
      default: ;
    endcase
    return value;
  endfunction

  initial begin
    process::self().srandom(7);

    // EVERY 16-BIT ENCODING
    for (int code = 0; code < 65536; code++) begin
      window = {$urandom_range(0, 65535), code[15:0]};
      pc = random_pc();
      #1;
      check("16-bit");
      checked_16++;
    end

    // RANDOM 32-BIT INSTRUCTIONS
    for (int n = 0; n < 200000; n++) begin
      window = random_full();
      pc = random_pc();
      #1;
      check("32-bit");
      checked_32++;
    end

    $display("checked %0d parcels (%0d illegal) and %0d full-length words", checked_16,
             illegal_count, checked_32);
    $display("control-flow types seen: %p", cfi_count);
    if (errors == 0 && illegal_count > 0) $display("PASS deliver_predecode");
    else $display("FAIL deliver_predecode: %0d mismatches", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule

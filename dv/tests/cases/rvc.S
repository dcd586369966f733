#include "test_macros.h"

#define ROUNDS 12
#define SORTED_WEIGHTED_SUM 17686  /* sum of (i + 1) * sorted[i] */

  .option rvc
  .text

  /* MAIN */
  .globl main
  .balign 4
main:
  addi sp, sp, -64
  sd ra, 56(sp)
  sd s0, 48(sp)
  sd s1, 40(sp)
  csrr t0, mtvec
  sd t0, 32(sp)
  la t0, rvc_trap
  csrw mtvec, t0
  li s1, 0                      # breakpoints taken
  li t6, ROUNDS

main_round:
  call every_compressed
  call alignment
  addi sp, sp, -16
  sd t6, 0(sp)
  la a0, rvc_buffer
  li a1, 24
  call sort_and_sum
  li t0, SORTED_WEIGHTED_SUM
  beq a0, t0, 1f
  addi s1, s1, 0x100
1:
  ld t6, 0(sp)
  addi sp, sp, 16
  addi t6, t6, -1
  bnez t6, main_round

  /* RESULT */
  li a0, 0
  li t0, ROUNDS
  beq s1, t0, 1f
  li a0, 1
1:
  ld t0, 32(sp)
  csrw mtvec, t0
  ld s1, 40(sp)
  ld s0, 48(sp)
  ld ra, 56(sp)
  addi sp, sp, 64
  ret

  /* BREAKPOINT HANDLER */
  .balign 4
rvc_trap:
  csrr t0, mcause
  li t1, CAUSE_BREAKPOINT
  bne t0, t1, rvc_trap_fail
  csrr t0, mepc
  addi t0, t0, 2
  csrw mepc, t0
  addi s1, s1, 1
  mret
rvc_trap_fail:
  j trap_unexpected

  /* EVERY COMPRESSED INSTRUCTION */
  .balign 4
every_compressed:
  c.addi16sp sp, -64
  c.sdsp ra, 56(sp)
  c.sdsp s0, 48(sp)
  c.swsp s1, 44(sp)
  c.addi4spn s0, sp, 16
  c.li a0, 21
  c.li a1, -7
  c.lui a2, 0x12
  c.addi a0, 5
  c.addiw a1, 3
  c.nop
  c.sw a0, 0(s0)
  c.sd a1, 8(s0)
  c.lw a3, 0(s0)
  c.ld a4, 8(s0)
  c.mv a5, a3
  c.add a5, a4
  c.sub a5, a0
  c.xor a5, a2
  c.or a5, a3
  c.and a5, a2
  c.addw a5, a1
  c.subw a5, a0
  c.slli a5, 3
  c.srli a5, 1
  c.srai a5, 2
  c.andi a5, 15
  fcvt.d.l fa0, a3
  c.fsd fa0, 0(s0)
  c.fld fa1, 0(s0)
  c.fsdsp fa1, 8(sp)
  c.fldsp fa2, 8(sp)
  c.lwsp s1, 44(sp)
  c.ldsp s0, 48(sp)

  /* compressed branches, both ways */
  c.li a0, 0
  c.beqz a0, 1f
  c.li a0, 9
1:
  c.bnez a0, 2f
  c.li a0, 1
2:
  c.bnez a0, 3f
  c.li a0, 7
3:
  c.beqz a0, 4f
  c.addi a0, -1
  c.j 3b
4:

  /* compressed jumps and calls */
  la t0, rvc_leaf
  c.jalr t0
  c.mv t1, t0
  c.jalr t1
  c.ebreak
  c.ldsp ra, 56(sp)
  c.addi16sp sp, 64
  c.jr ra

  .balign 2
rvc_leaf:
  c.addi a0, 1
  c.jr ra

  /* ALIGNMENT CASES */
  .balign 64
alignment:
  c.mv t2, ra
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  .option push
  .option norvc
  addi t0, zero, 1              # at offset 30, across the 32-byte boundary
  addi t0, t0, 2
  addi t0, t0, 3
  addi t0, t0, 4
  addi t0, t0, 5
  addi t0, t0, 6
  addi t0, t0, 7
  .option pop
  c.nop
  c.nop
  .option push
  .option norvc
  addi t0, t0, 8                # at offset 62, across the line boundary
  jal ra, align_odd
  .option pop
  c.j align_tail

  /* a 32-bit jump target at an odd halfword */
  .balign 4
  c.nop
align_odd:
  .option push
  .option norvc
  addi t0, t0, 9
  beq t0, zero, align_odd
  .option pop
  c.jr ra

  /* a branch into the last halfword of a line */
  .balign 64
align_tail:
  c.li a4, 2
align_tail_loop:
  .option push
  .option norvc
  jal zero, align_last_halfword
  .option pop
  .fill 28, 2, 0x0001
align_last_halfword:
  .option push
  .option norvc
  addi a4, a4, -1               # from offset 62 into the next line
  bne a4, zero, align_tail_loop
  addi a4, zero, 3
  jal zero, align_block_end
  .option pop

  /* compressed branch in the last halfword of a 32-byte block */
  .balign 32
align_block_end:
  .fill 14, 2, 0x0001
  c.addi a4, -1
  c.bnez a4, align_block_end
  .fill 7, 2, 0x0001
  .option push
  .option norvc
  addi t0, t0, 1                # across the 32-byte boundary again
  .option pop
  c.jr t2

  .data
  .balign 8
rvc_buffer:
  .word 91, 17, 3, 77, 45, 12, 63, 8, 29, 54, 1, 99
  .word 36, 70, 22, 5, 88, 41, 14, 67, 50, 26, 83, 9

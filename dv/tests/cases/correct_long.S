#include "test_macros.h"

#define BLOCKS 256

  .option rvc
  .text

  /* MAIN */
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li a1, 0
  j region + 20
warm_done:
  j region
cold_done:
  li t0, 9 * BLOCKS
  li t1, 5 * BLOCKS
  bne a0, t0, 1f
  bne a1, t1, 1f
  li a0, 0
  j 2f
1:
  li a0, 1
2:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  /* REGION */
  /* The warm pass enters every block at byte 20 and runs its last six instructions, so the
   * second pass finds the region in the L1I but each block start missing from the BTB, and
   * predecode corrects every block at its tenth instruction. */
  .balign 64
region:
  .rept BLOCKS
  .rept 9
  c.addi a0, 1
  .endr
  c.j . + 14
  .rept 5
  c.addi a1, 1
  .endr
  c.j . + 22
  .endr

  /* EXITS OF BOTH PASSES */
  .option push
  .option norvc
region_end:
  jal x0, cold_done
  .rept 4
  nop
  .endr
  jal x0, warm_done
  .option pop

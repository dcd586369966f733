#include "test_macros.h"

  .text

  /* MAIN */
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 400                    # rounds
  li s1, 0                      # errors
  li s2, 0xace1                 # LFSR

  /* the recursion depth is random, so the base case of down mispredicts and
     the wrong path keeps calling until the redirect, past the 32 nodes */
round:
  srli t0, s2, 1
  andi t1, s2, 1
  beqz t1, 1f
  li t2, 0xb400
  xor t0, t0, t2
1:
  mv s2, t0
  andi a0, s2, 15
  addi a0, a0, 1
  mv s3, a0
  call down
  beq a0, s3, 2f
  addi s1, s1, 1
2:
  addi s0, s0, -1
  bnez s0, round
  mv a0, s1
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  /* RECURSION, returns its argument */
  .balign 4
down:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  call down
  addi a0, a0, 1
  ld ra, 8(sp)
  addi sp, sp, 16
1:
  ret

#include "test_macros.h"

#define PASSES 4000
/* handler 0 adds 1, 1 adds 2, 2 adds 4, 3 adds 8, and every handler runs PASSES / 4 times */
#define EXPECTED_SUM (PASSES / 4 * (1 + 2 + 4 + 8))

  .text

  /* DISPATCH LOOP */
  /* The handlers run in the order 0, 2, 1, 3, so every call alternates between
     a near handler and a far one 8 MiB away, beyond the main BTB's reach. The
     two history bits that each handler leaves name the next target. A taken
     branch skips a nop, because a branch to the next instruction leaves the
     same next pc in the commit trace as a not-taken one, and the backend
     model resolves it as not taken. */
  .globl main
  .balign 4
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s0, 0
  la s1, handlers
  la s2, successors
  li s3, PASSES
  li s4, 0
1:
  slli t0, s4, 3
  add t0, s1, t0
  ld t1, 0(t0)
  jalr t1
  slli t0, s4, 3
  add t0, s2, t0
  ld s4, 0(t0)
  addi s3, s3, -1
  bnez s3, 1b

  li t0, EXPECTED_SUM
  sub a0, s0, t0
  snez a0, a0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  /* NEAR HANDLERS */
  .balign 64
near_0:
  bne zero, zero, 1f
1:
  bne zero, zero, 2f
2:
  addi s0, s0, 1
  ret

  .balign 64
near_1:
  bne zero, zero, 1f
1:
  beq zero, zero, 2f
  nop
2:
  addi s0, s0, 2
  ret

  /* FAR HANDLERS */
  .section .far, "ax"
  .balign 64
far_2:
  beq zero, zero, 1f
  nop
1:
  bne zero, zero, 2f
2:
  addi s0, s0, 4
  ret

  .balign 64
far_3:
  beq zero, zero, 1f
  nop
1:
  beq zero, zero, 2f
  nop
2:
  addi s0, s0, 8
  ret

  /* TABLES */
  .section .rodata
  .balign 8
handlers:
  .dword near_0, near_1, far_2, far_3
successors:
  .dword 2, 3, 1, 0

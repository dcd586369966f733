#include "test_macros.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la sp, stack_top
  la t0, trap_unexpected
  csrw mtvec, t0
  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0
  call main
  j finish

  /* FINISHER */
  .globl finish
  .balign 4
finish:
  li t0, FINISHER_BASE
  li t1, FINISHER_PASS
  beqz a0, 1f
  slli t1, a0, 16
  li t2, FINISHER_FAIL
  or t1, t1, t2
1:
  .globl finisher_store
finisher_store:
  sw t1, 0(t0)
2:
  j 2b

  /* UNEXPECTED TRAP */
  .globl trap_unexpected
  .balign 4
trap_unexpected:
  csrr a0, mcause
  ori a0, a0, 0x80
  j finish

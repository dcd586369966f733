#include "test_macros.h"

#define ROUNDS 100
#define TARGET 0x80001ff6
#define STRADDLER 0x80001ffe
#define DENIED_PAGE 0x80002000
#define NAPOT_4K(base) (((base) >> 2) | 0x1ff)

/* The IFU sees page DENIED_PAGE as not executable through its PMA region (see the program's
 * PMA list in the build rules). QEMU has no PMA, so a locked PMP entry without execute stands
 * in for the region in the reference run. The trace is logged without PMP events, so the IFU
 * is given no PMP entry and the fault comes from the PMA region alone. */

  .option norvc
  .option norelax
  .text

  /* MAIN */
  /* Every round returns from the trap handler to TARGET, a backend redirect of kind EXCEPT.
   * Four compressed instructions there end at STRADDLER, whose 32-bit instruction reaches
   * into the denied page, so each round ends in an access fault. Line 0x80001fc0 stays in
   * the L1I after the first round, and the next line is never filled, because it is not
   * executable. */
  .globl main
  .balign 0x1000
main:
  li s0, ROUNDS
  li s7, 0                      # access faults taken
  li s10, 0                     # errors
  mv s9, ra
  la t0, target
  li t1, TARGET
  bne t0, t1, layout_bad
  la t0, m_trap
  csrw mtvec, t0

  li t0, NAPOT_4K(DENIED_PAGE)
  csrw pmpaddr0, t0
  li t0, PMP_L | PMP_NAPOT | PMP_R | PMP_W
  csrw pmpcfg0, t0

  li t0, MSTATUS_MPP_MASK
  csrs mstatus, t0
  li t0, TARGET
  csrw mepc, t0
  mret

layout_bad:
  li a0, 2
  ret

  /* TRAP HANDLER */
  .balign 4
m_trap:
  csrr t0, mcause
  li t1, CAUSE_FETCH_ACCESS
  bne t0, t1, m_trap_bad
  csrr t0, mepc
  li t1, STRADDLER
  beq t0, t1, 1f
  addi s10, s10, 1
1:
  addi s7, s7, 1
  addi s0, s0, -1
  beqz s0, done
  li t0, TARGET
  csrw mepc, t0
  mret

m_trap_bad:
  ori a0, t0, 0x80
  j finish

  /* CHECK */
done:
  mv ra, s9
  li t0, ROUNDS
  mv a0, s10
  beq s7, t0, 1f
  addi a0, a0, 1
1:
  ret

  /* TARGET LINE */
  .org TARGET - 0x80001000
target:
  .option rvc
  c.addi s1, 1
  c.addi s2, 1
  c.addi s3, 1
  c.addi s4, 1
  .option norvc
  addi s5, s5, 1

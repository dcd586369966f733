#include "test_macros.h"

#define PT_BASE 0x80180000
#define PAGE_BASE 0x80190000
#define KERNEL_BASE 0x80000000
#define ROOT PT_BASE
#define MID (PT_BASE + 0x1000)
#define LEAF (PT_BASE + 0x2000)

/* identity map of 4 KiB pages, so the handlers share the upper bits of the loop */
#define VA_HANDLER PAGE_BASE
#define PASSES 2000
#define EXPECTED_SUM (PASSES / 4 * (1 + 2 + 3 + 4))

  .macro entry table, index, value
  .org (\table - PT_BASE) + 8 * (\index)
  .dword \value
  .endm

  .text

  /* MACHINE SETUP */
  .globl main
  .balign 4
main:
  pmp_open_all
  la t0, m_trap
  csrw mtvec, t0
  enter_s_mode SATP(SATP_SV39, 1, ROOT), s_main

  /* MACHINE TRAP */
  .balign 4
m_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  bne t0, t1, 1f
  li a0, 0
  li t0, EXPECTED_SUM
  beq a1, t0, 2f
  li a0, 1
2:
  j finish
1:
  ori a0, t0, 0x80
  j finish

  /* SUPERVISOR DISPATCH LOOP */
  .balign 4
s_main:
  li s1, 0
  li s3, PASSES
  li a1, 0
  li a2, 0
pass:
  /* the handler page of every indirect call misses in the ITLB */
  sfence.vma
  andi t0, s1, 1
  beqz t0, 1f
  addi a2, a2, 1
1:
  andi t0, s1, 2
  beqz t0, 2f
  addi a2, a2, 1
2:
  andi t0, s1, 3
  slli t0, t0, 12
  li t1, VA_HANDLER
  add t1, t1, t0
  jalr t1
  addi s1, s1, 1
  bne s1, s3, pass
  ecall

  /* HANDLER PAGES */
  .section .pages, "ax"
  .org 0x0000
  addi a1, a1, 1
  ret
  .org 0x1000
  addi a1, a1, 2
  ret
  .org 0x2000
  addi a1, a1, 3
  ret
  .org 0x3000
  addi a1, a1, 4
  ret

  /* PAGE TABLES */
  .section .pagetables, "a"
  entry ROOT, 2, PTE(MID, PTE_NEXT)
  entry MID, 0, PTE(LEAF, PTE_NEXT)
  .org LEAF - PT_BASE
  .set page, 0
  .rept 512
  .dword PTE(KERNEL_BASE + page * 0x1000, PTE_RWX | PTE_G)
  .set page, page + 1
  .endr

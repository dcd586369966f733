#include "test_macros.h"

/* PHYSICAL LAYOUT */
#define PT_BASE 0x80180000
#define PAGE_BASE 0x80190000
#define KERNEL_BASE 0x80000000

#define ROOT_A (PT_BASE + 0x0000)
#define ROOT_B (PT_BASE + 0x1000)
#define LOW_A (PT_BASE + 0x2000)
#define LOW_B (PT_BASE + 0x3000)
#define LEAF_A (PT_BASE + 0x4000)
#define LEAF_B (PT_BASE + 0x5000)
#define PAGE(n) (PAGE_BASE + (n) * 0x1000)

/* VIRTUAL LAYOUT */
#define VA_STRADDLE 0x400ffe          /* 32-bit instruction across 0x401000 */
#define VA_STRADDLE_NEXT 0x401000     /* unmapped in ROOT_A, mapped in ROOT_B */
#define VA_EXIT_PAGE 0x402000         /* followed by an unmapped page */
#define VA_NO_EXEC_STRADDLE 0x404ffe  /* 32-bit instruction across 0x405000 */
#define VA_NO_EXEC_NEXT 0x405000      /* readable, not executable */
#define VA_EXIT_PAGE_2 0x406000       /* followed by an unmapped page */

#define ASID_ONE 1
#define EXIT_CALLS 6

  .macro entry table, index, value
  .org (\table - PT_BASE) + 8 * (\index)
  .dword \value
  .endm

  .macro expect_value register, value
  li t0, \value
  beq \register, t0, 99f
  addi s10, s10, 1
99:
  .endm

  .text

  /* MACHINE SETUP */
  .globl main
  .balign 4
main:
  pmp_open_all
  li t0, 1 << CAUSE_FETCH_PAGE_FAULT
  csrw medeleg, t0
  la t0, m_trap
  csrw mtvec, t0
  la t0, s_trap
  csrw stvec, t0
  enter_s_mode SATP(SATP_SV39, ASID_ONE, ROOT_A), s_main

  /* MACHINE TRAP */
  .balign 4
m_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  bne t0, t1, 1f
  mv a0, s10
  j finish
1:
  ori a0, t0, 0x80
  j finish

  /* SUPERVISOR TRAP */
  .balign 4
s_trap:
  csrr t0, scause
  li t1, CAUSE_FETCH_PAGE_FAULT
  bne t0, t1, s_trap_bad
  csrr s8, stval
  csrr s9, sepc
  addi s7, s7, 1
  bnez s5, s_trap_map
  csrw sepc, s11
  sret

  /* Map the missing page by moving to the root that has it, then retry */
s_trap_map:
  li t0, SATP(SATP_SV39, ASID_ONE, ROOT_B)
  csrw satp, t0
  sfence.vma
  li s5, 0
  sret
s_trap_bad:
  ori s10, s10, 0x40
  ecall

  /* SUPERVISOR TESTS */
  .balign 4
s_main:
  li s10, 0                     # errors
  li s7, 0                      # page faults taken
  li s5, 0                      # handler skips when zero and maps when one

  /* exits just before an unmapped page */
  li s4, EXIT_CALLS
1:
  li t0, VA_EXIT_PAGE + 0xff6
  jalr t0
  expect_value a0, 0x1c
  li t0, VA_EXIT_PAGE_2 + 0xff0
  jalr t0
  expect_value a0, 0x2c
  li t0, VA_EXIT_PAGE + 0xfe8
  jalr t0
  expect_value a0, 0x3c
  addi s4, s4, -1
  bnez s4, 1b
  expect_value s7, 0

  /* straddle into an unmapped page, skipped */
  li a0, 0
  la s11, 2f
  li t0, VA_STRADDLE - 6
  jalr t0
2:
  expect_value s7, 1
  expect_value s8, VA_STRADDLE_NEXT
  expect_value s9, VA_STRADDLE
  expect_value a0, 3

  /* straddle into a page without execute, skipped */
  la s11, 3f
  li t0, VA_NO_EXEC_STRADDLE - 2
  jalr t0
3:
  expect_value s7, 2
  expect_value s8, VA_NO_EXEC_NEXT
  expect_value s9, VA_NO_EXEC_STRADDLE

  /* straddle into an unmapped page, mapped by the handler */
  li s5, 1
  li a0, 0
  li t0, VA_STRADDLE - 6
  jalr t0
  expect_value s7, 3
  expect_value a0, 0xc02

  /* straddle with both pages mapped */
  li a0, 0
  li t0, VA_STRADDLE - 6
  jalr t0
  expect_value s7, 3
  expect_value a0, 0xc02

  mv a0, s10
  ecall

  /* CODE PAGES */
  .section .pages, "ax"

  /* page before the straddle */
  .org 0x0ff8
  li a0, 1
  addi a0, a0, 2
  c.nop
  .option push
  .option norvc
  addi a0, a0, 0x400            # at VA_STRADDLE
  .option pop

  /* second page of the straddle, reached through ROOT_B only */
  .org 0x1002
  .option push
  .option norvc
  addi a0, a0, 0x401
  addi a0, a0, 0x1ff
  addi a0, a0, 0x1ff
  .option pop
  ret

  /* exits at the end of a page */
  .org 0x2fe8
  c.li a0, 30
  c.addi a0, 30
  .option push
  .option norvc
  jal zero, 1f
  .option pop
  c.nop
  c.nop
1:
  c.jr ra
  c.li a0, 16                   # at VA_EXIT_PAGE + 0xff6
  c.addi a0, 12
  c.nop
  c.nop
  c.jr ra                       # last halfword of the page

  /* page before a straddle into a page without execute */
  .org 0x3ffc
  c.nop
  .option push
  .option norvc
  addi a0, a0, 1                # at VA_NO_EXEC_STRADDLE
  .option pop

  /* second exit page, also followed by an unmapped page */
  .org 0x5ff0
  c.li a0, 31
  c.addi a0, 13
  c.nop
  c.nop
  c.nop
  c.nop
  .option push
  .option norvc
  jalr zero, 0(ra)              # last word of the page
  .option pop

  /* PAGE TABLES */
  .section .pagetables, "a"
  entry ROOT_A, 0, PTE(LOW_A, PTE_NEXT)
  entry ROOT_A, 2, PTE(KERNEL_BASE, PTE_RWX | PTE_G)
  entry ROOT_B, 0, PTE(LOW_B, PTE_NEXT)
  entry ROOT_B, 2, PTE(KERNEL_BASE, PTE_RWX | PTE_G)
  entry LOW_A, 2, PTE(LEAF_A, PTE_NEXT)
  entry LOW_B, 2, PTE(LEAF_B, PTE_NEXT)
  entry LEAF_A, 0, PTE(PAGE(0), PTE_RX)
  entry LEAF_A, 2, PTE(PAGE(2), PTE_RX)
  entry LEAF_A, 4, PTE(PAGE(3), PTE_RX)
  entry LEAF_A, 5, PTE(PAGE(4), PTE_RO)
  entry LEAF_A, 6, PTE(PAGE(5), PTE_RX)
  entry LEAF_B, 0, PTE(PAGE(0), PTE_RX)
  entry LEAF_B, 1, PTE(PAGE(1), PTE_RX)
  entry LEAF_B, 2, PTE(PAGE(2), PTE_RX)
  entry LEAF_B, 4, PTE(PAGE(3), PTE_RX)
  entry LEAF_B, 5, PTE(PAGE(4), PTE_RO)
  entry LEAF_B, 6, PTE(PAGE(5), PTE_RX)

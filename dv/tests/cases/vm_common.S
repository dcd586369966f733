#include "test_macros.h"

/* PHYSICAL LAYOUT */
#define PT_BASE 0x80180000
#define PAGE_BASE 0x80190000
#define MEGA_BASE 0x80200000
#define KERNEL_BASE 0x80000000

#define TABLE(n) (PT_BASE + (n) * 0x1000)
#define ROOT_A TABLE(0)
#define ROOT_B TABLE(1)
#define ROOT_C TABLE(2)
#define MID TABLE(3)
#define LOW_A TABLE(4)
#define LOW_B TABLE(5)
#define LOW_C TABLE(6)
#define USER TABLE(7)
#define ASID_A TABLE(8)
#define ASID_B TABLE(9)
#define ASID_C TABLE(10)
#define ROOT48_A TABLE(11)
#define ROOT48_B TABLE(12)
#define ROOT48_C TABLE(13)
#define TOP48 TABLE(14)

#define PAGE(n) (PAGE_BASE + (n) * 0x1000)

/* VIRTUAL LAYOUT */
#define VA_S_PAGE 0x400000
#define VA_U_ENTRY 0x401000
#define VA_U_CALLEE 0x402000
#define VA_NO_EXEC 0x403000
#define VA_UNMAPPED 0x404000
#define VA_ASID 0x600000
#define VA_MEGA 0x40200000
#define VA_TOP_ALIAS 0xffffffffc0000000
#define VA_FAR 0x0000008000000000

#if VM_LEVELS == 4
#define SATP_MODE SATP_SV48
#define SATP_ROOT_A ROOT48_A
#define SATP_ROOT_B ROOT48_B
#define SATP_ROOT_C ROOT48_C
#else
#define SATP_MODE SATP_SV39
#define SATP_ROOT_A ROOT_A
#define SATP_ROOT_B ROOT_B
#define SATP_ROOT_C ROOT_C
#endif

#define ASID_ONE 1
#define ASID_TWO 2
#define VM_PASSES 2

#define PTE_KERNEL (PTE_RWX | PTE_G)
#define PTE_KERNEL_ALIAS (PTE_RX | PTE_G)

  .macro entry table, index, value
  .org (\table - PT_BASE) + 8 * (\index)
  .dword \value
  .endm

  /* Record a fault or a wrong value in s10 */
  .macro expect_value register, value
  li t0, \value
  beq \register, t0, 99f
  addi s10, s10, 1
99:
  .endm

  .macro expect_fault address, count
  li t0, \address
  beq s8, t0, 98f
  addi s10, s10, 1
98:
  expect_value s7, \count
  .endm

  .text

  /* MACHINE SETUP */
  .globl main
  .balign 4
main:
  pmp_open_all

  li t0, (1 << CAUSE_FETCH_PAGE_FAULT) | (1 << CAUSE_ECALL_U)
  csrw medeleg, t0
  la t0, m_trap
  csrw mtvec, t0
  la t0, s_trap
  csrw stvec, t0

  enter_s_mode SATP(SATP_MODE, ASID_ONE, SATP_ROOT_A), s_main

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
  beq t0, t1, s_trap_fault
  li t1, CAUSE_ECALL_U
  beq t0, t1, s_trap_ecall
  ori s10, s10, 0x40
  ecall
s_trap_fault:
  csrr s8, stval
  addi s7, s7, 1
  csrw sepc, s11
  sret
s_trap_ecall:
  li t0, MSTATUS_SPP
  csrs sstatus, t0
  csrw sepc, s6
  sret

  /* SUPERVISOR TESTS */
  .balign 4
s_main:
  li s10, 0                     # errors
  li s4, VM_PASSES

  /* Every pass starts from ROOT_A with ASID 1, the second one with a warm TLB */
s_pass:
  li s7, 0                      # page faults taken
  li s8, 0                      # last faulting address

  /* leaf pages that execute */
  li t0, VA_MEGA
  jalr t0
  expect_value a0, 0x200
  li t0, VA_S_PAGE
  jalr t0
  expect_value a0, 0x400
  la t0, kernel_callee
  li t1, VA_TOP_ALIAS - KERNEL_BASE
  add t0, t0, t1
  jalr t0
  expect_value a0, 0x100

  /* far address, a 512 GiB page in Sv48 and not canonical in Sv39 */
  li a0, 0
  la s11, 1f
  li t0, VA_FAR + MEGA_BASE
  jalr t0
1:
#if VM_LEVELS == 4
  expect_value a0, 0x200
  expect_value s7, 0
#else
  expect_fault VA_FAR + MEGA_BASE, 1
#endif

  /* supervisor fetch faults */
  li s7, 0
  la s11, 2f
  li t0, VA_UNMAPPED
  jalr t0
2:
  expect_fault VA_UNMAPPED, 1
  la s11, 3f
  li t0, VA_NO_EXEC + 8
  jalr t0
3:
  expect_fault VA_NO_EXEC + 8, 2
  la s11, 4f
  li t0, VA_U_CALLEE
  jalr t0
4:
  expect_fault VA_U_CALLEE, 3

  /* user mode and back by ecall */
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  li t0, VA_U_ENTRY
  csrw sepc, t0
  la s6, s_after_user
  sret
s_after_user:
  expect_value a0, 0x402
  expect_fault VA_S_PAGE, 5

  /* address spaces */
  li a0, 0
  li t0, VA_ASID
  jalr t0
  expect_value a0, 1
  li t0, SATP(SATP_MODE, ASID_TWO, SATP_ROOT_B)
  csrw satp, t0
  li t0, VA_ASID
  jalr t0
  expect_value a0, 2
  li t0, SATP(SATP_MODE, ASID_ONE, SATP_ROOT_A)
  csrw satp, t0
  li t0, VA_ASID
  jalr t0
  expect_value a0, 1

  /* same ASID, new root, fenced by ASID */
  li t0, SATP(SATP_MODE, ASID_ONE, SATP_ROOT_C)
  csrw satp, t0
  li t1, ASID_ONE
  sfence.vma zero, t1
  li t0, VA_ASID
  jalr t0
  expect_value a0, 3

  /* back to the first root, fenced by address */
  li t0, SATP(SATP_MODE, ASID_ONE, SATP_ROOT_A)
  csrw satp, t0
  li t1, VA_ASID
  sfence.vma t1, zero
  li t0, VA_ASID
  jalr t0
  expect_value a0, 1

  /* the fenced page again, with the rest of the TLB intact */
  li t0, VA_MEGA
  jalr t0
  expect_value a0, 0x200

  addi s4, s4, -1
  bnez s4, s_pass
  mv a0, s10
  ecall

  .balign 2
kernel_callee:
  li a0, 0x100
  ret

  /* CODE PAGES */
  .section .pages, "ax"

  /* supervisor page */
  .org 0x0000
  li a0, 0x400
  ret

  /* user entry page */
  .org 0x1000
  li t0, VA_U_CALLEE
  jalr t0
  mv t2, a0
  la s11, 5f
  li t0, VA_UNMAPPED
  jalr t0
5:
  la s11, 6f
  li t0, VA_S_PAGE
  jalr t0
6:
  mv a0, t2
  ecall

  /* user callee page */
  .org 0x2000
  li a0, 0x402
  ret

  /* readable page without execute */
  .org 0x3000
  li a0, 0x403
  ret

  /* one page per address space */
  .org 0x4000
  li a0, 1
  ret
  .org 0x5000
  li a0, 2
  ret
  .org 0x6000
  li a0, 3
  ret

  .section .megapage, "ax"
  li a0, 0x200
  ret

  /* PAGE TABLES */
  .section .pagetables, "a"
  entry ROOT_A, 0, PTE(LOW_A, PTE_NEXT)
  entry ROOT_A, 1, PTE(MID, PTE_NEXT)
  entry ROOT_A, 2, PTE(KERNEL_BASE, PTE_KERNEL)
  entry ROOT_A, 511, PTE(KERNEL_BASE, PTE_KERNEL_ALIAS)
  entry ROOT_B, 0, PTE(LOW_B, PTE_NEXT)
  entry ROOT_B, 1, PTE(MID, PTE_NEXT)
  entry ROOT_B, 2, PTE(KERNEL_BASE, PTE_KERNEL)
  entry ROOT_B, 511, PTE(KERNEL_BASE, PTE_KERNEL_ALIAS)
  entry ROOT_C, 0, PTE(LOW_C, PTE_NEXT)
  entry ROOT_C, 1, PTE(MID, PTE_NEXT)
  entry ROOT_C, 2, PTE(KERNEL_BASE, PTE_KERNEL)
  entry ROOT_C, 511, PTE(KERNEL_BASE, PTE_KERNEL_ALIAS)
  entry MID, 1, PTE(MEGA_BASE, PTE_RX)
  entry LOW_A, 2, PTE(USER, PTE_NEXT)
  entry LOW_A, 3, PTE(ASID_A, PTE_NEXT)
  entry LOW_B, 2, PTE(USER, PTE_NEXT)
  entry LOW_B, 3, PTE(ASID_B, PTE_NEXT)
  entry LOW_C, 2, PTE(USER, PTE_NEXT)
  entry LOW_C, 3, PTE(ASID_C, PTE_NEXT)
  entry USER, 0, PTE(PAGE(0), PTE_RX)
  entry USER, 1, PTE(PAGE(1), PTE_RX | PTE_U)
  entry USER, 2, PTE(PAGE(2), PTE_RX | PTE_U)
  entry USER, 3, PTE(PAGE(3), PTE_RO)
  entry ASID_A, 0, PTE(PAGE(4), PTE_RX)
  entry ASID_B, 0, PTE(PAGE(5), PTE_RX)
  entry ASID_C, 0, PTE(PAGE(6), PTE_RX)
#if VM_LEVELS == 4
  entry ROOT48_A, 0, PTE(ROOT_A, PTE_NEXT)
  entry ROOT48_A, 1, PTE(0, PTE_RX)
  entry ROOT48_A, 511, PTE(TOP48, PTE_NEXT)
  entry ROOT48_B, 0, PTE(ROOT_B, PTE_NEXT)
  entry ROOT48_B, 1, PTE(0, PTE_RX)
  entry ROOT48_B, 511, PTE(TOP48, PTE_NEXT)
  entry ROOT48_C, 0, PTE(ROOT_C, PTE_NEXT)
  entry ROOT48_C, 1, PTE(0, PTE_RX)
  entry ROOT48_C, 511, PTE(TOP48, PTE_NEXT)
  entry TOP48, 511, PTE(KERNEL_BASE, PTE_KERNEL_ALIAS)
#endif

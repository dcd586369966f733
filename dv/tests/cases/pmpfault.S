#include "test_macros.h"

/* PHYSICAL LAYOUT */
#define PAGE_BASE 0x80190000
#define PAGE(n) (PAGE_BASE + (n) * 0x1000)
#define NAPOT_4K(base) (((base) >> 2) | 0x1ff)
#define NAPOT_64(base) (((base) >> 2) | 0x7)

#define M_DENIED PAGE(0)              /* locked, no execute in any mode */
#define SU_DENIED PAGE(1)             /* no execute in S and U */
#define TOR_DENIED PAGE(2)            /* no execute in S and U, up to PAGE(3) */
#define LINE_PAGE PAGE(4)             /* one 64-byte line without execute */
#define LINE_DENIED (LINE_PAGE + 0x40)
#define UNCACHED PAGE(6)              /* executable, not cacheable in the PMA */

#define PMP_CONFIG ((PMP_L | PMP_NAPOT | PMP_R) | (PMP_NAPOT | PMP_R) << 8 | \
                    (PMP_TOR | PMP_R) << 24 | (PMP_NAPOT | PMP_R) << 32 | \
                    (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 40)

  .macro expect_value register, value
  li t0, \value
  beq \register, t0, 99f
  addi s10, s10, 1
99:
  .endm

  .macro expect_fault address, count
  expect_value s8, \address
  expect_value s7, \count
  .endm

  .text

  /* MACHINE SETUP */
  .globl main
  .balign 4
main:
  li s10, 0                     # errors
  li s7, 0                      # access faults taken
  li s8, 0                      # last faulting address
  la t0, m_trap
  csrw mtvec, t0

  li t0, NAPOT_4K(M_DENIED)
  csrw pmpaddr0, t0
  li t0, NAPOT_4K(SU_DENIED)
  csrw pmpaddr1, t0
  li t0, TOR_DENIED >> 2
  csrw pmpaddr2, t0
  li t0, PAGE(3) >> 2
  csrw pmpaddr3, t0
  li t0, NAPOT_64(LINE_DENIED)
  csrw pmpaddr4, t0
  li t0, PMP_ADDR_ALL
  csrw pmpaddr5, t0
  li t0, PMP_CONFIG
  csrw pmpcfg0, t0

  /* machine mode, locked and unlocked entries */
  la s11, 1f
  li t0, M_DENIED
  jalr t0
1:
  expect_fault M_DENIED, 1
  li a0, 0
  li t0, SU_DENIED
  jalr t0
  expect_value a0, 0x101
  expect_value s7, 1

  /* to supervisor mode */
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_main
  csrw mepc, t0
  mret

  /* MACHINE TRAP */
  .balign 4
m_trap:
  csrr t0, mcause
  li t1, CAUSE_FETCH_ACCESS
  beq t0, t1, m_trap_fault
  li t1, CAUSE_ECALL_U
  beq t0, t1, m_trap_user_ecall
  li t1, CAUSE_ECALL_S
  bne t0, t1, m_trap_bad
  mv a0, s10
  j finish
m_trap_bad:
  ori a0, t0, 0x80
  j finish
m_trap_fault:
  csrr s8, mtval
  addi s7, s7, 1
  csrw mepc, s11
  mret
m_trap_user_ecall:
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  csrw mepc, s6
  mret

  /* SUPERVISOR TESTS */
  .balign 4
s_main:
  la s11, 2f
  li t0, SU_DENIED
  jalr t0
2:
  expect_fault SU_DENIED, 2
  la s11, 3f
  li t0, TOR_DENIED + 0x10
  jalr t0
3:
  expect_fault TOR_DENIED + 0x10, 3

  /* up to a denied line, straddling into it */
  la s11, 4f
  li a0, 0
  li t0, LINE_PAGE + 0x30
  jalr t0
4:
  expect_fault LINE_DENIED, 4
  expect_value a0, 7
  li t0, LINE_PAGE + 0x80
  jalr t0
  expect_value a0, 0x480
  expect_value s7, 4

  /* uncached page */
  li t0, UNCACHED
  jalr t0
  expect_value a0, 0x600

  /* user mode and back by ecall */
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  la t0, u_main
  csrw sepc, t0
  la s6, s_after_user
  sret
s_after_user:
  expect_fault SU_DENIED, 5
  expect_value a0, 0x1bc

  mv a0, s10
  ecall

  /* USER TESTS */
  .balign 4
u_main:
  la s11, 5f
  li t0, SU_DENIED
  jalr t0
5:
  li a0, 0x1bc
  ecall

  /* CODE PAGES */
  .section .pages, "ax"
  .org 0x0000
  li a0, 0x100
  ret

  .org 0x1000
  li a0, 0x101
  ret

  .org 0x2000
  li a0, 0x102
  ret

  /* a 32-bit instruction across the start of the denied line */
  .org 0x4030
  c.li a0, 1
  c.addi a0, 2
  c.addi a0, 4
  .fill 4, 2, 0x0001
  .option push
  .option norvc
  addi a0, a0, 0x100            # at LINE_DENIED - 2
  .option pop

  .org 0x4080
  li a0, 0x480
  ret

  .org 0x6000
  li a0, 0x600
  ret

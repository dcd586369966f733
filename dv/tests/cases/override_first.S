#include "test_macros.h"

#define PT_BASE 0x80180000
#define KERNEL_BASE 0x80000000
#define ROOT PT_BASE
#define MID (PT_BASE + 0x1000)
#define LEAF (PT_BASE + 0x2000)
#define PASSES 3000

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
  snez a0, a1
  j finish
1:
  ori a0, t0, 0x80
  j finish

  /* DISPATCH ENTRIES */
  /* Every entry is reached by a direct call that runs once, so the call is a
     BTB miss and predecode redirects to the entry. A fence makes the backend
     refetch the instruction after it, and a random branch mispredicts. The
     first block after each redirect ends in an indirect jump, which ITTAGE
     can override, or in a return, which the return stack can override. */
  .balign 32
d_call:
  jr t1

  .balign 32
r_ret:
  ret

  .balign 32
d_fencei:
  fence.i
  jr t1

  .balign 32
r_fencei:
  fence.i
  ret

  .balign 32
d_sfence:
  sfence.vma
  jr t1

  .balign 32
r_sfence:
  sfence.vma
  ret

  .balign 32
d_rand:
  beqz a5, 1f
  jr t1
1:
  ret

  /* HANDLERS */
  /* The handlers leave one history bit each, taken in h_a and not taken in
     h_b, and the passes alternate between them, so the history names the
     next target while the BTB holds the previous one. */
  .balign 32
h_a:
  beq zero, zero, 1f
1:
  addi s0, s0, 1
  ret

  .balign 32
h_b:
  bne zero, zero, 1f
1:
  addi s0, s0, 2
  ret

  /* SUPERVISOR PASSES */
  .balign 32
s_main:
  li s0, 0
  la s1, h_a
  la s2, h_b

  .set seed, 12345
  .set last, 1
  .set expect, 0
  .rept PASSES
  .set seed, (seed * 1103515245 + 12345) % 2147483648
  .set kind, (seed >> 16) % 16
  .set branch, (seed >> 8) & 1
  .set runs, 1
  .if last
  mv t1, s1
  .else
  mv t1, s2
  .endif
  .if kind < 4
  jal ra, d_call
  .elseif kind < 7
  jal ra, r_ret
  .set runs, 0
  .elseif kind < 9
  jal ra, d_fencei
  .elseif kind < 11
  jal ra, r_fencei
  .set runs, 0
  .elseif kind < 13
  jal ra, d_sfence
  .elseif kind < 14
  jal ra, r_sfence
  .set runs, 0
  .else
  li a5, branch
  jal ra, d_rand
  .set runs, branch
  .endif
  .if runs
  .if last
  .set expect, expect + 1
  .else
  .set expect, expect + 2
  .endif
  .set last, 1 - last
  .endif
  .endr

  li t0, expect
  sub a1, s0, t0
  ecall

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

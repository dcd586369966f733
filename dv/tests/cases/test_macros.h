#ifndef TEST_MACROS_H
#define TEST_MACROS_H

/* VIRT MACHINE */
#define FINISHER_BASE 0x100000
#define FINISHER_PASS 0x5555
#define FINISHER_FAIL 0x3333

/* CSR FIELDS */
#define MSTATUS_SPP (1 << 8)
#define MSTATUS_MPP_MASK (3 << 11)
#define MSTATUS_MPP_S (1 << 11)
#define MSTATUS_MPP_U (0 << 11)
#define MSTATUS_FS_INITIAL (1 << 13)

#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ILLEGAL 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_S 9
#define CAUSE_ECALL_M 11
#define CAUSE_FETCH_PAGE_FAULT 12

/* PAGE TABLE ENTRIES */
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_NEXT PTE_V
#define PTE_RX (PTE_V | PTE_R | PTE_X | PTE_A)
#define PTE_RWX (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define PTE_RO (PTE_V | PTE_R | PTE_A)
#define PTE(pa, flags) ((((pa) >> 12) << 10) | (flags))

#define SATP_SV39 (8 << 60)
#define SATP_SV48 (9 << 60)
#define SATP(mode, asid, root) ((mode) | ((asid) << 44) | ((root) >> 12))

/* PMP */
#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_TOR 0x08
#define PMP_NAPOT 0x18
#define PMP_L 0x80
#define PMP_ADDR_ALL 0x003fffffffffffff

#ifdef __ASSEMBLER__
/* MACHINE MODE HELPERS */
  .macro pmp_open_all
  li t0, PMP_ADDR_ALL
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT | PMP_R | PMP_W | PMP_X
  csrw pmpcfg0, t0
  .endm

  /* Switches to the given address space and drops to S-mode at entry */
  .macro enter_s_mode satp_value, entry
  li t0, \satp_value
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, \entry
  csrw mepc, t0
  mret
  .endm
#endif

#endif

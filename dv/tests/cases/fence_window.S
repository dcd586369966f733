#include "test_macros.h"

/* Each round rewrites two regions of straight-line code and runs each after a fence.i.
   The words of a region are addi t1, t1, imm with an immediate that moves by 31 per
   generation, so that every word differs from the copy the L2 held before the fence. The
   last word jumps to one of 16 pads, another each generation, so the BTB holds the jump
   with an old target and predecode sends fetch to a line that has not been filled since
   a fence. */
#define ROUNDS 150
#define REGION_WORDS 128
#define ADDI_T1 0x00030313
#define JAL_X0 0x6f

  .text

  .globl main
  .balign 4
main:
  addi sp, sp, -32
  sd ra, 0(sp)
  sd s0, 8(sp)
  sd s1, 16(sp)
  li s0, ROUNDS
  li s1, 1
1:
  la a0, region_a
  mv a1, s1
  la a2, pads_a
  call rewrite
  call enter_a
  addi s1, s1, 1
  la a0, region_b
  mv a1, s1
  la a2, pads_b
  call rewrite
  call enter_b
  addi s1, s1, 1
  addi s0, s0, -1
  bnez s0, 1b
  ld ra, 0(sp)
  ld s0, 8(sp)
  ld s1, 16(sp)
  addi sp, sp, 32
  li a0, 0
  ret

  /* REWRITE */
  /* a0 is the region, a1 the generation and a2 the first pad. Words are stored in
     pairs, and the last pair holds one addi and the jump, whose offset stays below
     2 KiB. */
  .balign 4
rewrite:
  li t0, 31
  mul t2, a1, t0
  andi t2, t2, 0x3ff
  slli t2, t2, 20
  li t0, ADDI_T1
  or t2, t2, t0
  li t0, 1 << 20
  add t3, t2, t0
  slli t3, t3, 32
  or t3, t3, t2
  li t4, (2 << 52) | (2 << 20)
  addi t5, a0, 4 * (REGION_WORDS - 2)
2:
  sd t3, 0(a0)
  add t3, t3, t4
  addi a0, a0, 8
  bne a0, t5, 2b
  slli t3, t3, 32
  srli t3, t3, 32
  srli t0, a1, 1
  andi t0, t0, 15
  slli t0, t0, 6
  add t0, t0, a2
  addi t6, a0, 4
  sub t0, t0, t6
  andi t6, t0, 0x7fe
  slli t6, t6, 20
  srli t0, t0, 11
  andi t0, t0, 1
  slli t0, t0, 20
  or t6, t6, t0
  ori t6, t6, JAL_X0
  slli t6, t6, 32
  or t3, t3, t6
  sd t3, 0(a0)
  ret

  /* REGIONS */
  /* Uncompressed, because the rewrite stores whole words. */
  .option push
  .option norvc
  /* The fence.i sits 44 bytes into a line, so the refetch after it starts a block that
     crosses into the region's second line, and every other block of the region crosses
     a line too. */
  .balign 64
  .skip 44
enter_a:
  fence.i
region_a:
  .rept REGION_WORDS - 1
  addi t1, t1, 0
  .endr
  j pads_a

  .balign 64
pads_a:
  .rept 16
  ret
  .balign 64
  .endr

  .balign 4096
  .skip 44
enter_b:
  fence.i
region_b:
  .rept REGION_WORDS - 1
  addi t1, t1, 0
  .endr
  j pads_b

  .balign 64
pads_b:
  .rept 16
  ret
  .balign 64
  .endr
  .option pop

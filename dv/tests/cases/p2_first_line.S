#include "test_macros.h"

#define TARGETS 32
#define EVICTORS 6
#define ROUNDS 600
#define FIRST_SET 8
#define SETS 256
#define LINE 64
#define WAY_BYTES (SETS * LINE)
#define SEED 0x2545f4914f6cdd1d

/* Start offset of target i in its line, and its exit: 0 for a jal, 1 for a taken beq, 2 for a
 * c.j. With LAST_HALFWORD every target is a c.j in the last halfword of its line. */
#ifdef LAST_HALFWORD
#define START(i) 0x3e
#define EXIT_KIND(i) 2
#else
#define START(i) (0x22 + 2 * (((i) * 5) % 14))
#define EXIT_KIND(i) ((i) % 3)
#endif

  .option norvc
  .option norelax
  .text

  /* MAIN */
  /* Each round picks a target at random and jumps to it through one indirect jump, which
   * mispredicts most of the time, so the backend redirects to the target. */
  .globl main
  .balign 4
main:
  li s0, ROUNDS
  li s1, SEED
  la s2, targets
  li s3, 0

round:
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
  srli t1, s1, 20
  andi t1, t1, (TARGETS - 1) * 8
  add t1, s2, t1
  ld t2, 0(t1)
  jr t2

round_done:
  addi s0, s0, -1
  bnez s0, round

  /* CHECK */
  li t0, ROUNDS
  li a0, 0
  beq s3, t0, 1f
  li a0, 1
1:
  ret

  /* TARGETS AND EVICTORS */
  /* Way w of the region holds line s of every set at region + w * WAY_BYTES + s * LINE. Target
   * i starts past the middle of the line in set FIRST_SET + 2 * i and exits in that line, so
   * its 32 bytes reach the next line, which is never executed. Its exit is a jal, a taken beq
   * or a c.j, the last two through a jal at the start of the same line. The target's evictors,
   * one line in each of the other ways of the next set, run after it, so that the next line
   * is out of the L1I when the target comes again. Their jumps and the exits of the other
   * targets keep the micro BTB from holding the target, while the main BTB does. */
  .balign WAY_BYTES
region:
  .set way, 0
  .rept EVICTORS + 1
  .set set, 0
  .rept SETS
  .set target, (set - FIRST_SET) / 2
  .set start, START(target)
  .set kind, EXIT_KIND(target)
  .if way == 0 && set >= FIRST_SET && set < FIRST_SET + 2 * TARGETS && (set - FIRST_SET) % 2 == 0
  /* first line of a target */
  .if kind == 0
  .skip start
  .else
  jal x0, region + WAY_BYTES + (set + 1) * LINE
  .skip start - 4
  .endif
  .if kind == 2
  .rept (0x3e - start) % 4 / 2
  .hword 0x0001
  .endr
  .rept (0x3e - start) / 4
  .hword 0x0013, 0x0000
  .endr
  .option rvc
  c.j region + set * LINE
  .option norvc
  .else
  .rept (0x3c - start) % 4 / 2
  .hword 0x0001
  .endr
  .rept (0x3c - start) / 4
  .hword 0x0013, 0x0000
  .endr
  .if kind == 0
  jal x0, region + WAY_BYTES + (set + 1) * LINE
  .else
  beq zero, zero, region + set * LINE
  .endif
  .endif
  .elseif way == 0 && set > FIRST_SET && set <= FIRST_SET + 2 * TARGETS && (set - FIRST_SET) % 2 == 1
  /* second line of a target, fetched only past a wrong exit */
  .rept LINE / 4
  nop
  .endr
  .elseif way > 0 && set > FIRST_SET && set <= FIRST_SET + 2 * TARGETS && (set - FIRST_SET) % 2 == 1
  /* evictor */
  .if way < EVICTORS
  jal x0, region + (way + 1) * WAY_BYTES + set * LINE
  .skip LINE - 4
  .else
  addi s3, s3, 1
  jal x0, round_done
  .skip LINE - 8
  .endif
  .else
  .skip LINE
  .endif
  .set set, set + 1
  .endr
  .set way, way + 1
  .endr

  /* TARGET TABLE */
  .section .rodata
  .balign 8
targets:
  .set target, 0
  .rept TARGETS
  .dword region + (FIRST_SET + 2 * target) * LINE + START(target)
  .set target, target + 1
  .endr

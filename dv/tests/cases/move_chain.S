#include "test_macros.h"

#define LINES 256
#define STRIDE 3
#define PASSES 8

  .option norvc
  .text

  /* MAIN */
  .globl main
  .balign 4
main:
  li a0, 0
  li t0, PASSES
  j chain
chain_done:
  addi a0, a0, 1
  bltu a0, t0, again
  li a0, 0
  ret
again:
  j chain

  /* CHAIN */
  /* One jump per 64-byte line, so each block uses one line and the 256 lines take every set of
   * the L1I once. Line i jumps to line i + 3 (mod 256), so a pass visits every line once and
   * ends at line 253. Before the predictor knows the jumps, prefetches of the fall-through
   * path bring two lines that are not used for each one that is, and the prefetch buffer fills
   * with unused lines while fetch takes lines from it. The rest of each line is never
   * executed. */
  .balign 64
chain:
  .set line, 0
  .rept LINES
  .if line == (LINES - STRIDE) % LINES
  jal x0, chain_done
  .else
  jal x0, chain + 64 * ((line + STRIDE) % LINES)
  .endif
  .balign 64
  .set line, line + 1
  .endr

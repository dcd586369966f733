  .text

  /* MAIN */
  .globl main
  .balign 4
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s1, 0                      # error count
  li s0, 3                      # rounds

main_round:
  la t3, depths
main_depth:
  lw a0, 0(t3)
  beqz a0, main_mutual
  addi sp, sp, -16
  sd t3, 0(sp)
  mv t4, a0
  sd t4, 8(sp)
  call sum_down
  ld t4, 8(sp)
  ld t3, 0(sp)
  addi sp, sp, 16
  addi t5, t4, 1
  mul t5, t5, t4
  srli t5, t5, 1
  beq a0, t5, 1f
  addi s1, s1, 1
1:
  addi t3, t3, 4
  j main_depth

main_mutual:
  li a0, 90
  li a1, 0
  call ping
  li t5, 0
  li t6, 90
2:
  slli t4, t6, 1
  add t5, t5, t4
  addi t6, t6, -1
  beqz t6, 3f
  add t5, t5, t6
  addi t6, t6, -1
  bnez t6, 2b
3:
  beq a0, t5, 4f
  addi s1, s1, 1
4:
  li a0, 13
  call fib
  li t5, 233
  beq a0, t5, 5f
  addi s1, s1, 1
5:
  addi s0, s0, -1
  bnez s0, main_round

  mv a0, s1
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
  ret

  /* SUM OF 1..N BY NON-TAIL RECURSION */
  .balign 2
sum_down:
  beqz a0, sum_down_zero
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  call sum_down
  ld t0, 0(sp)
  add a0, a0, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
sum_down_zero:
  ret

  /* MUTUAL RECURSION WITH TWO RETURN SITES */
  .balign 4
ping:
  beqz a0, ping_zero
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  call pong
  ld t0, 0(sp)
  slli t0, t0, 1
  add a0, a0, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
ping_zero:
  li a0, 0
  ret

  nop
pong:
  beqz a0, pong_zero
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  jal ping
  ld t0, 0(sp)
  add a0, a0, t0
  ld ra, 8(sp)
  addi sp, sp, 16
  jr ra
pong_zero:
  li a0, 0
  ret

  /* TREE RECURSION */
  .balign 4
fib:
  li t0, 2
  blt a0, t0, fib_leaf
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  mv s0, a0
  addi a0, a0, -1
  call fib
  mv s1, a0
  addi a0, s0, -2
  call fib
  add a0, a0, s1
  ld s1, 8(sp)
  ld s0, 16(sp)
  ld ra, 24(sp)
  addi sp, sp, 32
fib_leaf:
  ret

  .section .rodata
  .balign 4
depths:
  .word 40, 64, 100, 33, 77, 48, 0

// Calls and returns of every kind, within the depth of the return stack

#include "lvf_test.h"

// Step the pseudo-random value in s1 (xorshift)
.macro step_random
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
.endm

// One level of the call chain: a jal call of the next level, a random branch
// whose two paths call different leaves, and a return
.macro level n, next
  .globl level_\n
level_\n:
  addi sp, sp, -16
  sd ra, 8(sp)
  .ifnb \next
  jal ra, level_\next
  .endif
  srli t1, s1, \n
  andi t1, t1, 1
  beqz t1, 1f
  jal ra, leaf_a
  j 2f
1:
  jal ra, leaf_b
2:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 120
  li s1, 0x2545F4914F6CDD1D
  li a0, 0
loop:
  step_random

  // Chain of jal calls, 22 deep
  jal ra, level_1

  // Call and return through x5
  jal t0, leaf_t0

  // Fused auipc and jalr calls to far code, one linking x5
  call far_leaf
  .option push
  .option norelax
3:
  auipc t0, %pcrel_hi(far_leaf_t0)
  jalr t0, %pcrel_lo(3b)(t0)
  .option pop

  // Fused call to a function more than 8 MiB away, which the FTB cannot
  // predict, so that without ITTAGE the back end redirects at the call
  call region_leaf

  // Compressed calls and returns
  la t2, leaf_compressed
  .option push
  .option rvc
  c.jalr t2
  .option pop

  // Indirect call whose target follows the random value
  andi t1, s1, 3
  slli t1, t1, 3
  la t2, leaf_table
  add t2, t2, t1
  ld t2, 0(t2)
  .globl indirect_call
indirect_call:
  jalr ra, 0(t2)

  // Coroutine swaps
  jal ra, coroutine

  addi s0, s0, -1
  bnez s0, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  level 1, 2
  level 2, 3
  level 3, 4
  level 4, 5
  level 5, 6
  level 6, 7
  level 7, 8
  level 8, 9
  level 9, 10
  level 10, 11
  level 11, 12
  level 12, 13
  level 13, 14
  level 14, 15
  level 15, 16
  level 16, 17
  level 17, 18
  level 18, 19
  level 19, 20
  level 20, 21
  level 21, 22
  level 22

  .option push
  .option norvc
leaf_a:
  addi a1, a1, 1
  ret
leaf_b:
  addi a2, a2, 1
  ret
leaf_c:
  addi a3, a3, 1
  ret
leaf_d:
  addi a4, a4, 1
  ret
leaf_t0:
  addi a5, a5, 1
  jr t0
  .option pop

leaf_compressed:
  .option push
  .option rvc
  c.addi a6, 1
  c.jr ra
  .option pop

// Swap between the caller and a coroutine three times each way. A jalr that
// links one of x1 and x5 through the other pops the partner's address and
// pushes its own, and the caller's return address waits below them.
coroutine:
  mv s2, ra
  jal t0, coroutine_body
  addi a7, a7, 1
  jalr t0, 0(ra)
  addi a7, a7, 1
  jalr t0, 0(ra)
  addi a7, a7, 1
  jr ra
coroutine_body:
  addi a7, a7, 1
  jalr ra, 0(t0)
  addi a7, a7, 1
  jalr ra, 0(t0)
  addi a7, a7, 1
  jalr ra, 0(t0)
  mv ra, s2
  ret

  .section .rodata
  .balign 8
leaf_table:
  .dword leaf_a, leaf_b, leaf_c, leaf_d

  .section .far, "ax"
far_leaf:
  addi a1, a1, 1
  ret
far_leaf_t0:
  addi a2, a2, 1
  jr t0

  .section .region16, "ax"
region_leaf:
  addi a3, a3, 1
  ret

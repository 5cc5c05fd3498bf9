// A hot loop with a branch on a pseudo-random bit

#include "lvf_test.h"

  .text
  .globl main
main:
  li s0, 600
  li s1, 0x2545F491
  .align 5
1:
  // Step a xorshift generator
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
  andi t1, s1, 1
  beqz t1, 2f
  addi a0, a0, 1
  addi a1, a1, 3
  j 3f
  .align 5
2:
  addi a2, a2, 1
  addi a3, a3, 5
  .align 5
3:
  addi s0, s0, -1
  bnez s0, 1b
  li a0, 0
  ret

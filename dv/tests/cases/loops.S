// Loops and conditional branches

#include "lvf_test.h"

  .text
  .globl main
main:
  li a0, 0

  // Count down a short loop many times
  li s0, 200
1:
  addi a0, a0, 1
  addi s0, s0, -1
  bnez s0, 1b

  // Nested loops with an inner trip count that changes
  li s1, 12
2:
  mv s2, s1
3:
  add a0, a0, s2
  andi t0, s2, 1
  beqz t0, 4f
  xori a0, a0, 0x55
4:
  addi s2, s2, -1
  bgtz s2, 3b
  addi s1, s1, -1
  bnez s1, 2b

  // Branch patterns of period 2, 3 and 5 inside one loop
  li s3, 300
  li s4, 0
  li s5, 0
  li s6, 0
5:
  addi s4, s4, 1
  andi t1, s4, 1
  bnez t1, 6f
  addi a1, a1, 1
6:
  addi s5, s5, 1
  li t2, 3
  blt s5, t2, 7f
  li s5, 0
  addi a2, a2, 1
7:
  addi s6, s6, 1
  li t3, 5
  bne s6, t3, 8f
  li s6, 0
  addi a3, a3, 1
8:
  addi s3, s3, -1
  bnez s3, 5b

  // Long loop body spanning many blocks
  li s7, 40
9:
  .rept 48
  addi a4, a4, 7
  .endr
  addi s7, s7, -1
  bnez s7, 9b

  li t0, 150
  bne a1, t0, fail
  li a0, 0
  ret

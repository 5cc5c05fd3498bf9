// Straight code and jump chains for redirects into a full queue

#include "lvf_test.h"

#define ITERATIONS 6

  .option push
  .option norvc

  .text
  .globl main
main:
  mv s10, ra
  li s0, ITERATIONS

loop:
  // 96 blocks with no control flow
  .balign 64
  .globl straight_run
straight_run:
  .rept 768
  addi a1, a1, 1
  .endr

  // 80 blocks that each end in a jal to the next, 64 bytes on
  j jump_units
  .balign 64
  .globl jump_units
jump_units:
  .rept 80
  .rept 7
  addi a2, a2, 1
  .endr
  jal zero, 1f
  .rept 8
  nop
  .endr
1:
  .endr

  addi s0, s0, -1
  bnez s0, loop
  mv ra, s10
  li a0, 0
  ret

  .option pop

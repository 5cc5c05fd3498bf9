// Sequential override of the first block after a redirect, with a spill

#include "lvf_test.h"

#define ITERATIONS 96

  .option push
  .option norvc

  .text
  .globl main
main:
  mv s10, ra
  li s0, ITERATIONS

loop:
  // The branch in override_block is taken on one pass in four
  andi s1, s0, 3

  // Give training time to reach the predictors before the next redirect
  .rept 12
  addi t3, t3, 1
  .endr

  // mret is followed by a flush whose target is override_block
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  la t0, override_block
  csrw mepc, t0
  mret

  .balign 64
  .globl override_block
override_block:
  addi a1, a1, 1          // 0
  addi a2, a2, 1          // 2
  addi a3, a3, 1          // 4
  .globl override_branch
override_branch:
  beqz s1, override_taken // 6
  addi a4, a4, 1          // 8
  addi a4, a4, 1          // 10
  addi a4, a4, 1          // 12
  c_addi a5, 1            // 14
  .globl override_spill
override_spill:
  addi a6, a6, 1          // 15, spills into the next block
  .globl override_after
override_after:
  addi a7, a7, 1          // 17
  j next

  .globl override_taken
override_taken:
  addi t4, t4, 1

next:
  addi s0, s0, -1
  bnez s0, loop
  mv ra, s10
  li a0, 0
  ret

  .option pop

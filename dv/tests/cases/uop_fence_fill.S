// fence.i ahead of two-line blocks that it has just cleared

#include "lvf_test.h"

#define ITERATIONS 200

// Windows of nops between each fence.i and its two-line block, which set
// how late the block's fill comes after the fence.i is delivered
#ifndef FILLER_WINDOWS
#define FILLER_WINDOWS 1
#endif

  .text
  .globl main
main:
  li s0, ITERATIONS

  // Each fence.i ends a window, and its two-line block follows the filler.
  // The block was cleared by the other fence.i and not fetched since, so the
  // fetch ahead of each flush misses and fills it.
  .align 5
loop:
  .option push
  .option norvc
  .rept 7
  nop
  .endr
  fence.i
  .rept 8 * FILLER_WINDOWS
  nop
  .endr
  .option pop
  .globl fill_block_0
fill_block_0:
  .rept 15
  c.addi a2, 1
  .endr
  c.j 1f

  .align 5
1:
  .option push
  .option norvc
  .rept 7
  nop
  .endr
  fence.i
  .rept 8 * FILLER_WINDOWS
  nop
  .endr
  .option pop
  .globl fill_block_1
fill_block_1:
  .rept 15
  c.addi a3, 1
  .endr
  c.j 2f

  .align 5
2:
  addi s0, s0, -1
  bnez s0, loop
  li a0, 0
  ret

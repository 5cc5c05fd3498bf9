// fence.i after a store into a line whose fill is in flight

#include "lvf_test.h"

#define ITERATIONS 48

  .option push
  .option norvc

  .text
  .globl main
main:
  mv s10, ra
  la s1, patch
  li s0, ITERATIONS

  // The first fence.i empties the cache, so this line and the patch line
  // that the jump predicts are read from the L2 together. Nothing holds the
  // store back, and when the patch line is the slower of the two, the
  // second fence.i meets its fill in flight with the bytes from before the
  // store. Both fences and the jump sit in this line, so their block never
  // waits for the patch line.
  .balign 64
loop:
  fence.i
  slli t2, s0, 20
  ori t2, t2, 0x513
  sw t2, 0(s1)
  fence.i
  j patch

  .balign 64
  .globl patch
patch:
  addi a0, zero, 0
  bne a0, s0, fail
  addi s0, s0, -1
  bnez s0, loop

  mv ra, s10
  li a0, 0
  ret

  .option pop

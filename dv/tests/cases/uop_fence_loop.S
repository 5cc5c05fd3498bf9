// fence.i ahead of a hot loop that runs with no other redirect

#include "lvf_test.h"

#define PASSES 10
#define ITERATIONS 40

  .text
  .globl main
main:
  li s1, PASSES

  // Clear every line, then run the loop in a window of the reach monitor.
  // Its branches are trained after the first pass, so the fence.i is the
  // last redirect before the loop refills the micro-op cache.
pass:
  fence.i
  li s0, ITERATIONS
  .globl uop_begin
uop_begin:
  .align 5
loop:
  c.addi a0, 1
  j 1f
  .align 5
1:
  c.addi a0, 1
  j 2f
  .align 5
2:
  c.addi a1, 1
  addi s0, s0, -1
  bnez s0, loop
  .globl uop_end
uop_end:
  addi s1, s1, -1
  bnez s1, pass
  li a0, 0
  ret

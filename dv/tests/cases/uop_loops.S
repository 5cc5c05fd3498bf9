// Tight loops of 1 to 8 blocks, each started from an empty micro-op cache

#include "lvf_test.h"

// A loop of count blocks, 32 bytes apart, run s0 times, then a return
.macro tight_loop name, count
  .align 6
\name:
  .if \count > 1
  .rept \count - 1
  c.addi a0, 1
  j 1f
  .align 5
1:
  .endr
  .endif
  c.addi a1, 1
  addi s0, s0, -1
  bnez s0, \name
  ret
.endm

  .text
  .globl main
main:
  mv s10, ra
  la s1, loop_table
  li s2, 8

  // Clear every line, then run one loop in a window of the reach monitor
1:
  ld a7, 0(s1)
  fence.i
  li s0, 40
  call run_loop
  addi s1, s1, 8
  addi s2, s2, -1
  bnez s2, 1b
  mv ra, s10
  li a0, 0
  ret

run_loop:
  mv s6, ra
  .globl uop_begin
uop_begin:
  jalr a7
  .globl uop_end
uop_end:
  mv ra, s6
  ret

  tight_loop loop_1, 1
  tight_loop loop_2, 2
  tight_loop loop_3, 3
  tight_loop loop_4, 4
  tight_loop loop_5, 5
  tight_loop loop_6, 6
  tight_loop loop_7, 7
  tight_loop loop_8, 8

  .section .rodata
  .align 3
loop_table:
  .dword loop_1, loop_2, loop_3, loop_4, loop_5, loop_6, loop_7, loop_8

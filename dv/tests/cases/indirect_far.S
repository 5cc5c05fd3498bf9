// Switch tables and virtual calls whose targets follow the branch history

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

// A switch case and a method in one far region
.macro region name, case, method
  .section .\name, "ax"
  .globl \case
\case:
  addi a3, a3, 1
  la t3, switch_done
  jr t3
  .globl \method
\method:
  addi a4, a4, 1
  ret
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 500
  li s1, 0x9E3779B97F4A7C15
  li a0, 0
loop:
  step_random

  // Two branches on random bits, whose outcomes pick the targets below
  andi t1, s1, 1
  beqz t1, 1f
  addi a1, a1, 1
1:
  andi t2, s1, 2
  beqz t2, 2f
  addi a2, a2, 1
2:
  // Switch on both outcomes
  andi t1, s1, 3
  slli t1, t1, 3
  la t2, case_table
  add t2, t2, t1
  ld t2, 0(t2)
  .globl switch_jump
switch_jump:
  jr t2
switch_done:

  // Virtual call on the same outcomes in another order
  xori t1, t1, 0x18
  la t2, method_table
  add t2, t2, t1
  ld t2, 0(t2)
  .globl virtual_call
virtual_call:
  jalr ra, 0(t2)

  addi s0, s0, -1
  bnez s0, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .section .rodata
  .balign 8
case_table:
  .dword case_0, case_1, case_2, case_3
method_table:
  .dword method_0, method_1, method_2, method_3

  region region16, case_0, method_2
  region region25, case_1, method_3
  region region34, case_2, method_0
  region region43, case_3, method_1

// Indirect jump whose target follows branch outcomes older than four branches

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

// A conditional branch that is always taken, which shifts a constant 1 into
// the global history and ends its block
.macro taken_branch
  beq zero, zero, 1f
  nop
1:
.endm

  .text
  .globl main
main:
  li s0, 800
  li s1, 0x9E3779B97F4A7C15
  la s2, long_targets
  li a0, 0
loop:
  step_random

  // Two branches on random bits, which pick the target below
  andi t1, s1, 1
  beqz t1, 1f
  addi a1, a1, 1
1:
  andi t2, s1, 2
  beqz t2, 2f
  addi a2, a2, 1
2:
  // Ten taken branches push the two outcomes past the four-bit history of
  // the shorter table, and keep them inside the 21 bits of the longest
  .rept 10
  taken_branch
  .endr

  // Jump on both outcomes
  andi t1, s1, 3
  slli t1, t1, 3
  add t1, t1, s2
  ld t1, 0(t1)
  .globl long_jump
long_jump:
  jr t1
long_done:
  addi s0, s0, -1
  bnez s0, loop
  li a0, 0
  ret

  .balign 8
long_target_0:
  addi a3, a3, 1
  j long_done
  .balign 8
long_target_1:
  addi a4, a4, 1
  j long_done
  .balign 8
long_target_2:
  addi a5, a5, 1
  j long_done
  .balign 8
long_target_3:
  addi a6, a6, 1
  j long_done

  .section .rodata
  .balign 8
long_targets:
  .dword long_target_0, long_target_1, long_target_2, long_target_3

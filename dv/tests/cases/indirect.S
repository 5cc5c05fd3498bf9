// Indirect jumps through a table with changing targets

#include "lvf_test.h"

  .text
  .globl main
main:
  li s0, 400
  li s1, 0
  la s2, targets
1:
  // Pick a target from a pattern of period 5 over eight entries
  addi s1, s1, 3
  li t0, 5
  remu t1, s1, t0
  slli t1, t1, 3
  add t1, t1, s2
  ld t2, 0(t1)
  jr t2
back:
  addi s0, s0, -1
  bnez s0, 1b
  li a0, 0
  ret

  .align 3
target_0:
  addi a0, a0, 1
  j back
target_1:
  c.addi a1, 1
  c.j back
target_2:
  addi a2, a2, 1
  addi a2, a2, 1
  j back
  .align 5
target_3:
  c.nop
  addi a3, a3, 1
  j back
target_4:
  addi a4, a4, 1
  jal x0, back

  .section .rodata
  .align 3
targets:
  .dword target_0, target_1, target_2, target_3, target_4

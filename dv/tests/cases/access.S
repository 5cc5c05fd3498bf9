// Access faults outside memory and non-canonical targets in bare mode

#include "lvf_test.h"

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  li s0, 3
1:
  resume_at 2f, t0
  li t1, 0x90000000
  jalr t1
2:
  resume_at 3f, t1
  li t1, 0x0000900000000000
  jalr t1
3:
  resume_at 4f, t1
  li t1, 0x0001000000000000
  jalr t1
4:
  resume_at 5f, t1
  li t1, 0xFFFFFFFF80000000
  jalr t1
5:
  addi s0, s0, -1
  bnez s0, 1b
  expect_traps 12, t0
  mv ra, s10
  li a0, 0
  ret

  resume_handler


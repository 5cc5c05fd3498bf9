// Far calls and returns through auipc and jalr

#include "lvf_test.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 50
  li a0, 0
1:
  call far_one
  call far_two
  addi s0, s0, -1
  bnez s0, 1b

  // A far tail call that returns to the caller of this loop
  li s0, 20
2:
  call near_tail
  addi s0, s0, -1
  bnez s0, 2b

  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

near_tail:
  addi a2, a2, 1
  tail far_leaf

  .section .far, "ax"
far_one:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, 1
  call near_leaf
  call far_leaf
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

far_two:
  addi sp, sp, -16
  sd ra, 8(sp)
  call far_one
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

far_leaf:
  addi a1, a1, 1
  ret

  .text
near_leaf:
  addi a3, a3, 1
  ret

// A hot two-line block alone in its micro-op cache set, for parity flips

#include "lvf_test.h"

  .text
  .globl main
main:
  mv s10, ra

  // Start from an empty micro-op cache, so set 31 holds only the routine
  fence.i
  li s0, 400
1:
  call hot

  // Eight more blocks, so that the loop is long enough that a refill of
  // the hot block never lands on its next lookup
  .rept 8
  c.addi a0, 1
  j 2f
  .align 5
2:
  .endr
  addi s0, s0, -1
  bnez s0, 1b
  mv ra, s10
  li a0, 0
  ret

  // Set index 31: start PC bits 9:5 all ones
  .align 10
  .skip 0x3E0
hot:
  c.addi a1, 1
  c.addi a2, 1
  addi a3, a3, 1
  c.addi a4, 1
  c.addi a5, 1
  ret
  .rept 9
  c.nop
  .endr

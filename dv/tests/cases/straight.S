// Straight-line code

#include "lvf_test.h"

  .text
  .globl main
main:
  .option push
  .option norvc
  li a0, 0
  .rept 400
  addi a1, a1, 3
  xor a2, a2, a1
  add a3, a3, a2
  sub a4, a4, a1
  .endr
  .option pop
  .rept 200
  c.addi a1, 1
  c.add a2, a1
  add a3, a3, a2
  .endr
  li a0, 0
  ret

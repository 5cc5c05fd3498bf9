// Periodic and globally correlated branch patterns

#include "lvf_test.h"

// Branch taken once every period iterations, counted in reg
.macro periodic reg, period
  addi \reg, \reg, 1
  li t0, \period
  blt \reg, t0, 1f
  li \reg, 0
  addi a0, a0, 1
1:
.endm

  .text
  .globl main
main:
  li s0, 2500
  li a0, 0
2:
  periodic s1, 2
  periodic s2, 3
  periodic s3, 5
  periodic s4, 7
  periodic s5, 11
  periodic s6, 13
  periodic s7, 16

  // Taken when exactly one of the period 2 and period 3 branches was taken
  seqz t1, s1
  seqz t2, s2
  xor t3, t1, t2
  beqz t3, 3f
  addi a1, a1, 1
3:
  // Taken when the period 5 and period 7 counters are both even
  or t4, s3, s4
  andi t4, t4, 1
  bnez t4, 4f
  addi a2, a2, 1
4:
  addi s0, s0, -1
  bnez s0, 2b
  li a0, 0
  ret

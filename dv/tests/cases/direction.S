// Periodic and globally correlated branch patterns

#include "lvf_test.h"

// Branch that falls through once every period iterations, counted in reg.
// The branch is labelled so that the testbench can report it alone.
.macro periodic reg, period
  addi \reg, \reg, 1
  li t0, \period
  .globl direction_period_\period
direction_period_\period:
  blt \reg, t0, 1f
  li \reg, 0
  addi a0, a0, 1
1:
.endm

  .text
  .globl main
main:
  li s0, 1500
  li a0, 0
2:
  periodic s1, 2
  periodic s2, 3
  periodic s3, 5
  periodic s4, 7
  periodic s5, 11
  periodic s6, 13
  periodic s7, 16
  periodic s8, 1
  periodic s9, 4
  periodic s10, 6
  periodic s11, 8
  periodic a3, 9
  periodic a4, 10
  periodic a5, 12
  periodic a6, 14
  periodic a7, 15

  // Falls through when exactly one of the period 2 and period 3 branches fell through
  seqz t1, s1
  seqz t2, s2
  xor t3, t1, t2
  .globl direction_correlated_1
direction_correlated_1:
  beqz t3, 3f
  addi a1, a1, 1
3:
  // Falls through when the period 5 and period 7 counters are both even
  or t4, s3, s4
  andi t4, t4, 1
  .globl direction_correlated_2
direction_correlated_2:
  bnez t4, 4f
  addi a2, a2, 1
4:
  // Falls through when the period 4 and period 6 branches both fell through
  or t5, s9, s10
  .globl direction_correlated_3
direction_correlated_3:
  bnez t5, 5f
  addi a1, a1, 1
5:
  addi s0, s0, -1
  bnez s0, 2b
  li a0, 0
  ret

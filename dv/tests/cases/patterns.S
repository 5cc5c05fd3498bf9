// Periodic patterns other than loop exits

#include "lvf_test.h"

// Branch that follows one period of pattern (T taken, N not taken) at
// iteration s1 modulo the period, and leaves its outcome in save
.macro periodic index, pattern, save
  .set pattern_mask, 0
  .set pattern_period, 0
  .irpc outcome, \pattern
    .ifc \outcome, T
      .set pattern_mask, pattern_mask | (1 << pattern_period)
    .endif
    .set pattern_period, pattern_period + 1
  .endr
  li t0, pattern_period
  remu t0, s1, t0
  li t1, pattern_mask
  srl t1, t1, t0
  andi \save, t1, 1
  .globl pattern_\index
pattern_\index:
  bnez \save, 1f
  addi a1, a1, 1
1:
.endm

// Pattern branches, their periods and patterns:
//    1   7   TTNTNNN           9   9   TTNNTNTTN
//    2   2   TN               10  16   TTNTNNTNTTTNNNNT
//    3  12   TNNTNTTTNNTN     11   6   TNTTNN
//    4   5   TTNTN            12  13   TTTNNTNTNNTTN
//    5  16   TNTTNNNTTTTNTNNT 13   8   TNNTTNTN
//    6   3   TNN              14  15   TTNNNTNTTTNTNNT
//    7  10   TNTTTNNTNN       15  11   TTNTNNTTTNN
//    8  14   TNTNNTTTNTTNNN   16   4   TTNN
  .text
  .globl main
main:
  li s0, 1200
  li s1, 0
2:
  periodic 1, TTNTNNN, s2
  periodic 2, TN, s3

  // Taken when exactly one of the two branches above was taken
  xor t2, s2, s3
  .globl correlated_1
correlated_1:
  bnez t2, 3f
  addi a2, a2, 1
3:
  periodic 3, TNNTNTTTNNTN, t3
  periodic 4, TTNTN, s4
  periodic 5, TNTTNNNTTTTNTNNT, s5

  // Taken when the period 5 and the first period 16 branches were both taken
  and t2, s4, s5
  .globl correlated_2
correlated_2:
  bnez t2, 4f
  addi a2, a2, 1
4:
  periodic 6, TNN, t3
  periodic 7, TNTTTNNTNN, t3
  periodic 8, TNTNNTTTNTTNNN, t3

  // Run an inner loop 2, 3 or 4 times, with a branch on the parity of its count
  li t0, 3
  remu s6, s1, t0
  addi s6, s6, 2
  mv s7, s6
5:
  andi t2, s7, 1
  .globl nested_2
nested_2:
  bnez t2, 6f
  addi a3, a3, 1
6:
  addi s7, s7, -1
  .globl nested_1
nested_1:
  bnez s7, 5b

  // Taken when the inner loop ran 3 times
  addi t2, s6, -3
  .globl correlated_3
correlated_3:
  beqz t2, 7f
  addi a2, a2, 1
7:
  periodic 9, TTNNTNTTN, t3
  periodic 10, TTNTNNTNTTTNNNNT, t3
  periodic 11, TNTTNN, t3
  periodic 12, TTTNNTNTNNTTN, t3
  periodic 13, TNNTTNTN, t3
  periodic 14, TTNNNTNTTTNTNNT, t3
  periodic 15, TTNTNNTTTNN, t3
  periodic 16, TTNN, t3

  addi s1, s1, 1
  addi s0, s0, -1
  bnez s0, 2b
  li a0, 0
  ret

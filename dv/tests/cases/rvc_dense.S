// Compressed code with 32-bit instructions across block boundaries

#include "lvf_test.h"

  .text
  .globl main
main:
  li s0, 60
  li a0, 0

  // Hot loop: the 32-bit adds fall on odd parcels, so some cross a 32-byte block
  .align 5
1:
  c.addi a0, 1
  addi a1, a1, 3
  c.mv a2, a1
  c.add a2, a0
  addi a3, a3, 5
  c.addi a4, 2
  addi a5, a5, 1
  c.slli a2, 1
  c.srli a2, 1
  addi a3, a3, -1
  c.nop
  c.addi a4, -1
  addi a5, a5, 2
  c.mv t0, a2
  addi t1, t1, 1
  c.addi a0, 1
  addi a1, a1, 1
  c.andi a2, 15
  addi a3, a3, 4
  c.addi a4, 3
  addi a5, a5, 1
  c.li t2, 5
  addi t1, t1, 2
  c.addi a0, -1
  addi a1, a1, 2
  c.sub a2, a3
  addi a3, a3, 1
  c.xor a4, a5
  addi a5, a5, 3
  c.or a2, a4
  addi t1, t1, 1
  c.and a2, a3
  addi s0, s0, -1
  c.bnez s0, 1b

  // The same instructions shifted by one parcel
  li s0, 60
  c.nop
  .align 5
  c.nop
2:
  addi a1, a1, 3
  c.mv a2, a1
  addi a3, a3, 5
  c.addi a4, 2
  addi a5, a5, 1
  c.addi a0, 1
  addi a1, a1, 1
  c.addi a4, 3
  addi a5, a5, 1
  c.li t2, 5
  addi t1, t1, 2
  c.addi a0, -1
  addi a1, a1, 2
  c.addiw a2, 1
  addi a3, a3, 1
  c.slli a4, 3
  addi a5, a5, 3
  c.srai a2, 1
  addi t1, t1, 1
  addi s0, s0, -1
  c.bnez s0, 2b

  // Straight compressed code with calls through c.jalr
  mv s2, ra
  la s1, leaf
  li s0, 40
3:
  c.jalr s1
  c.addi s0, -1
  c.bnez s0, 3b
  mv ra, s2
  li a0, 0
  ret

  .align 4
  c.nop
leaf:
  c.addi a0, 1
  addi a1, a1, 1
  c.addi a0, 1
  c.jr ra

// Hot loop over five cache lines and a routine in the same sets

#include "lvf_test.h"

  .text
  .globl main
main:
  li a1, 0
  li a2, 0
  li a4, 0
  li a5, 0
  li s0, 800

  // Start the loop 34 bytes into a line, so that blocks end in the next line
  .balign 64
  .rept 17
  c.nop
  .endr

  .globl parity_hot
parity_hot:
  .rept 10
  addi a1, a1, 300
  c.add a2, a1
  xor t3, t3, a2
  c.addi a4, 1
  .endr
  jal t0, parity_partner
  .rept 10
  addi a1, a1, 300
  c.add a2, a1
  xor t3, t3, a2
  c.addi a4, 1
  .endr
  addi s0, s0, -1
  bnez s0, parity_hot

  .globl parity_hot_end
parity_hot_end:
  // Check the step counts
  li t1, 16000
  bne a4, t1, fail
  li t1, 448000
  bne a5, t1, fail
  li a0, 0
  ret

  // Place the routine one cache way above the loop, so that it shares its sets
  .org parity_hot + 0x4000
  .globl parity_partner
parity_partner:
  .rept 8
  addi a5, a5, 70
  .endr
  jr t0

  .globl parity_partner_end
parity_partner_end:

// Self-modifying code and fence.i while the old micro-op lines are hot

#include "lvf_test.h"

#define LI_A0(value) (0x00000513 | ((value) << 20))
#define C_LI_A0(value) (0x4501 | ((value) << 2))
#define C_LI_A1(value) (0x4581 | ((value) << 2))
#define C_NOP 0x0001

  .text
  .globl main
main:
  mv s10, ra

  // Make both routines hot, then rewrite a 32-bit op in line 0
  li s5, 1
  li s7, 3
  call run_hot
  la t1, patch_site
  li t2, LI_A0(5)
  sw t2, 0(t1)
  fence.i
  li s5, 5
  call run_hot

  // Rewrite it as two compressed ops, which moves the op boundaries
  li t2, (C_LI_A0(7) | (C_NOP << 16))
  sw t2, 0(t1)
  fence.i
  li s5, 7
  call run_hot

  // Rewrite an op in line 1 of a two-line block
  la t1, dense_site
  li t2, C_LI_A1(9)
  sh t2, 0(t1)
  fence.i
  li s7, 9
  call run_hot

  // Rewrite right after a call of the hot routine, so its fill may still
  // be in flight when the fence.i redirect arrives
  li s1, 12
  la t1, patch_site
1:
  call patch
  bne a0, s5, fail
  andi t3, s1, 1
  li t2, (C_LI_A0(11) | (C_NOP << 16))
  li s5, 11
  bnez t3, 2f
  li t2, LI_A0(13)
  li s5, 13
2:
  sw t2, 0(t1)
  fence.i
  call patch
  bne a0, s5, fail
  addi s1, s1, -1
  bnez s1, 1b

  mv ra, s10
  li a0, 0
  ret

  // One window of the reach monitor: call both routines many times
run_hot:
  mv s6, ra
  li s0, 24
  .globl uop_begin
uop_begin:
  call patch
  bne a0, s5, fail
  call dense
  bne a1, s7, fail
  addi s0, s0, -1
  bnez s0, uop_begin
  .globl uop_end
uop_end:
  mv ra, s6
  ret

  .align 5
patch:
  .option push
  .option norvc
  nop
  nop
  nop
  nop
patch_site:
  li a0, 1
  nop
  ret
  .option pop

  // Sixteen compressed ops in one window, two lines
  .align 5
dense:
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
dense_site:
  c.li a1, 3
  c.addi a5, 1
  c.addi a2, 1
  c.addi a3, 1
  c.jr ra

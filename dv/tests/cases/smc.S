// Self-modifying code and fence.i

#include "lvf_test.h"

#define LI_A0(value) (0x00000513 | ((value) << 20))
#define C_LI_A0(value) (0x4501 | ((value) << 2))

  .text
  .globl main
main:
  mv s10, ra

  // Warm the patch site, then rewrite it with a 32-bit instruction
  li s0, 30
1:
  call patch
  li t0, 1
  bne a0, t0, fail
  addi s0, s0, -1
  bnez s0, 1b

  la t1, patch_site
  li t2, LI_A0(5)
  sw t2, 0(t1)
  fence.i
  li s0, 30
2:
  call patch
  li t0, 5
  bne a0, t0, fail
  addi s0, s0, -1
  bnez s0, 2b

  // Rewrite as two compressed instructions, which moves the boundaries
  li t2, (C_LI_A0(7) | (0x0001 << 16))
  sw t2, 0(t1)
  fence.i
  li s0, 30
3:
  call patch
  li t0, 7
  bne a0, t0, fail
  addi s0, s0, -1
  bnez s0, 3b

  // Rewrite a whole block of compressed and 32-bit instructions in a loop
  li s1, 6
4:
  la t1, block_site
  li t3, 24
  andi t4, s1, 1
5:
  beqz t4, 6f
  li t2, 0x00150513
  sw t2, 0(t1)
  addi t1, t1, 4
  addi t3, t3, -4
  j 7f
6:
  li t2, 0x05050505
  sw t2, 0(t1)
  addi t1, t1, 4
  addi t3, t3, -4
7:
  bnez t3, 5b
  fence.i
  li a0, 0
  li s0, 20
8:
  call block
  addi s0, s0, -1
  bnez s0, 8b
  addi s1, s1, -1
  bnez s1, 4b

  mv ra, s10
  li a0, 0
  ret

  .align 5
  .option push
  .option norvc
patch:
  nop
  nop
  nop
  nop
  nop
  nop
patch_site:
  li a0, 1
  nop
  ret

  .align 5
block:
block_site:
  .rept 6
  addi a0, a0, 1
  .endr
  ret
  .option pop

// Stale FTB fall-through after code is rewritten

#include "lvf_test.h"

// Each image is 64 bytes and reaches outside itself only through ret, so it
// runs the same wherever it is copied. Parcel numbers are in the comments.

// Branches at parcels 4, 8 and 12. Once all three have been taken the FTB
// entry keeps 4 and 8 and ends the block at parcel 12.
.macro image_cut12_old
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  bnez s2, 1f             // 4
  addi a2, a2, 1          // 6
  bnez s3, 2f             // 8
  addi a2, a2, 1          // 10
  bnez s4, 3f             // 12
  addi a3, a3, 1          // 14
  ret                     // 16
1:
  addi a4, a4, 1
  ret
2:
  addi a5, a5, 1
  ret
3:
  addi a6, a6, 1
  ret
  nop
.endm

// No branch, and a 4-byte addi across parcels 11 and 12
.macro image_cut12_new
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  addi a2, a2, 1          // 4
  addi a2, a2, 1          // 6
  addi a2, a2, 1          // 8
  c_addi a3, 1            // 10
  addi a4, a4, 1          // 11
  c_addi a3, 1            // 13
  addi a5, a5, 1          // 14
  ret                     // 16
  .rept 7
  nop
  .endr
.endm

// A 4-byte jal at parcel 15, which gives the entry a fall-through of 17
.macro image_cut17_jump
  .rept 7
  addi a1, a1, 1          // 0 to 12
  .endr
  c_addi a2, 1            // 14
  jal zero, 1f            // 15
  addi a3, a3, 1          // 17
  ret                     // 19
1:
  addi a4, a4, 1          // 21
  ret                     // 23
  .rept 7
  .2byte 0x0001
  .endr
.endm

// The same with a branch in the jal's place, so the slot becomes a branch
// and the entry keeps its fall-through of 17
.macro image_cut17_branch
  .rept 7
  addi a1, a1, 1
  .endr
  c_addi a2, 1
  bnez s5, 1f
  addi a3, a3, 1
  ret
1:
  addi a4, a4, 1
  ret
  .rept 7
  .2byte 0x0001
  .endr
.endm

// A 2-byte op at parcel 15, so the block ends at parcel 16 and the op at
// parcel 16 follows it
.macro image_cut17_new
  .rept 7
  addi a1, a1, 1          // 0 to 12
  .endr
  c_addi a2, 1            // 14
  c_addi a3, 1            // 15
  addi a5, a5, 1          // 16
  ret                     // 18
  .rept 6
  nop
  .endr
.endm

#define ROUNDS 4

  .option push
  .option norvc

  .text
  .globl main
main:
  mv s10, ra
  li s0, ROUNDS

round:
  // Train the three-branch entry of cut12_block
  la a0, cut12_block
  la a1, cut12_old
  call copy_image
  fence.i
  li s2, 1
  li s3, 0
  li s4, 0
  call cut12_block
  li s2, 0
  li s1, 4
1:
  call cut12_block
  addi s1, s1, -1
  bnez s1, 1b
  li s3, 1
  call cut12_block
  li s3, 0
  li s1, 4
2:
  call cut12_block
  addi s1, s1, -1
  bnez s1, 2b
  li s4, 1
  call cut12_block
  li s4, 0
  li s1, 6
3:
  call cut12_block
  addi s1, s1, -1
  bnez s1, 3b

  // Rewrite it without branches and run it on the stale entry
  la a0, cut12_block
  la a1, cut12_new
  call copy_image
  fence.i
  li s1, 2
4:
  call cut12_block
  addi s1, s1, -1
  bnez s1, 4b

  // Train cut17_block to a branch slot at parcel 15 with fall-through 17
  la a0, cut17_block
  la a1, cut17_jump
  call copy_image
  fence.i
  li s1, 3
5:
  call cut17_block
  addi s1, s1, -1
  bnez s1, 5b
  la a0, cut17_block
  la a1, cut17_branch
  call copy_image
  fence.i
  li s5, 1
  call cut17_block
  li s5, 0
  li s1, 6
6:
  call cut17_block
  addi s1, s1, -1
  bnez s1, 6b

  // Rewrite it so the block ends at parcel 16, and run it
  la a0, cut17_block
  la a1, cut17_new
  call copy_image
  fence.i
  li s1, 2
7:
  call cut17_block
  addi s1, s1, -1
  bnez s1, 7b

  addi s0, s0, -1
  bnez s0, round
  mv ra, s10
  li a0, 0
  ret

// Copy a 64-byte image to a block
  copy_image_routine

  .balign 64
  .globl cut12_block
cut12_block:
  image_cut12_old
  .globl cut17_block
cut17_block:
  image_cut17_jump

  // Where each stale entry sends the next block, and where the rewritten
  // code continues after the cut
  .globl cut12_stale_next, cut12_after, cut17_stale_next, cut17_after
  .set cut12_stale_next, cut12_block + 24
  .set cut12_after, cut12_block + 26
  .set cut17_stale_next, cut17_block + 34
  .set cut17_after, cut17_block + 32

  .section .rodata
  .balign 64
cut12_old:
  image_cut12_old
cut12_new:
  image_cut12_new
cut17_jump:
  image_cut17_jump
cut17_branch:
  image_cut17_branch
cut17_new:
  image_cut17_new

  .option pop

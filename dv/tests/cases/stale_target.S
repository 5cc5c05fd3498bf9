// Stale FTB targets after code is rewritten

#include "lvf_test.h"

// Each image is 64 bytes and leaves only through ret, so it runs the same
// wherever it is copied. The images of one pair differ only in the target of
// the jump or branch at parcel 4. A landing adds 1 to a3 (first) or a4
// (second), which main checks after every run.

.macro image cfi:vararg
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  \cfi                    // 4
  addi a2, a2, 1          // 6
  addi a2, a2, 1          // 8
  ret                     // 10
1:
  addi a3, a3, 1          // 12
  ret                     // 14
2:
  addi a4, a4, 1          // 16
  ret                     // 18
  .rept 6
  nop
  .endr
.endm

// A jal at parcel 2, ahead of the slot that the FTB keeps at parcel 4
.macro image_jal_early
  addi a1, a1, 1          // 0
  jal zero, 2f            // 2
  addi a2, a2, 1          // 4
  addi a2, a2, 1          // 6
  addi a2, a2, 1          // 8
  ret                     // 10
  addi a3, a3, 1          // 12
  ret                     // 14
2:
  addi a4, a4, 1          // 16
  ret                     // 18
  .rept 6
  nop
  .endr
.endm

#define ROUNDS 4
#define TRAIN_CALLS 5
#define STALE_CALLS 3

// Call the block count times and check how often each landing was reached
.macro run_block count, first, second
  li a3, 0
  li a4, 0
  li s1, \count
1:
  jalr ra, 0(a0)
  addi s1, s1, -1
  bnez s1, 1b
  li t0, \first
  bne a3, t0, fail
  li t0, \second
  bne a4, t0, fail
.endm

  .option push
  .option norvc

  .text
  .globl main
main:
  mv s10, ra
  li s2, 1
  li s0, ROUNDS

round:
  // Train a jal to the first landing, then move its target to the second
  la a0, jal_block
  load_image jal_first
  run_block TRAIN_CALLS, TRAIN_CALLS, 0
  load_image jal_second
  run_block STALE_CALLS, 0, STALE_CALLS

  // And back again, with the entry now trained on the second landing
  load_image jal_first
  run_block STALE_CALLS, STALE_CALLS, 0

  // The same with a taken branch
  la a0, branch_block
  load_image branch_first
  run_block TRAIN_CALLS, TRAIN_CALLS, 0
  load_image branch_second
  run_block STALE_CALLS, 0, STALE_CALLS
  load_image branch_first
  run_block STALE_CALLS, STALE_CALLS, 0

  // Put an unpredicted jal ahead of the trained one
  la a0, early_block
  load_image jal_first
  run_block TRAIN_CALLS, TRAIN_CALLS, 0
  load_image jal_early
  run_block STALE_CALLS, 0, STALE_CALLS

  addi s0, s0, -1
  bnez s0, round
  mv ra, s10
  li a0, 0
  ret

// Copy a 64-byte image to a block
  copy_image_routine

  .balign 64
  .globl jal_block
jal_block:
  .fill 16, 4, 0x00000013
  .globl branch_block
branch_block:
  .fill 16, 4, 0x00000013
  .globl early_block
early_block:
  .fill 16, 4, 0x00000013

  .section .rodata
  .balign 64
jal_first:
  image jal zero, 1f
jal_second:
  image jal zero, 2f
  // Branches taken on s2, which main keeps at 1
branch_first:
  image bnez s2, 1f
branch_second:
  image bnez s2, 2f
jal_early:
  image_jal_early

  .option pop

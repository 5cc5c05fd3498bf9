// Stale block ends that fall inside a fused pair

#include "lvf_test.h"

// Each image is 64 bytes and leaves only through ret, so it runs the same
// wherever it is copied. Parcel numbers are in the comments. An old image
// trains the FTB, and the new image put in its place after fence.i holds a
// fused pair where the trained entry ends the block.

// A branch at parcel 4 that is always taken (s2 is 1)
.macro image_branch4
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  bnez s2, 1f             // 4
  addi a2, a2, 1          // 6
  addi a2, a2, 1          // 8
  ret                     // 10
1:
  addi a3, a3, 1          // 12
  ret                     // 14
  .rept 8
  nop
  .endr
.endm

// A jal at parcel 4, which the FTB keeps in slot 1 with slot 0 empty
.macro image_jal4
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  jal zero, 1f            // 4
  addi a2, a2, 1          // 6
  addi a2, a2, 1          // 8
  ret                     // 10
1:
  addi a3, a3, 1          // 12
  ret                     // 14
  .rept 8
  nop
  .endr
.endm

// lui and addi at parcels 4 and 6, the taken offset on the first
.macro image_lui_first
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  lui t1, 0x12            // 4
  addi t1, t1, 0x34       // 6
  add a5, a5, t1          // 8
  addi a2, a2, 1          // 10
  ret                     // 12
  .rept 9
  nop
  .endr
.endm

// lui and addi at parcels 2 and 4, the taken offset on the second
.macro image_lui_second
  addi a1, a1, 1          // 0
  lui t1, 0x23            // 2
  addiw t1, t1, 0x45      // 4
  add a5, a5, t1          // 6
  addi a2, a2, 1          // 8
  ret                     // 10
  .rept 10
  nop
  .endr
.endm

// auipc and jalr at parcels 4 and 6, jumping to parcel 10
.macro image_auipc_jalr
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  auipc t1, 0             // 4
  jalr zero, 12(t1)       // 6
  addi a4, a4, 1          // 8
  addi a2, a2, 1          // 10
  ret                     // 12
  .rept 9
  nop
  .endr
.endm

// slli and srli at parcels 4 and 6
.macro image_shift
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  slli t1, a1, 7          // 4
  srli t1, t1, 7          // 6
  add a5, a5, t1          // 8
  ret                     // 10
  .rept 10
  nop
  .endr
.endm

// Compressed lui and addi at parcels 4 and 5
.macro image_rvc
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  .option push
  .option rvc
  c.lui t1, 3             // 4
  c.addi t1, 5            // 5
  .option pop
  add a5, a5, t1          // 6
  ret                     // 8
  .rept 11
  nop
  .endr
.endm

// Branches at parcels 4, 8 and 12. Once all three have been taken the FTB
// entry keeps 4 and 8 and ends the block at parcel 12.
.macro image_cut_old
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  bnez s3, 1f             // 4
  addi a2, a2, 1          // 6
  bnez s4, 2f             // 8
  addi a2, a2, 1          // 10
  bnez s5, 3f             // 12
  addi a3, a3, 1          // 14
  ret                     // 16
1:
  addi a4, a4, 1
  ret
2:
  addi a4, a4, 1
  ret
3:
  addi a4, a4, 1
  ret
  nop
.endm

// lui and addi at parcels 10 and 12, across the trained fall-through
.macro image_cut_new
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  addi a2, a2, 1          // 4
  addi a2, a2, 1          // 6
  addi a2, a2, 1          // 8
  lui t1, 0x34            // 10
  addi t1, t1, 0x56       // 12
  add a5, a5, t1          // 14
  ret                     // 16
  .rept 7
  nop
  .endr
.endm

#define ROUNDS 4
#define TRAIN_CALLS 5
#define STALE_CALLS 3

// Call the block at a0 count times
.macro run_block count
  li s1, \count
1:
  jalr ra, 0(a0)
  addi s1, s1, -1
  bnez s1, 1b
.endm

// Train the block on an old image, then run the pair image on the stale entry
.macro taken_case name, old, image
  la a0, \name\()_block
  li a3, 0
  load_image \old
  run_block TRAIN_CALLS
  li t0, TRAIN_CALLS
  bne a3, t0, fail
  load_image \image
  li a5, 0
  run_block STALE_CALLS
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
  // Taken offsets on the first or second instruction of a pair
  taken_case pair_first, branch4, lui_first
  taken_case pair_second, branch4, lui_second
  taken_case pair_jump, branch4, auipc_jalr
  taken_case pair_shift, branch4, shift
  taken_case pair_rvc, branch4, rvc
  taken_case pair_jal, jal4, lui_first

  // Train the three-branch entry, one branch at a time
  la a0, pair_cut_block
  load_image cut_old
  li s3, 1
  run_block 1
  li s3, 0
  run_block 4
  li s4, 1
  run_block 1
  li s4, 0
  run_block 4
  li s5, 1
  run_block 1
  li s5, 0
  run_block 6

  // Rewrite it with a pair across the fall-through, and run it
  load_image cut_new
  li a5, 0
  run_block STALE_CALLS

  addi s0, s0, -1
  bnez s0, round
  mv ra, s10
  li a0, 0
  ret

// Copy a 64-byte image to a block
  copy_image_routine

  // The blocks, with the two instructions of each pair and the op that
  // must follow the pair in the next entry
  .balign 64
  .globl pair_first_block, pair_second_block, pair_jump_block, pair_shift_block, pair_rvc_block, pair_cut_block
  .globl pair_jal_block
pair_first_block:
  .fill 16, 4, 0x00000013
pair_second_block:
  .fill 16, 4, 0x00000013
pair_jump_block:
  .fill 16, 4, 0x00000013
pair_shift_block:
  .fill 16, 4, 0x00000013
pair_rvc_block:
  .fill 16, 4, 0x00000013
pair_cut_block:
  .fill 16, 4, 0x00000013
pair_jal_block:
  .fill 16, 4, 0x00000013

  .globl pair_first_pair, pair_first_after, pair_second_pair, pair_second_after
  .globl pair_jump_pair, pair_jump_after, pair_shift_pair, pair_shift_after
  .globl pair_rvc_pair, pair_rvc_after, pair_cut_pair, pair_cut_after
  .globl pair_first_second, pair_second_second, pair_jump_second, pair_shift_second, pair_rvc_second
  .globl pair_cut_second
  .set pair_first_pair, pair_first_block + 8
  .set pair_first_second, pair_first_block + 12
  .set pair_first_after, pair_first_block + 16
  .set pair_second_pair, pair_second_block + 4
  .set pair_second_second, pair_second_block + 8
  .set pair_second_after, pair_second_block + 12
  .set pair_jump_pair, pair_jump_block + 8
  .set pair_jump_second, pair_jump_block + 12
  .set pair_jump_after, pair_jump_block + 20
  .set pair_shift_pair, pair_shift_block + 8
  .set pair_shift_second, pair_shift_block + 12
  .set pair_shift_after, pair_shift_block + 16
  .set pair_rvc_pair, pair_rvc_block + 8
  .set pair_rvc_second, pair_rvc_block + 10
  .set pair_rvc_after, pair_rvc_block + 12
  .set pair_cut_pair, pair_cut_block + 20
  .set pair_cut_second, pair_cut_block + 24
  .set pair_cut_after, pair_cut_block + 28
  .globl pair_jal_pair, pair_jal_second, pair_jal_after
  .set pair_jal_pair, pair_jal_block + 8
  .set pair_jal_second, pair_jal_block + 12
  .set pair_jal_after, pair_jal_block + 16

  .section .rodata
  .balign 64
branch4:
  image_branch4
jal4:
  image_jal4
lui_first:
  image_lui_first
lui_second:
  image_lui_second
auipc_jalr:
  image_auipc_jalr
shift:
  image_shift
rvc:
  image_rvc
cut_old:
  image_cut_old
cut_new:
  image_cut_new

  .option pop

// Block ends inside a fused auipc/jalr pair

#include "lvf_test.h"

// Outcomes of the call loop's branches A and B, one pass a byte. Each round
// puts the call in slot 1 and A in slot 0, and then B's first taken pass
// evicts the call and leaves the entry's fall-through at its jalr. The passes
// after it with both branches not taken are predicted not taken into the pair.
#define CALL_ROUNDS 40

  .set call_passes, 0
  .set call_a_fell, 0
  .set call_b_fell, 0

.macro call_pass a_taken, b_taken, count
  .rept \count
  .byte \a_taken | (\b_taken << 1)
  .endr
  .set call_passes, call_passes + \count
  .if \a_taken == 0
  .set call_a_fell, call_a_fell + \count
  .endif
  .if \b_taken == 0
  .set call_b_fell, call_b_fell + \count
  .endif
.endm

  .data
call_outcomes:
  call_pass 0, 0, 3
  call_pass 1, 0, 1
  call_pass 0, 0, 6
  call_pass 0, 1, 1
  call_pass 0, 0, 8
call_outcomes_end:

// Each image is 64 bytes and leaves only through ret, so it runs the same
// wherever it is copied. Parcel numbers are in the comments.

// Branches at parcels 4, 8 and 12. Once all three have been taken the FTB
// entry keeps 4 and 8 and ends the block at parcel 12.
.macro image_stale_old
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
  addi a4, a4, 1          // 18
  ret                     // 20
2:
  addi a4, a4, 1          // 22
  ret                     // 24
3:
  addi a4, a4, 1          // 26
  ret                     // 28
  nop                     // 30
.endm

// The same two branches, then auipc and jalr at parcels 10 and 12 that jump
// to parcel 16
.macro image_stale_new
  addi a1, a1, 1          // 0
  addi a1, a1, 1          // 2
  bnez s2, 1f             // 4
  addi a2, a2, 1          // 6
  bnez s3, 1f             // 8
  auipc t1, 0             // 10
  jalr zero, 12(t1)       // 12
  addi a3, a3, 1          // 14
  addi a5, a5, 1          // 16
  ret                     // 18
1:
  addi a4, a4, 1          // 20
  ret                     // 22
  .rept 4
  nop
  .endr
.endm

// Each round of the stale entry runs its own copy of the block, so that
// every round starts from an FTB miss
#define STALE_ROUNDS 32
#define STALE_CALLS 3

// Call the block at a0 count times
.macro run_block count
  li s1, \count
1:
  jalr ra, 0(a0)
  addi s1, s1, -1
  bnez s1, 1b
.endm

  .option push
  .option norvc

  .text
  .globl main
main:
  mv s10, ra

  // Run the call loop over the outcome table
  li s1, CALL_ROUNDS
  la t1, call_outcomes
  li s5, 0
  li s6, 0
  li s7, 0
  call split_call_next
  j split_call_block
split_call_done:
  li t0, CALL_ROUNDS * call_passes
  bne s5, t0, fail
  li t0, CALL_ROUNDS * call_a_fell
  bne s6, t0, fail
  li t0, CALL_ROUNDS * call_b_fell
  bne s7, t0, fail

  // Train the stale entry on the old image, then run the pair image on it
  li s0, STALE_ROUNDS
  la s8, split_stale_block
stale_round:
  mv a0, s8
  load_image stale_old
  li s2, 0
  li s3, 0
  li s4, 0
  run_block 4
  li s2, 1
  run_block 1
  li s2, 0
  run_block 4
  li s3, 1
  run_block 1
  li s3, 0
  run_block 4
  li s4, 1
  run_block 1
  li s4, 0
  run_block 6

  load_image stale_new
  li a3, 0
  li a5, 0
  run_block STALE_CALLS
  bnez a3, fail
  li t0, STALE_CALLS
  bne a5, t0, fail

  addi s8, s8, 64
  addi s0, s0, -1
  bnez s0, stale_round
  mv ra, s10
  li a0, 0
  ret

// Copy a 64-byte image to a block
  copy_image_routine

// Count a round at the table's end, then load the next pass's outcomes
split_call_next:
  la t3, call_outcomes_end
  bne t1, t3, 1f
  la t1, call_outcomes
  addi s1, s1, -1
1:
  lbu t2, 0(t1)
  andi a6, t2, 1
  andi a7, t2, 2
  addi t1, t1, 1
  ret

  // The call loop, with the call's auipc at parcel 10 and its jalr at 12
  .balign 64
  .globl split_call_block, split_call_pair, split_call_after, split_call_end
split_call_block:
  addi s5, s5, 1          // 0
  bnez a6, 1f             // 2
  addi s6, s6, 1          // 4
1:
  bnez a7, 2f             // 6
  addi s7, s7, 1          // 8
2:
split_call_pair:
  call split_call_next    // 10
split_call_after:
  bnez s1, split_call_block
  j split_call_done
  .set split_call_end, split_call_block + 64

  // The stale blocks, with the pair and the op after it in the first
  .balign 64
  .globl split_stale_block, split_stale_pair, split_stale_after, split_stale_end
split_stale_block:
  .rept STALE_ROUNDS
  image_stale_old
  .endr
split_stale_end:
  .set split_stale_pair, split_stale_block + 20
  .set split_stale_after, split_stale_block + 28

  .section .rodata
  .balign 64
stale_old:
  image_stale_old
stale_new:
  image_stale_new

  .option pop

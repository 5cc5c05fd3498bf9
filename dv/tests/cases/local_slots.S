// Branches that change FTB slot, for the local history restarts

#include "lvf_test.h"

// Each image is 64 bytes and leaves only through ret, so it runs the same
// wherever it is copied. Parcel numbers are in the comments. The branches
// follow bits of the call count in s6, so their directions repeat with
// periods of 2, 4 and 8 calls.

// Branches at parcels 2 (slot 0) and 8 (slot 1)
.macro image_two_old
  andi t2, s6, 1          // 0
  beqz t2, 1f             // 2
  addi a3, a3, 1          // 4
1:
  andi t3, s6, 2          // 6
  bnez t3, 2f             // 8
  addi a2, a2, 1          // 10
2:
  addi a4, a4, 1          // 12
  ret                     // 14
  .rept 8
  nop
  .endr
.endm

// The branch at parcel 2 rewritten as an addi, so parcel 8 becomes slot 0
.macro image_two_new
  andi t2, s6, 1          // 0
  addi t5, t5, 1          // 2
  addi a3, a3, 1          // 4
  andi t3, s6, 2          // 6
  bnez t3, 2f             // 8
  addi a2, a2, 1          // 10
2:
  addi a4, a4, 1          // 12
  ret                     // 14
  .rept 8
  nop
  .endr
.endm

// Branches at parcels 2, 8 and 14
.macro image_three_old
  andi t2, s6, 1          // 0
  beqz t2, 1f             // 2
  addi a3, a3, 1          // 4
1:
  andi t3, s6, 2          // 6
  beqz t3, 2f             // 8
  addi a2, a2, 1          // 10
2:
  andi t4, s6, 4          // 12
  beqz t4, 3f             // 14
  addi a4, a4, 1          // 16
3:
  addi a5, a5, 1          // 18
  ret                     // 20
  .rept 5
  nop
  .endr
.endm

// The first of the three rewritten as an addi
.macro image_three_new
  andi t2, s6, 1          // 0
  addi t5, t5, 1          // 2
  addi a3, a3, 1          // 4
  andi t3, s6, 2          // 6
  beqz t3, 2f             // 8
  addi a2, a2, 1          // 10
2:
  andi t4, s6, 4          // 12
  beqz t4, 3f             // 14
  addi a4, a4, 1          // 16
3:
  addi a5, a5, 1          // 18
  ret                     // 20
  .rept 5
  nop
  .endr
.endm

// A branch at parcel 2 taken only while s7 is 1, ahead of the branch at
// parcel 8, so it is learned after it
.macro image_late
  and t2, s6, s7          // 0
  bnez t2, 1f             // 2
  addi a3, a3, 1          // 4
1:
  andi t3, s6, 2          // 6
  bnez t3, 2f             // 8
  addi a2, a2, 1          // 10
2:
  addi a4, a4, 1          // 12
  ret                     // 14
  .rept 8
  nop
  .endr
.endm

#define ROUNDS 3
#define CALLS 48

// Call the block at a0 count times, counting calls in s6
.macro run_block count
  li s1, \count
1:
  addi s6, s6, 1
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
  li s0, ROUNDS

round:
  // The slot 0 branch of two removed
  la a0, two_block
  load_image two_old
  run_block CALLS
  load_image two_new
  run_block CALLS

  // The first of three removed
  la a0, three_block
  load_image three_old
  run_block CALLS
  load_image three_new
  run_block CALLS

  // A branch ahead of a learned one starts and stops being taken
  la a0, late_block
  load_image late
  li s7, 0
  run_block CALLS
  li s7, 1
  run_block CALLS
  li s7, 0
  run_block CALLS

  addi s0, s0, -1
  bnez s0, round
  mv ra, s10
  li a0, 0
  ret

// Copy a 64-byte image to a block
  copy_image_routine

  .balign 64
two_block:
  .fill 16, 4, 0x00000013
three_block:
  .fill 16, 4, 0x00000013
late_block:
  .fill 16, 4, 0x00000013

  .section .rodata
  .balign 64
two_old:
  image_two_old
two_new:
  image_two_new
three_old:
  image_three_old
three_new:
  image_three_new
late:
  image_late

  .option pop

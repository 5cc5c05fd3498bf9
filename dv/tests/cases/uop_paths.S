// Micro-op cache paths: spills, two-line blocks, fused pairs, set conflicts

#include "lvf_test.h"

// A 32-bit addi that the assembler must not compress
.macro wide_addi reg, imm
  .option push
  .option norvc
  addi \reg, \reg, \imm
  .option pop
.endm

  .text
  .globl main
main:
  mv s10, ra
  li s9, 40
  li s8, 0
  li s7, 0x2545F4914F6CDD1D
  j uop_begin

  // Give the pass loop and each routine below sets of their own, so that no
  // set holds more of the lines used in every pass than its 8 ways
  .align 10
  .skip 0x300

  // Each pass is one window of the reach monitor
  .globl uop_begin
uop_begin:
  slli t0, s7, 13
  xor s7, s7, t0
  srli t0, s7, 7
  xor s7, s7, t0
  slli t0, s7, 17
  xor s7, s7, t0
  andi s1, s7, 1
  call steady
  call dense
  call turn
  call fused
  call steady
  andi t0, s9, 3
  call conflict
  addi s8, s8, 1
  addi s9, s9, -1
  .globl uop_end
uop_end:
  bnez s9, uop_begin

  // Keep fetching hot lines while the last pass commits, because the
  // monitor's last window counts the fetches that follow it
  call steady
  call steady
  mv ra, s10
  li a0, 0
  ret

  // Four blocks of 32-bit ops in sets that no other code uses, so that they
  // hit in every pass once filled
  .align 10
  .skip 0x80
steady:
  .rept 32
  wide_addi t6, 1
  .endr
  ret

  // Compressed code whose 32-bit adds start at parcel 15 and spill, and
  // windows of 16 compressed ops that take two lines
  .align 10
dense:
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a0, 2
  c.addi a1, 2
  c.addi a2, 2
  c.addi a3, 2
  c.addi a4, 2
  c.addi a5, 2
  c.addi a0, 3
  c.addi a1, 3
  c.addi a2, 3
  wide_addi t1, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  wide_addi t2, 1
  c.addi a5, 1
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a5, 1
  wide_addi t3, 1
  c.jr ra

  // A branch in the middle of a two-line window whose direction changes
  // every pass and every other pass, so lines are filled under either
  // prediction and hit under the other
  .align 10
  .skip 0x180
turn:
  andi t0, s8, 1
  andi t4, s8, 2
  c.addi a0, 1
  c.addi a1, 1
  beqz t0, 1f
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  bnez t4, 2f
  c.addi a5, 1
  c.addi a0, 1
  c.addi a1, 1
1:
  c.addi a2, 1
  c.addi a3, 1
2:
  c.addi a4, 1
  c.addi a5, 1
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  wide_addi t1, 1
  c.addi a3, 1
  c.jr ra

  // Two-line windows with fusible pairs, one pair across the line boundary.
  // The first window ends in a branch over one op on a random bit, so its
  // mispredicts flush right after the block leaves the check stage, while
  // its fill is being written.
  .align 10
  .skip 0x200
fused:
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.lui a5, 1
  c.addi a5, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a0, 1
  c.beqz s1, 4f
  c.addi a2, 1
4:
  c.addi a0, 1
  c.addi a1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a0, 1
  c.addi a1, 1
  c.slli a2, 3
  c.srli a2, 3
  c.addi a3, 1
  c.addi a4, 1
  c.addi a0, 1
  c.addi a1, 1
  c.addi a3, 1
  c.addi a4, 1
  c.addi a0, 1
  c.addi a1, 1
  lui a4, 3
  wide_addi a4, 7
  c.addi a3, 1
  c.addi a0, 1
  c.addi a1, 1
  c.addi a3, 1
  c.jr ra

  // Blocks 1 KiB apart share sets 0 and 1 with the first two windows of
  // dense. One pass in four walks 14 of them, seven a set, which with
  // dense's two lines is one more than the ways, so the walk evicts a line
  // in both sets. The other passes walk one, so blocks alternate between
  // hits and misses, and a spilling block and the one after it can come
  // from different paths in either order.
conflict:
  la t5, conflict_0
  beqz t0, 3f
  la t5, conflict_13
3:
  jr t5

  .section .far, "ax"
  .align 10
  .set conflict_index, 0
  .rept 14
  .align 10
  .if conflict_index % 2
  .skip 32
  .endif
1:
  .if conflict_index == 13
conflict_13:
  .endif
  .if conflict_index == 0
conflict_0:
  .endif
  c.addi a0, 1
  c.addi a1, 1
  wide_addi t1, 1
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  .if conflict_index == 13
  ret
  .else
  j 1f
  .endif
  .set conflict_index, conflict_index + 1
  .endr

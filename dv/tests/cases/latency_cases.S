// Redirect targets of every latency case, taken on random bits

#include "lvf_test.h"

#define ITERATIONS 300

  .text
  .globl main
main:
  li s0, ITERATIONS
  li s1, 0x2545F4914F6CDD1D
  li s4, 1
  .align 5
iteration:
  // Step a xorshift generator
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0

  // Branch to a target at each op index of a window, 0 to 15. Each
  // fall-through target starts a block without a branch, so that only
  // override_block can see an s3 override.
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  srli a1, s1, \k
  andi a1, a1, 1
  beqz a1, offset_\k
offset_back_\k:
  .align 5
  .endr

  // Fused pairs at op 0 and op 6, and a branch as the first op
  srli a1, s1, 16
  andi a1, a1, 1
  beqz a1, fused_0
fused_back_0:
  .align 5
  srli a1, s1, 17
  andi a1, a1, 1
  beqz a1, fused_6
fused_back_6:
  .align 5
  srli a1, s1, 18
  andi a1, a1, 1
  beqz a1, branch_first
branch_back:
  .align 5

  // Fall into override_block when a random branch is not taken, and let
  // that branch decide the block's own branch. The bimodal counter of the
  // block's branch stays taken, because it is taken at least 7 times
  // between two not-taken passes, so a final not-taken prediction for the
  // block is TAGE-SC's s3 override.
  srli a1, s1, 19
  andi a1, a1, 1
  li s3, 8
  mv s4, a1

  // Take nine branches that are always taken, so that the 8 youngest
  // history bits before the block's branch depend on the random branch
  // alone. A loop here would put its own branch in redirect targets.
  .rept 9
  beqz zero, 1f
  c.nop
1:
  .endr

  // End a window with the random branch, so that its fall-through starts
  // override_block
  .align 5
  .option push
  .option norvc
  .rept 7
  nop
  .endr
  bnez a1, override_entry
  .option pop
  .globl override_block
override_block:
  c.addi a4, 1
  bnez s4, override_loop
  c.li s4, 1
  // Reach the loop branch through a jump, so that the target of a
  // mispredicted override_block holds no conditional branch
  .align 5
override_loop:
  addi s3, s3, -1
  j override_count
  .align 5
override_count:
  bnez s3, override_block
  j override_back
override_entry:
  j override_block

  .align 5
override_back:

#ifdef LATENCY_MISSES
  // Jump to one of the 16 starts of miss_window on 4 random bits. The 16
  // blocks share a micro-op cache set, whose 8 ways cannot hold them, so
  // most redirects to them miss it while the line stays cached.
  srli t1, s1, 20
  andi t1, t1, 15
  slli t1, t1, 1
  la t2, miss_window
  add t1, t1, t2
  jr t1
miss_back:
#endif

  addi s0, s0, -1
  beqz s0, finish
  j iteration
finish:
  li a0, 0
  li a2, 0
  ret

  // Windows whose op k is a target, ops 0 to k - 1 being filler
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .align 5
  .rept \k
  c.nop
  .endr
offset_\k:
  .rept 15 - \k
  c.addi a2, 1
  .endr
  c.j offset_back_\k
  .endr

  // lui and addiw fuse
  .align 5
fused_0:
  lui a5, 0x12345
  addiw a5, a5, 0x67
  j fused_back_0

  .align 5
  .rept 6
  c.nop
  .endr
fused_6:
  lui a5, 0x54321
  addiw a5, a5, 0x76
  j fused_back_6

  .align 5
branch_first:
  bgez s0, branch_back

#ifdef LATENCY_MISSES
  .align 5
miss_window:
  .rept 16
  c.addi a2, 1
  .endr
  j miss_back
#endif

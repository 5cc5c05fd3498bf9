// Call chains deeper than the return stack, and a return that skips frames

#include "lvf_test.h"

// One function of a chain of distinct functions, so that every level has its
// own return address. Its return is labelled for the testbench.
.macro chain n, next
  .globl chain_\n
chain_\n:
  addi sp, sp, -16
  sd ra, 8(sp)
  .ifnb \next
  jal ra, chain_\next
  .endif
  addi a1, a1, 1
  ld ra, 8(sp)
  addi sp, sp, 16
  .globl chain_return_\n
chain_return_\n:
  ret
.endm

// A function that calls the next and never returns to it
.macro skip n, next
skip_\n:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a2, a2, 1
  jal ra, skip_\next
.endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 12
  li a0, 0
loop:
  // Chain of 40 calls
  .globl chain_start
chain_start:
  jal ra, chain_1

  // Recursion 48 deep through one call site
  li a0, 48
  jal ra, recurse

  // Return past three frames to a saved point
  jal ra, save_point

  addi s0, s0, -1
  bnez s0, loop
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

recurse:
  beqz a0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  jal ra, recurse
  ld ra, 8(sp)
  addi sp, sp, 16
1:
  ret

// Keep the stack pointer and resume address, then call four deep and return
// from the deepest frame straight to the resume address, as longjmp does
save_point:
  addi sp, sp, -16
  sd ra, 8(sp)
  mv s3, sp
  la s4, resume
  jal ra, skip_1
resume:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  skip 1, 2
  skip 2, 3
  skip 3, 4
skip_4:
  mv sp, s3
  mv ra, s4
  .globl long_return
long_return:
  ret

  chain 1, 2
  chain 2, 3
  chain 3, 4
  chain 4, 5
  chain 5, 6
  chain 6, 7
  chain 7, 8
  chain 8, 9
  chain 9, 10
  chain 10, 11
  chain 11, 12
  chain 12, 13
  chain 13, 14
  chain 14, 15
  chain 15, 16
  chain 16, 17
  chain 17, 18
  chain 18, 19
  chain 19, 20
  chain 20, 21
  chain 21, 22
  chain 22, 23
  chain 23, 24
  chain 24, 25
  chain 25, 26
  chain 26, 27
  chain 27, 28
  chain 28, 29
  chain 29, 30
  chain 30, 31
  chain 31, 32
  chain 32, 33
  chain 33, 34
  chain 34, 35
  chain 35, 36
  chain 36, 37
  chain 37, 38
  chain 38, 39
  chain 39, 40
  chain 40

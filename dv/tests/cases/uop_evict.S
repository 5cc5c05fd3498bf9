// A hot loop whose instruction cache lines are evicted on every other pass

#include "lvf_test.h"

#define PASSES 12
#define HOT_ITERATIONS 40

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s0, 0
pass:
  // Evict the hot lines on odd passes
  andi t0, s0, 1
  beqz t0, 1f
  call evict_chain
1:
  call hot_run
  addi s0, s0, 1
  li t0, PASSES
  blt s0, t0, pass
  ld ra, 8(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  // Each hot block is the window at 0xFC0 of its own 4 KiB page, so the four
  // blocks sit in four instruction cache sets and one micro-op cache set. A
  // block that starts at 0xFE0 of a page is never filled into the micro-op
  // cache, so the eviction chain is fetched on the cache path every time and
  // fills six lines into each hot block's set. The loop leaves from the
  // middle of hot_3, so that no fall-through of the loop lies in a hot line.
  .section .far, "ax"
  .option push
  .option norvc
  .org 0x0F80
  .globl hot_run, uop_begin
hot_run:
uop_begin:
  li s2, HOT_ITERATIONS
  j hot_0

  .org 0x0FC0
  .globl hot_0
hot_0:
  .irp reg, t3, t4, t5, t6, a3, a4, a5
  addi \reg, \reg, 1
  .endr
  j hot_1

  .org 0x1FC0
  .globl hot_1
hot_1:
  .irp reg, t3, t4, t5, t6, a3, a4, a5
  addi \reg, \reg, 2
  .endr
  j hot_2

  .org 0x2FC0
  .globl hot_2
hot_2:
  .irp reg, t3, t4, t5, t6, a3, a4, a5
  addi \reg, \reg, 3
  .endr
  j hot_3

  .org 0x3F00
  .globl uop_end
hot_exit:
uop_end:
  ret

  .org 0x3FC0
  .globl hot_3
hot_3:
  addi s2, s2, -1
  beqz s2, hot_exit
  .irp reg, t3, t4, t5, t6, a3
  addi \reg, \reg, 4
  .endr
  j hot_0

  // Eviction chain: offsets 0xFE0 of the pages 16, 32, ... 96 KiB above
  // each hot block's page, one jump each, 4 KiB apart
  .org 0x4FE0
  .globl evict_chain
evict_chain:
  .rept 23
  j . + 0x1000
  .skip 0x1000 - 4
  .endr
  ret
  .globl evict_end
evict_end:
  .option pop

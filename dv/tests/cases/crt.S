// Test program start-up

#include "lvf_test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  .irp reg, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  li x\reg, 0
  .endr
  la sp, stack_top
  la t0, trap_entry
  csrw mtvec, t0
  call main
  bnez a0, fail

  .globl pass
pass:
  li t0, FINISHER
  li t1, FINISH_PASS
  sw t1, 0(t0)
1:
  j 1b

  .globl fail
fail:
  li t0, FINISHER
  li t1, FINISH_FAIL
  sw t1, 0(t0)
2:
  j 2b

// Fail on any trap that a test does not expect
  .weak trap_entry
  .align 2
trap_entry:
  j fail

// A PMP change without sfence.vma against hot supervisor micro-op lines

#include "lvf_test.h"

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0
  li s0, 4
1:
  // Open the region, then make it hot in supervisor mode
  csrw pmpcfg0, zero
  resume_at 2f, t0
  enter_mode 1, supervisor, t0
2:
  // Deny execution of the region below machine mode, with no fence
  la t0, guarded
  srli t0, t0, 2
  ori t0, t0, 0x1FF
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT | PMP_R
  csrw pmpcfg0, t0
  resume_at 3f, t0
  enter_mode 1, denied, t0
3:
  addi s0, s0, -1
  bnez s0, 1b

  // Four passes of two ecalls and one fault
  expect_traps 12, t0
  mv ra, s10
  li a0, 0
  ret

  // One window of the reach monitor
supervisor:
  li s1, 16
  .globl uop_begin
uop_begin:
  call guarded
  addi s1, s1, -1
  bnez s1, uop_begin
  .globl uop_end
uop_end:
  ecall

  // The first fetch of the region after the change must fault
denied:
  resume_at 4f, t0
  call guarded
  j fail
4:
  resume_at 3b, t0
  ecall

  resume_handler

  .section .pages, "ax"
  .align 12
guarded:
  c.addi a1, 1
  c.addi a2, 1
  addi a3, a3, 1
  c.addi a4, 1
  ret
  .align 12

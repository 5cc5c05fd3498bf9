// PMP on cached lines after a privilege change

#include "lvf_test.h"

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0
  li s0, 4
1:
  // Warm the protected region in machine mode
  li s1, 10
2:
  call guarded
  addi s1, s1, -1
  bnez s1, 2b

  // Deny execution of the region below machine mode, then fence as the ISA asks
  la t0, guarded
  srli t0, t0, 2
  ori t0, t0, 0x1FF
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT | PMP_R
  csrw pmpcfg0, t0
  sfence.vma

  resume_at 3f, t0
  enter_mode 1, supervisor, t0
3:
  // Open the region again for the next pass
  csrw pmpcfg0, zero
  sfence.vma
  addi s0, s0, -1
  bnez s0, 1b

  // Four passes of three faults and one ecall
  expect_traps 16, t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  // Call into the region: access fault, resume after the call
  resume_at 4f, t0
  call guarded
  j fail
4:
  // A 32-bit instruction whose second half lies in the region
  resume_at 5f, t0
  la t0, guarded - 2
  jr t0
5:
  // Jump straight into the middle of the region
  resume_at 6f, t0
  la t0, guarded + 0x40
  jr t0
6:
  resume_at 3b, t0
  ecall

  .section .pages, "ax"
  .option push
  .option norvc
  .align 12
  .fill 1023, 4, 0x00000013
  .hword 0x0001
  .hword 0x0513
guarded:
  .hword 0x0015
  addi a1, a1, 1
  ret
  .fill 64, 4, 0x00000013
  ret
  .option pop
  .align 12

  .text
  resume_handler

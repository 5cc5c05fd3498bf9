// Page walk in flight across an ASID switch

#include "lvf_test.h"

#define WINDOW 0xC0000000

  .globl window_va
  .set window_va, WINDOW
#define ITERATIONS 16

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  // Both spaces map the kernel and kernel_page globally, and the window
  // page to code_one (ASID 1) or code_two (ASID 2)
  set_pte root_one, 2, 0x80000000, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_pte root_two, 2, 0x80000000, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_pte_table root_one, 3, table_one, t0, t1
  set_pte_table root_two, 3, table_two, t0, t1
  set_pte_table table_one, 0, leaf_one, t0, t1
  set_pte_table table_two, 0, leaf_two, t0, t1
  map_label leaf_one, 0, code_one, PTE_LEAF_KERNEL, t0, t1
  map_label leaf_two, 0, code_two, PTE_LEAF_KERNEL, t0, t1
  map_label leaf_one, 1, kernel_page, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  map_label leaf_two, 1, kernel_page, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_satp SATP_SV39, root_one, 1, t0, t1

  resume_at 1f, t0
  enter_mode 1, supervisor, t0
1:
  expect_traps 1, t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  // Satp values, ASIDs and the way back, then run the loop from the window
  la s2, root_one
  srli s2, s2, 12
  li t0, SATP_SV39 | (1 << 44)
  or s2, s2, t0
  la s3, root_two
  srli s3, s3, 12
  li t0, SATP_SV39 | (2 << 44)
  or s3, s3, t0
  li s5, 1
  li s6, 2
  la s7, 2f
  la s8, fail
  li s0, ITERATIONS
  li t0, WINDOW + 0x1000
  jr t0
2:
  ecall

  .section .pages, "ax"
  .align 12
root_one:
  .fill 512, 8, 0
root_two:
  .fill 512, 8, 0
table_one:
  .fill 512, 8, 0
table_two:
  .fill 512, 8, 0
leaf_one:
  .fill 512, 8, 0
leaf_two:
  .fill 512, 8, 0

  .option push
  .option norvc

  // The window page of ASID 1, placed just below kernel_page so that a jal
  // from kernel_page to code_one reaches the window in both spaces
  .align 12
  .globl code_one
code_one:
  li a0, 1
  ret

  .align 12
kernel_page:
kernel_loop:
  // Drop the window of ASID 1. The front end then fetches it ahead of the
  // switch, which starts a walk for ASID 1 that the switch overtakes.
  sfence.vma zero, s5
  .rept 4
  addi t3, t3, 1
  .endr
  csrw satp, s3
  jal ra, code_one
  li t0, 2
  bne a0, t0, kernel_fail

  // Back in ASID 1 the window holds its own code
  csrw satp, s2
  jal ra, code_one
  li t0, 1
  bne a0, t0, kernel_fail
  sfence.vma zero, s6
  addi s0, s0, -1
  bnez s0, kernel_loop
  jr s7
kernel_fail:
  jr s8

  .align 12
code_two:
  li a0, 2
  ret
  .align 12
  .option pop

  .text
  resume_handler

// sfence.vma by ASID while a walk of the same page is in flight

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

  // The kernel and kernel_page are global, the window page is not
  set_pte pt_root, 2, 0x80000000, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_pte_table pt_root, 3, pt_l1, t0, t1
  set_pte_table pt_l1, 0, pt_l0, t0, t1
  map_label pt_l0, 0, code_one, PTE_LEAF_KERNEL, t0, t1
  map_label pt_l0, 1, kernel_page, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_satp SATP_SV39, pt_root, 1, t0, t1

  resume_at 1f, t0
  enter_mode 1, supervisor, t0
1:
  expect_traps 1, t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  // Window PTEs for code_three and code_one, with the value each returns
  la s2, code_three
  srli s2, s2, 12
  slli s2, s2, 10
  ori s2, s2, PTE_LEAF_KERNEL
  li s3, 3
  la s4, code_one
  srli s4, s4, 12
  slli s4, s4, 10
  ori s4, s4, PTE_LEAF_KERNEL
  li s6, 1
  li s5, 1
  la s7, 2f
  la s8, fail
  la s9, pt_l0
  li s0, ITERATIONS
  li t0, WINDOW + 0x1000
  jr t0
2:
  ecall

  .section .pages, "ax"
  .align 12
pt_root:
  .fill 512, 8, 0
pt_l1:
  .fill 512, 8, 0
pt_l0:
  .fill 512, 8, 0

  .option push
  .option norvc

  // The window page, placed just below kernel_page so that a jal from
  // kernel_page to code_one reaches the window whatever it maps to
  .align 12
  .globl code_one
code_one:
  li a0, 1
  ret

  .align 12
kernel_page:
kernel_loop:
  // Drop the window. The front end then fetches it ahead of the store and
  // the second sfence.vma, and the walk it starts reads the old PTE.
  sfence.vma zero, s5
  bnez s0, 3f
  jr s7
3:
  sd s2, 0(s9)
  sfence.vma zero, s5
  jal ra, code_one
  bne a0, s3, kernel_fail

  // Swap the mappings for the next pass
  mv t0, s2
  mv s2, s4
  mv s4, t0
  mv t0, s3
  mv s3, s6
  mv s6, t0
  addi s0, s0, -1
  j kernel_loop
kernel_fail:
  jr s8

  .align 12
code_three:
  li a0, 3
  ret
  .align 12
  .option pop

  .text
  resume_handler

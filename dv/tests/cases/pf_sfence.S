// sfence.vma by ASID while a prefetch walk of the window page is in flight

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

  // The kernel is global, the window and the bridge are not
  set_pte pt_root, 2, 0x80000000, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_pte_table pt_root, 3, pt_l1, t0, t1
  set_pte_table pt_l1, 0, pt_l0, t0, t1
  map_label pt_l0, 0, code_one, PTE_LEAF_KERNEL, t0, t1
  map_label pt_l0, 1, kernel_page, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  map_label pt_l0, 2, bridge_page, PTE_LEAF_KERNEL, t0, t1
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

  // The window, the kernel and the bridge sit in consecutive pages, in the
  // order of their virtual addresses, so that jumps between them reach
  // the window whatever it maps to
  .align 12
  .globl code_one
code_one:
  li a0, 1
  ret

  .align 12
kernel_page:
kernel_loop:
  // Drop the window and the bridge. The fetch then waits for a demand walk
  // of the bridge with four requests queued, and the prefetcher walks the
  // window, more than eight blocks further on, before the store below commits.
  sfence.vma zero, s5
  bnez s0, 3f
  jr s7
3:
  sd s2, 0(s9)
  sfence.vma zero, s5
  j bridge

  // Twelve blocks in the global kernel page between the bridge and the window
filler:
  .rept 96
  addi t2, t2, 1
  .endr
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
bridge_page:
bridge:
  .rept 24
  addi t2, t2, 1
  .endr
  j filler

  .align 12
code_three:
  li a0, 3
  ret
  .align 12
  .option pop

  .text
  resume_handler

// Prefetch walks of a page that faults, ahead of the fetch that traps there

#include "lvf_test.h"

#define WINDOW 0xC0000000
#define ITERATIONS 12

  .globl fault_va
  .set fault_va, WINDOW + 0x2000

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  // The kernel is global, the bridge is not, and the page after it is unmapped
  set_pte pt_root, 2, 0x80000000, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_pte_table pt_root, 3, pt_l1, t0, t1
  set_pte_table pt_l1, 0, pt_l0, t0, t1
  map_label pt_l0, 0, kernel_page, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  map_label pt_l0, 1, bridge_page, PTE_LEAF_KERNEL, t0, t1
  set_satp SATP_SV39, pt_root, 1, t0, t1

  la s6, 1f
  resume_at 1f, t0
  enter_mode 1, supervisor, t0
1:
  expect_traps (ITERATIONS + 1), t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  la s7, 2f
  li s5, 1
  li s0, ITERATIONS
  li t0, WINDOW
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

  .align 12
kernel_page:
kernel_loop:
  // Drop the bridge, so that the fetch waits for its walk and the
  // prefetcher reaches the block in the unmapped page first
  la t0, fault_resume
  csrw sscratch, t0
  sfence.vma zero, s5
  j bridge
fault_resume:
  addi s0, s0, -1
  bnez s0, kernel_loop
  csrw sscratch, s6
  jr s7

  .align 12
bridge_page:
bridge:
  .rept 24
  addi t2, t2, 1
  .endr
  jal ra, fault_page

  .align 12
fault_page:
  li a0, 1
  ret
  .align 12
  .option pop

  .text
  resume_handler

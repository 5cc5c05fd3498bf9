// Sv39 translation, page faults and a split instruction

#include "lvf_test.h"

#define WINDOW 0xC0000000

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  // Kernel gigapage, user alias at 0x4000_0000 and a window of 4 KiB pages
  set_pte pt_root, 2, 0x80000000, PTE_LEAF_KERNEL, t0, t1
  set_pte pt_root, 1, 0x80000000, PTE_LEAF_USER, t0, t1
  set_pte_table pt_root, 3, pt_l1, t0, t1
  set_pte_table pt_l1, 0, pt_l0, t0, t1
  set_pte pt_l1, 1, 0x90000000, PTE_V, t0, t1
  map_label pt_l0, 0, page_a, PTE_LEAF_KERNEL, t0, t1
  map_label pt_l0, 2, page_c, (PTE_V | PTE_R | PTE_A), t0, t1
  map_label pt_l0, 3, page_d, PTE_LEAF_USER, t0, t1
  map_label pt_l0, 4, page_e, PTE_LEAF_KERNEL, t0, t1
  set_satp SATP_SV39, pt_root, 1, t0, t1

  resume_at 1f, t0
  enter_mode 1, supervisor, t0
1:
  // Eleven traps a pass, and the ecall that ends the last
  expect_traps 34, t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  li s0, 3
2:
  // A mapped page, called and returned from
  li t2, WINDOW
  jalr t2

  // The split instruction at the end of page A faults on its second half
  resume_at 3f, t0
  li t2, WINDOW + 0xFFE
  jr t2
3:
  // Unmapped page, page without X, user page from supervisor mode
  resume_at 4f, t0
  li t2, WINDOW + 0x1000
  jr t2
4:
  resume_at 5f, t0
  li t2, WINDOW + 0x2000
  jalr t2
5:
  resume_at 6f, t0
  li t2, WINDOW + 0x3000
  jalr t2
6:
  // Sequential flow from page E into the unmapped page after it
  resume_at 7f, t0
  li t2, WINDOW + 0x4000 + 0xFF0
  jr t2
7:
  // Walker access fault: the level 1 entry points outside memory
  resume_at 8f, t0
  li t2, WINDOW + 0x200000
  jr t2
8:
  // Non-canonical targets for Sv39
  resume_at 9f, t0
  li t2, 0x0000004000000000
  jr t2
9:
  resume_at 10f, t0
  li t2, 0xFFFFFF0000001000
  jr t2
10:
  resume_at 11f, t0
  li t2, 0x8000000080000000
  jr t2
11:
  // User mode through the alias, back with ecall
  resume_at 12f, t0
  ecall
12:
  resume_at 13f, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, user - 0x40000000
  csrw mepc, t0
  mret
13:
  // Back in machine mode after the user ecall: return to supervisor mode
  resume_at 14f, t0
  enter_mode 1, 14f, t0
14:
  addi s0, s0, -1
  bnez s0, 2b
  resume_at 1b, t0
  ecall

user:
  addi a0, a0, 1
  c.addi a1, 1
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
page_a:
  addi a0, a0, 1
  ret
  .org page_a + 0xFFE
  addi a0, a0, 2

  .align 12
page_c:
  ret
  .align 12
page_d:
  ret
  .align 12
page_e:
  .org page_e + 0xFF0
  .rept 4
  addi a1, a1, 1
  .endr
  .align 12
  .option pop

  .text
  resume_handler

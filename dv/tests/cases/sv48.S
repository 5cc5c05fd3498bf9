// Sv48 translation with a terapage, a gigapage and a megapage

#include "lvf_test.h"

#define TERA_ALIAS 0x0000008000000000
#define MEGA_WINDOW 0x0000000100000000

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  set_pte_table root, 0, level2, t0, t1
  set_pte level2, 2, 0x80000000, PTE_LEAF_KERNEL, t0, t1
  set_pte root, 1, 0, PTE_LEAF_KERNEL, t0, t1
  set_pte_table level2, 4, level1, t0, t1
  map_label level1, 0, mega_code, PTE_LEAF_KERNEL, t0, t1
  set_satp SATP_SV48, root, 7, t0, t1

  resume_at 1f, t0
  enter_mode 1, supervisor, t0
1:
  expect_traps 7, t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  li s0, 3
2:
  // Run the same code through the terapage alias and the megapage
  la t2, leaf
  li t0, TERA_ALIAS
  add t2, t2, t0
  jalr t2
  li t2, MEGA_WINDOW + 0x40
  jalr t2

  // Non-canonical for Sv48, then canonical but unmapped
  resume_at 3f, t0
  li t2, 0x0000800000000000
  jr t2
3:
  resume_at 4f, t0
  li t2, 0xFFFF000000000000
  jr t2
4:
  addi s0, s0, -1
  bnez s0, 2b
  resume_at 1b, t0
  ecall

leaf:
  addi a0, a0, 1
  c.addi a1, 2
  ret

  resume_handler

  .section .pages, "ax"
  .align 12
root:
  .fill 512, 8, 0
level2:
  .fill 512, 8, 0
level1:
  .fill 512, 8, 0

  .section .mega, "ax"
mega_code:
  .fill 16, 4, 0x00000013
  addi a2, a2, 1
  c.addi a3, 1
  ret

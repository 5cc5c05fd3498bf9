// Address spaces, ASID switches and sfence.vma

#include "lvf_test.h"

#define WINDOW 0xC0000000

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  // Two address spaces that map one window to different code
  set_pte root_one, 2, 0x80000000, PTE_LEAF_KERNEL, t0, t1
  set_pte root_two, 2, 0x80000000, PTE_LEAF_KERNEL, t0, t1
  set_pte_table root_one, 3, table_one, t0, t1
  set_pte_table root_two, 3, table_two, t0, t1
  set_pte_table table_one, 0, leaf_one, t0, t1
  set_pte_table table_two, 0, leaf_two, t0, t1
  map_label leaf_one, 0, code_one, PTE_LEAF_KERNEL, t0, t1
  map_label leaf_two, 0, code_two, PTE_LEAF_KERNEL, t0, t1
  map_label leaf_one, 1, code_global, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  map_label leaf_two, 1, code_global, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_satp SATP_SV39, root_one, 1, t0, t1

  resume_at 1f, t0
  enter_mode 1, supervisor, t0
1:
  expect_traps 1, t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  // Satp values for the two spaces
  la s2, root_one
  srli s2, s2, 12
  li t0, SATP_SV39 | (1 << 44)
  or s2, s2, t0
  la s3, root_two
  srli s3, s3, 12
  li t0, SATP_SV39 | (2 << 44)
  or s3, s3, t0
  li s4, WINDOW

  // Switch back and forth; the window is fetched right after each switch
  li s0, 12
2:
  csrw satp, s3
  jalr s4
  li t0, 2
  bne a0, t0, fail
  addi t1, s4, 0x100
  jalr t1
  csrw satp, s2
  jalr s4
  li t0, 1
  bne a0, t0, fail
  addi s0, s0, -1
  bnez s0, 2b

  // Remap the window of space one, then sfence.vma by its ASID
  la t0, leaf_one
  la t1, code_three
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_LEAF_KERNEL
  sd t1, 0(t0)
  li t2, 1
  sfence.vma zero, t2
  jalr s4
  li t0, 3
  bne a0, t0, fail

  // Remap the window of space two, then sfence.vma by address
  csrw satp, s3
  la t0, leaf_two
  la t1, code_one
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_LEAF_KERNEL
  sd t1, 0(t0)
  sfence.vma s4, zero
  jalr s4
  li t0, 1
  bne a0, t0, fail

  // Back to space one and its new mapping; the global page stays
  csrw satp, s2
  li s0, 6
3:
  jalr s4
  li t0, 3
  bne a0, t0, fail
  li t1, WINDOW + 0x1000
  jalr t1
  li t2, 1
  sfence.vma zero, t2
  addi s0, s0, -1
  bnez s0, 3b
  ecall

  resume_handler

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
code_one:
  li a0, 1
  ret
  .org code_one + 0x100
  li a1, 1
  ret
  .align 12
code_two:
  li a0, 2
  ret
  .org code_two + 0x100
  li a1, 2
  ret
  .align 12
code_three:
  li a0, 3
  ret
  .align 12
code_global:
  addi a1, a1, 1
  ret
  .align 12
  .option pop

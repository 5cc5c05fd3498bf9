// sfence.vma against hot micro-op lines: two ASIDs, global pages, a megapage

#include "lvf_test.h"

#define WINDOW 0xC0000000
#define GLOBAL 0xC0001000
#define MEGA 0xC0200000
#define MEGA_CODE (MEGA + 0x40000)
#define PTE_NO_X (PTE_V | PTE_R | PTE_A | PTE_D)

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  // Two spaces map the window to different code and share a global page.
  // Space one also maps a 2 MiB megapage.
  set_pte root_one, 2, 0x80000000, PTE_LEAF_KERNEL, t0, t1
  set_pte root_two, 2, 0x80000000, PTE_LEAF_KERNEL, t0, t1
  set_pte_table root_one, 3, table_one, t0, t1
  set_pte_table root_two, 3, table_two, t0, t1
  set_pte_table table_one, 0, leaf_one, t0, t1
  set_pte_table table_two, 0, leaf_two, t0, t1
  set_pte table_one, 1, 0x80A00000, PTE_LEAF_KERNEL, t0, t1
  map_label leaf_one, 0, code_one, PTE_LEAF_KERNEL, t0, t1
  map_label leaf_two, 0, code_two, PTE_LEAF_KERNEL, t0, t1
  map_label leaf_one, 1, code_global, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  map_label leaf_two, 1, code_global, (PTE_LEAF_KERNEL | PTE_G), t0, t1
  set_satp SATP_SV39, root_one, 1, t0, t1

  resume_at machine_return, t0
  enter_mode 1, supervisor, t0
machine_return:
  expect_traps 3, t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  // Satp values of the two spaces
  la s2, root_one
  srli s2, s2, 12
  li t0, SATP_SV39 | (1 << 44)
  or s2, s2, t0
  la s3, root_two
  srli s3, s3, 12
  li t0, SATP_SV39 | (2 << 44)
  or s3, s3, t0
  li s4, WINDOW
  li s8, GLOBAL

  // Make the window hot in both spaces, with the global page beside it
  li s1, 3
2:
  csrw satp, s2
  mv a7, s4
  li s5, 1
  call run_hot
  csrw satp, s3
  li s5, 2
  call run_hot
  addi s1, s1, -1
  bnez s1, 2b

  // Space one: remap the hot window, sfence.vma by ASID, fetch it at once
  csrw satp, s2
  li s5, 1
  la s6, leaf_one
  li s1, 12
3:
  jalr s4
  bne a0, s5, fail
  jalr s8
  jalr s4
  bne a0, s5, fail
  la t1, code_three
  li s5, 3
  andi t3, s1, 1
  bnez t3, 4f
  la t1, code_one
  li s5, 1
4:
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_LEAF_KERNEL
  sd t1, 0(s6)
  li t2, 1
  sfence.vma zero, t2
  jalr s4
  bne a0, s5, fail
  addi s1, s1, -1
  bnez s1, 3b

  // Space two kept its lines; remap its window and clear by ASID 2
  csrw satp, s3
  jalr s4
  li t0, 2
  bne a0, t0, fail
  la t1, code_three
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_LEAF_KERNEL
  la t0, leaf_two
  sd t1, 0(t0)
  li t2, 2
  sfence.vma zero, t2
  jalr s4
  li t0, 3
  bne a0, t0, fail

  // Megapage: make its code hot, take X away, and sfence.vma by an
  // address in another 4 KiB page of it, with the ASID
  csrw satp, s2
  li a7, MEGA_CODE
  li s5, 21
  call run_hot
  set_pte table_one, 1, 0x80A00000, PTE_NO_X, t0, t1
  li t3, MEGA + 0x1000
  li t2, 1
  sfence.vma t3, t2
  resume_at 5f, t0
  jalr a7
  j fail
5:
  expect_traps 1, t0

  // Give X back, make it hot again, then the same by address alone
  set_pte table_one, 1, 0x80A00000, PTE_LEAF_KERNEL, t0, t1
  li t3, MEGA + 0x1000
  sfence.vma t3, zero
  call run_hot
  set_pte table_one, 1, 0x80A00000, PTE_NO_X, t0, t1
  li t3, MEGA + 0x1FF000
  sfence.vma t3, zero
  resume_at 6f, t0
  jalr a7
  j fail
6:
  expect_traps 2, t0

  // Make the window of space one hot again, remap it, sfence.vma with
  // neither address nor ASID, and fetch it at once
  mv a7, s4
  li s5, 3
  call run_hot
  la t1, code_one
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_LEAF_KERNEL
  sd t1, 0(s6)
  sfence.vma
  jalr s4
  li t0, 1
  bne a0, t0, fail
  resume_at machine_return, t0
  ecall

  // One window of the reach monitor: call the code at a7 and the global
  // page many times
run_hot:
  mv s7, ra
  li s0, 16
  .globl uop_begin
uop_begin:
  jalr a7
  bne a0, s5, fail
  jalr s8
  addi s0, s0, -1
  bnez s0, uop_begin
  .globl uop_end
uop_end:
  mv ra, s7
  ret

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

code_one:
  c.addi a2, 1
  c.addi a3, 1
  li a0, 1
  ret
  .align 12
code_two:
  c.addi a2, 2
  li a0, 2
  c.addi a3, 2
  ret
  .align 12
code_three:
  li a0, 3
  c.addi a2, 3
  ret
  .align 12
code_global:
  c.addi a1, 1
  c.addi a3, 1
  ret
  .align 12

  .section .mega, "ax"
  .skip 0x40000
mega_code:
  c.addi a2, 1
  c.addi a3, 1
  c.addi a4, 1
  li a0, 21
  c.addi a5, 1
  ret

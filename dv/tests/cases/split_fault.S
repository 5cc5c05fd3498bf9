// Split instruction whose second half lies in an unmapped page

#include "lvf_test.h"

#define PAGES_BASE 0x80800000
#define ITERATIONS 8

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  // Map all of RAM with identity megapages
  la t0, pt_l1
  li t2, ((0x80000000 >> 12) << 10) | PTE_LEAF_KERNEL
  li t3, (0x200000 >> 12) << 10
  li t4, 512
1:
  sd t2, 0(t0)
  addi t0, t0, 8
  add t2, t2, t3
  addi t4, t4, -1
  bnez t4, 1b
  set_pte_table pt_root, 2, pt_l1, t0, t1

  // The megapage of the test pages is split into identity 4 KiB pages,
  // with a hole at hole_page. Its bytes are still in RAM.
  la t0, pt_l0
  li t2, ((PAGES_BASE >> 12) << 10) | PTE_LEAF_KERNEL
  li t3, 1 << 10
  li t4, 512
2:
  sd t2, 0(t0)
  addi t0, t0, 8
  add t2, t2, t3
  addi t4, t4, -1
  bnez t4, 2b
  la t0, pt_l0
  la t1, hole_page
  li t2, PAGES_BASE
  sub t1, t1, t2
  srli t1, t1, 9
  add t1, t0, t1
  sd zero, 0(t1)
  set_pte_table pt_l1, 4, pt_l0, t0, t1
  set_satp SATP_SV39, pt_root, 1, t0, t1

  resume_at 3f, t0
  enter_mode 1, supervisor, t0
3:
  // Three faults an iteration and the closing ecall
  expect_traps 3 * ITERATIONS + 1, t0
  mv ra, s10
  li a0, 0
  ret

supervisor:
  li s0, ITERATIONS
4:
  // Reach the split instruction at parcel 15, 3 and 0 of its block
  resume_at 5f, t0
  la t0, split_run
  jr t0
5:
  resume_at 6f, t0
  la t0, split_near
  jr t0
6:
  resume_at 7f, t0
  la t0, split_inst
  jr t0
7:
  addi s0, s0, -1
  bnez s0, 4b
  resume_at 3b, t0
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
split_page:
  .org split_page + 0xFC0
  .globl split_run
split_run:
  .rept 14
  addi a1, a1, 1
  .endr
  .globl split_near
split_near:
  addi a1, a1, 1
  c_addi a1, 1
  .globl split_inst
split_inst:
  addi a2, a2, 1

  // Mapped nowhere, but code a fetch that ignored translation would accept
hole_page:
  .rept 64
  addi a3, a3, 1
  .endr
  ret
  .align 12
  .option pop

  .text
  resume_handler

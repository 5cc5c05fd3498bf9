// Non-canonical jump targets in Sv39 user mode

#include "lvf_test.h"

#define USER_BASE 0x400000
#define MEGA_BASE 0x80A00000
#define ITERATIONS 6

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  // User megapage at 0x40_0000, so the low 50 bits of every target below
  // name mapped, executable code
  set_pte_table pt_root, 0, pt_low, t0, t1
  map_label pt_low, 2, user_base, PTE_LEAF_USER, t0, t1
  set_satp SATP_SV39, pt_root, 1, t0, t1

  // Jumps from user code, back here through ecall
  la t0, 1f
  csrw sscratch, t0
  li s0, ITERATIONS
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, user_loop
  li t1, MEGA_BASE - USER_BASE
  sub t0, t0, t1
  csrw mepc, t0
  mret
1:
  // mret to a non-canonical user address
  li s0, ITERATIONS
2:
  la t0, 3f
  csrw sscratch, t0
  la ra, user_return
  li t1, MEGA_BASE - USER_BASE
  sub ra, ra, t1
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, 0x0010000000400000
  csrw mepc, t0
  mret
3:
  addi s0, s0, -1
  bnez s0, 2b

  // Three faults a pass of the user loop and one a pass of the mret loop,
  // and an ecall ending each user run
  li t0, 5 * ITERATIONS + 1
  bne s11, t0, fail
  mv ra, s10
  li a0, 0
  ret

// A user fetch fault resumes at ra, and a user ecall returns to machine mode
// at sscratch
  .align 2
  .globl trap_entry
trap_entry:
  addi s11, s11, 1
  csrr t0, mcause
  li t1, 12
  bne t0, t1, 4f
  csrw mepc, ra
  mret
4:
  li t1, 8
  bne t0, t1, fail
  li t1, MSTATUS_MPP
  csrs mstatus, t1
  csrr t0, sscratch
  csrw mepc, t0
  mret

  .section .pages, "ax"
  .align 12
pt_root:
  .fill 512, 8, 0
pt_low:
  .fill 512, 8, 0

  .section .mega, "ax"
  .option push
  .option norvc
user_base:
  .rept 16
  addi a1, a1, 1
  .endr
  ecall

  .org user_base + 0x100
user_loop:
  li t2, 0x0010000000400000
  jalr ra, t2
  li t2, 0xFFF0000000400000
  jalr ra, t2
  li t2, 0x0000400000400000
  jalr ra, t2
  addi s0, s0, -1
  bnez s0, user_loop
user_return:
  ecall
  .option pop

// Traps, returns from traps and privilege changes

#include "lvf_test.h"

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  pmp_open_all t0

  // ecall and ebreak in machine mode
  resume_at 1f, t0
  ecall
1:
  resume_at 2f, t0
  ebreak
2:
  // Illegal instruction, then a compressed illegal one
  resume_at 3f, t0
  .word 0xffffffff
3:
  resume_at 4f, t0
  .hword 0x0000
4:
  // Supervisor mode, then back with ecall
  li s0, 8
5:
  resume_at 6f, t0
  enter_mode 1, smode, t0
6:
  resume_at 7f, t0
  enter_mode 0, umode, t0
7:
  addi s0, s0, -1
  bnez s0, 5b
  expect_traps 20, t0

  // mret to the next instruction, which the front end fetched already
  li s0, 10
8:
  la t0, 9f
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  mret
9:
  addi s0, s0, -1
  bnez s0, 8b

  mv ra, s10
  li a0, 0
  ret

smode:
  addi a0, a0, 1
  addi a1, a1, 2
  ecall
  j fail

umode:
  addi a0, a0, 3
  c.addi a1, 1
  ecall
  j fail

  resume_handler

// Two fused jumps 4 KiB apart in one micro-op set, refilled after PMP changes

#include "lvf_test.h"

#ifndef ROUNDS
#define ROUNDS 60
#endif

// Times the first block runs between two PMP changes
#ifndef ALTERNATIONS
#define ALTERNATIONS 3
#endif

// Block that the trap handler returns to. Entering at the second block fills
// it first, in the bank of the first block's line 0.
#ifndef ENTRY
#define ENTRY fill_key_second
#endif

// Compressed ops after each pair, which set how many ops and lines the
// micro-op fill of each window takes
#ifndef FIRST_TAIL_SHORT
#define FIRST_TAIL_SHORT 10
#endif
#ifndef SECOND_TAIL_SHORT
#define SECOND_TAIL_SHORT 0
#endif

  .text
  .globl main
main:
  mv s10, ra
  li s11, 0
  li s1, ROUNDS
  li s2, 0x20000000

  // Check the placement of both blocks
  la t0, fill_key_second
  li t1, 0x80002338
  bne t0, t1, fail
  la t0, fill_key_first
  li t1, 0x80003338
  bne t0, t1, fail

  // Every trap enters the blocks again with new PMP values
  ecall
  .globl fill_key_done
fill_key_done:
  expect_traps (ROUNDS + 1), t0
  mv ra, s10
  li a0, 0
  ret

  // Write pmpaddr0 on odd rounds and the R bit of entry 0 on even ones. Entry
  // 0 stays off, so machine-mode fetches are allowed either way.
  .align 2
  .globl trap_entry
trap_entry:
  addi s11, s11, 1
  andi t0, s1, 1
  beqz t0, 1f
  addi s2, s2, 1
  csrw pmpaddr0, s2
  j 2f
1:
  csrr t0, pmpcfg0
  xori t0, t0, PMP_R
  csrw pmpcfg0, t0
2:
  la t0, fill_key_done
  beqz s1, 3f
  addi s1, s1, -1
  li s0, ALTERNATIONS
  la t0, ENTRY
3:
  csrw mepc, t0
  mret

  .section .text.fill_key, "ax"
  .balign 8192
  .option push
  .option norvc

  // The second block jumps back to the first
  .org 0x338
  .globl fill_key_second
fill_key_second:
  auipc t3, 1
  jalr zero, 0(t3)
  .option rvc
  .rept SECOND_TAIL_SHORT
  c.nop
  .endr
  .option norvc
  .rept (12 - SECOND_TAIL_SHORT) / 2
  nop
  .endr

  // The first block counts its runs ahead of its pair and leaves by a trap
  .org 0x1338
  .globl fill_key_first
fill_key_first:
  .option rvc
  c.addi s0, -1
  c.beqz s0, fill_key_leave
  .option norvc
  auipc ra, 0xfffff
  jalr ra, -4(ra)
  .option rvc
  .rept FIRST_TAIL_SHORT
  c.nop
  .endr
  .option norvc
  .rept (10 - FIRST_TAIL_SHORT) / 2
  nop
  .endr
  nop
  nop
fill_key_leave:
  ecall
  .option pop

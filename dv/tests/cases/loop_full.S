// One-block loop for a full queue with commit held

#include "lvf_test.h"

#define ITERATIONS 4000

  .text
  .globl main
main:
  li a0, 0
  li s0, ITERATIONS

  // Count down a loop that is one fetch block, closed by a taken branch
  .balign 64
  .globl spin
spin:
  addi a0, a0, 1
  addi s0, s0, -1
  bnez s0, spin

  li a0, 0
  ret

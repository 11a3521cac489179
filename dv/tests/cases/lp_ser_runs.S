#include "gm_test.h"

// runs of a counted loop of one fetch block, each followed by a write of satp in a block of its
// own, which commits as a serializing instruction
  gm_boot
  li s0, 0
  li s5, 24
  .option push
  .option norvc
outer:
  li s2, 608
  j body

  .balign 64
body:
  addi s0, s0, 1
  addi s1, s1, 1
  addi s3, s3, 1
  addi s4, s4, 1
  addi s6, s6, 1
  addi s7, s7, 1
  addi s2, s2, -1
  bnez s2, body
  csrw satp, zero
  addi s5, s5, -1
  bnez s5, outer
  .option pop
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

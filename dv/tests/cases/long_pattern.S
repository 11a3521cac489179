#include "gm_test.h"

// the same kernel with a shorter span includes this file with its own values
#ifndef SPAN
#define ROUNDS 300
#define SPAN 200
#endif

  gm_boot
  li s0, ROUNDS
  li s1, 0
  li s3, 0

  // s1 alternates, so the first test of a round repeats the one two rounds back
round:
  xori s1, s1, 1
  beqz s1, first_done
  addi s3, s3, 3
first_done:
  li t0, SPAN
span:
  addi t0, t0, -1
  bnez t0, span

  // the same bit again, SPAN + 1 outcomes after the first test
  beqz s1, second_done
  addi s3, s3, 5
second_done:
  addi s0, s0, -1
  bnez s0, round

  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack 4096

#include "gm_test.h"

// one counted loop whose runs each end in a serializing instruction, in a block of its own because
// the entry of a serializing commit is released and does not train; with --flush-runs the
// testbench writes FLUSH in every run after the learning runs, so the next run starts on the
// flushed tables and its first blocks misfetch
  gm_boot
  li s0, 0
  li s6, 21
  .globl lp_run
lp_run:
  li s2, 500
  j 2f
  .balign 64
2:
  addi s0, s0, 1
  addi s2, s2, -1
  bnez s2, 2b
  .balign 64
  csrr t0, satp
  addi s6, s6, -1
  bnez s6, lp_run
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

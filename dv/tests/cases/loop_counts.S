#include "gm_test.h"

// A counted loop with a fixed trip count and its own closing branch. The body holds a number
// of branches that alternate with the count, so an iteration pushes 1 + body outcomes into the
// global history, and every trip count times that exceeds the 512 outcomes of the longest table.
// Such an exit looks like any other iteration to the tagged tables.
.macro counted_loop name, trips, body
  li t3, \trips
\name:
  addi s0, s0, 3
  .rept \body
  andi t1, t3, 1
  beqz t1, 1f
  xor s3, s3, s0
1:
  .endr
  addi t3, t3, -1
  bnez t3, \name
.endm

  gm_boot
  li s0, 0
  li s1, 20
  li s3, 0
pass:
  counted_loop short, 100, 5
  counted_loop middle, 250, 2
  counted_loop long, 600, 0

  li s2, 3
nest:
  counted_loop inner, 400, 1
  addi s2, s2, -1
  bnez s2, nest

  addi s1, s1, -1
  bnez s1, pass
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

#include "gm_test.h"

// five loops whose back edges share one set of the loop predictor, 512 bytes apart
.macro lp_set_loop name
  .balign 512
\name:
  mv t0, a0
1:
  addi s0, s0, 1
  addi t0, t0, -1
  bnez t0, 1b
  ret
.endm

  gm_boot
  li s0, 0

  // the four ways fill and become confident
  li s5, 8
fill:
  li a0, 201
  call loop_a
  li a0, 203
  call loop_b
  li a0, 205
  call loop_c
  li a0, 207
  call loop_d
  addi s5, s5, -1
  bnez s5, fill

  // loop a loses its trip count and ages out while loop e fails to allocate; loop a runs right
  // after loop e, so its lookups are in flight when loop e replaces its entry
  li s5, 14
  li s6, 150
replace:
  li a0, 209
  call loop_e
  mv a0, s6
  xori s6, s6, 150 ^ 230
  call loop_a
  li a0, 203
  call loop_b
  li a0, 205
  call loop_c
  li a0, 207
  call loop_d
  addi s5, s5, -1
  bnez s5, replace
  gm_exit

  lp_set_loop loop_a
  lp_set_loop loop_b
  lp_set_loop loop_c
  lp_set_loop loop_d
  lp_set_loop loop_e

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

#include "gm_test.h"

// short counted loops that the loop predictor overrides at nearly every block; loop a runs five
// iterations in every eighth pass instead of four, so some of its overrides are wrong, and loop c
// closes in slot 1 of the block whose slot 0 holds the exit of its inner loop
  gm_boot
  li s0, 0
  li s5, 800
outer:
  li s2, 4
  andi t1, s5, 7
  bnez t1, 1f
  li s2, 5
1:
  j loop_a

  .balign 64
loop_a:
  addi s0, s0, 1
  addi s2, s2, -1
  bnez s2, loop_a
  li s2, 3
  j loop_b

  .balign 64
loop_b:
  addi s0, s0, 2
  addi s2, s2, -1
  bnez s2, loop_b
  li s3, 3
  j loop_c

  .balign 64
loop_c:
  li s2, 4
loop_c_inner:
  addi s0, s0, 3
  addi s2, s2, -1
  bnez s2, loop_c_inner
  addi s3, s3, -1
  bnez s3, loop_c
  addi s5, s5, -1
  bnez s5, outer
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

#include "gm_test.h"

// the inner back edge closes in slot 0 and the outer one in slot 1 of the same block
  gm_boot
  li s0, 0
  li s5, 14
repeat:
  li s3, 7
  j outer
  .balign 64
outer:
  li s2, 300
inner:
  addi s0, s0, 1
  addi s2, s2, -1
  bnez s2, inner
  addi s3, s3, -1
  bnez s3, outer
  addi s5, s5, -1
  bnez s5, repeat
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

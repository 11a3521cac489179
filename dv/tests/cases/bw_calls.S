#include "gm_test.h"

  gm_boot
  li s0, 2000
loop:
  call level1
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

  .balign 32
level1:
  mv s2, ra
  addi a0, a0, 1
  call level2
  mv ra, s2
  ret

  .balign 32
level2:
  mv s3, ra
  addi a1, a1, 1
  call level3
  mv ra, s3
  ret

  .balign 32
level3:
  addi a2, a2, 1
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

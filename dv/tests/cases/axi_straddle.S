#include "gm_test.h"

  gm_boot
  li s0, 3
outer:
  la t1, target
  jalr t1
  addi s0, s0, -1
  bnez s0, outer
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  .balign 64
  .skip 62
  .option push
  .option norvc
target:
  addi a0, a0, 1
  li t2, 100
1:
  addi t2, t2, -1
  bnez t2, 1b
  ret
  .option pop
  gm_stack

#include "gm_test.h"

  gm_boot
  li s0, 600
  .balign 64
loop:
  .option push
  .option norvc
  .rept 56
  addi a0, a0, 1
  .endr
  .option pop
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

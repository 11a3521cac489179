#include "gm_test.h"

# blocks of four additions and a jump to the next block, run twice; in the first pass every block
# is cold and misfetches at its jump
  gm_boot
  li s0, 2
  .option push
  .option norvc
  .balign 32
loop:
  .rept 640
  addi t0, t0, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  j 1f
  .balign 32
1:
  .endr
  addi s0, s0, -1
  bnez s0, loop
  .option pop
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

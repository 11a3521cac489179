#include "gm_test.h"

# each block's slot 0 branch is taken except in one round of eight, the eighth round first, and
# its rest ends in a jump that only that round runs, so the first not-taken round mispredicts the
# branch and then misfetches the rest of the block under the same FTQ entry
  gm_boot
  li s0, 63
  .option push
  .option norvc
  .balign 32
loop:
  andi t6, s0, 7
  .rept 96
  .balign 32
  addi a0, a0, 1
  bnez t6, 2f
  addi a1, a1, 1
  addi a2, a2, 1
  j 3f
  .balign 32
2:
  addi a3, a3, 1
  .balign 32
3:
  .endr
  addi s0, s0, -1
  bnez s0, loop
  .option pop
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

#include "gm_test.h"

# the leaf returns past the address its call pushed, to a block that itself ends in a return, so
# every round has one return mispredict whose corrected block is reached by a return and is a
# return; the rounds alternate between two such blocks
  gm_boot
  li s0, 400
loop:
  call middle
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

  .balign 32
middle:
  addi sp, sp, -16
  sd ra, 0(sp)
  andi t0, s0, 1
  la s5, back_even
  beqz t0, 1f
  la s5, back_odd
1:
  call leaf
  addi a0, a0, 1
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .balign 32
back_even:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .balign 32
back_odd:
  addi a1, a1, 1
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .balign 32
leaf:
  addi a2, a2, 1
  mv ra, s5
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

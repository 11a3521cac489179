#include "gm_test.h"

# one random branch per iteration among predictable blocks, so a mispredict restarts at the
# less recent successor while every path through the loop is warm
  gm_boot
  li s0, 3000
  li s4, 0x2545f491
  li t6, 1
loop:
  slli t0, s4, 13
  xor s4, s4, t0
  srli t0, s4, 7
  xor s4, s4, t0
  slli t0, s4, 17
  xor s4, s4, t0
  j step1

  .balign 32
step1:
  andi t1, s4, 1
  beqz t1, side
  addi a0, a0, 1
  addi a1, a1, 2
  j join

  .balign 32
side:
  addi a2, a2, 1
  bnez t6, join
  addi a2, a2, 2

  .balign 32
join:
  addi a3, a3, 1
  call leaf
  addi a4, a4, 1
  j tail

  .balign 32
tail:
  addi a5, a5, 1
  beqz t6, tail
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

  .balign 32
leaf:
  addi a6, a6, 1
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

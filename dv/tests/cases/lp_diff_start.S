#include "gm_test.h"

// a data-dependent forward branch in the body makes the back edge start its block either at the
// top of the body (slot 1) or at the join point (slot 0)
  gm_boot
  li s0, 0
  li a0, 0x2545f491
  li s5, 12
repeat:
  li s1, 260
  j body
  .balign 64
body:
  slli a1, a0, 13
  xor a0, a0, a1
  srli a1, a0, 7
  xor a0, a0, a1
  andi a2, a0, 1
  beqz a2, join
  addi s0, s0, 3
  xori s0, s0, 5
join:
  addi s1, s1, -1
  bnez s1, body
  addi s5, s5, -1
  bnez s5, repeat
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

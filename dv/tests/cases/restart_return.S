#include "gm_test.h"

// a slot 0 branch taken seven times in eight, followed in its block by a return; when it falls
// through, the corrected block after the rest of the block is the return target
.macro site number
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
  andi a1, s1, 7
  call pick
  addi a2, a2, \number
  j after\number
  .balign 32
after\number:
  addi a4, a4, 1
.endm

  gm_boot
  li s0, 800
  li s1, 0x2545f4914f6cdd1d
loop:
  site 0
  site 1
  site 2
  site 3
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

  .balign 64
pick:
  bnez a1, 1f
  ret
  .balign 32
1:
  mv t2, ra
  call leaf
  mv ra, t2
  ret

  .balign 32
leaf:
  addi a5, a5, 1
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

#include "gm_test.h"

# a branch of random direction just before an indirect jump or a return, so that a mispredicted branch has a
# younger indirect transfer on its wrong path, mostly in its own block
.macro next_random
  slli t1, s1, 13
  xor s1, s1, t1
  srli t1, s1, 7
  xor s1, s1, t1
  slli t1, s1, 17
  xor s1, s1, t1
.endm

  gm_boot
  li s1, 0x2545f4914f6cdd1d
  li s0, 300
  la s2, join
loop:
  andi t2, s1, 1
  beqz t2, far
  jalr zero, 0(s2)
far:
  addi a1, a1, 1
join:
  next_random
  call choose
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

choose:
  andi t3, s1, 2
  bnez t3, 1f
  ret
1:
  addi a2, a2, 1
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

#include "gm_test.h"

  gm_boot
  li s0, 0
  li s1, 40
outer:
  li s2, 0
inner:
  andi t0, s2, 3
  beqz t0, skip_add
  addi s0, s0, 1
skip_add:
  andi t1, s2, 7
  li t2, 5
  bne t1, t2, no_pattern
  xori s0, s0, 0x55
no_pattern:
  addi s2, s2, 1
  li t3, 24
  blt s2, t3, inner
  andi t4, s1, 1
  bnez t4, odd_pass
  addi s0, s0, 3
  j pass_done
odd_pass:
  slli s0, s0, 1
  srli s0, s0, 1
pass_done:
  addi s1, s1, -1
  bnez s1, outer

  li s3, 300
  li s4, 0x9e3779b9
history:
  slli t0, s4, 13
  xor s4, s4, t0
  srli t0, s4, 7
  xor s4, s4, t0
  slli t0, s4, 17
  xor s4, s4, t0
  andi t1, s4, 1
  beqz t1, history_zero
  addi s0, s0, 7
history_zero:
  andi t2, s3, 15
  bnez t2, history_next
  addi s0, s0, -1
history_next:
  addi s3, s3, -1
  bnez s3, history
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

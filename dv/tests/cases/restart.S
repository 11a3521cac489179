#include "gm_test.h"

  gm_boot
  li s0, 600
  li s4, 0x2545f491
loop:
  slli t0, s4, 13
  xor s4, s4, t0
  srli t0, s4, 7
  xor s4, s4, t0
  slli t0, s4, 17
  xor s4, s4, t0
  andi t1, s4, 1
  beqz t1, slot0_target
  addi a0, a0, 1
  andi t2, s4, 2
  bnez t2, slot1_target
  addi a1, a1, 1
slot1_target:
  addi a2, a2, 1
slot0_target:
  srli t3, s4, 3
  andi t3, t3, 3
  slli t3, t3, 3
  la t4, targets
  add t4, t4, t3
  ld t4, 0(t4)
  jr t4
case0:
  addi a3, a3, 1
  j join
case1:
  addi a3, a3, 2
  j join
case2:
  addi a3, a3, 3
  j join
case3:
  addi a3, a3, 4
join:
  andi t5, s0, 63
  bnez t5, no_recursion
  li a0, 80
  call recurse
no_recursion:
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

recurse:
  beqz a0, recurse_done
  addi sp, sp, -16
  sd ra, 0(sp)
  addi a0, a0, -1
  call recurse
  ld ra, 0(sp)
  addi sp, sp, 16
recurse_done:
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  .section .rodata
  .balign 8
targets:
  .quad case0, case1, case2, case3

  gm_stack

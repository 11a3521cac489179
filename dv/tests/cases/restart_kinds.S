#include "gm_test.h"

.macro bypass name, next
  .balign 32
\name:
  addi a0, a0, 1
  bne zero, zero, \name
  addi a1, a1, 3
  xor a2, a2, a0
  add a3, a3, a1
  j \next
.endm

.macro early name, next
  .balign 32
\name:
  addi a4, a4, 1
  addi a5, a5, 2
  bnez t6, \next
  addi a4, a4, 5
.endm

  gm_boot
  li s0, 1500
  li t6, 1
  la s6, via_register
  bypass loop, b1
  early b1, b2
  .balign 32
b2:
  addi a0, a0, 1
  beqz t6, b2
  addi a1, a1, 2
  call leaf
  addi a1, a1, 1
  j b3
  bypass b3, b4
  .balign 32
b4:
  addi a2, a2, 1
  xor a3, a3, a2
  jr s6
  .balign 32
via_register:
  addi a3, a3, 1
  beq t6, zero, via_register
  addi a4, a4, 1
  addi a5, a5, 1
  bnez t6, b5
  .balign 32
  early b5, b6
  .balign 32
b6:
  addi a6, a6, 1
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

  .balign 32
leaf:
  addi a7, a7, 1
  beqz zero, 1f
1:
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

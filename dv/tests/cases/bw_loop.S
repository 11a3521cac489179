#include "gm_test.h"

.macro block name, next
  .balign 32
\name:
  addi a0, a0, 1
  addi a1, a1, 3
  xor a2, a2, a0
  add a3, a3, a1
  addi a4, a4, -1
  j \next
.endm

  gm_boot
  li s0, 1200
  li t6, 1
  block loop, b1
  block b1, b2
  .balign 32
b2:
  addi a0, a0, 1
  addi a1, a1, 3
  xor a2, a2, a0
  add a3, a3, a1
  bnez t6, b3
  nop
  .balign 32
  block b3, b4
  block b4, b5
  block b5, b6
  .balign 32
b6:
  addi a5, a5, 1
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

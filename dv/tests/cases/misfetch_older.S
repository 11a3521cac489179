#include "gm_test.h"

// blocks seen once per pass, each with a slot 0 branch that never takes and a jump that the
// BTB does not know on the first pass, so the block misfetches with its branch still unresolved
.macro cold_block
  .balign 32
  addi t0, t0, 1
  beq t0, zero, 1f
  addi t1, t1, 1
  j 1f
  .balign 32
1:
.endm

// a counted loop between groups of cold blocks, so that restores carry loop counts
.macro group
  .rept 32
  cold_block
  .endr
  li t3, 20
2:
  addi t4, t4, 1
  addi t3, t3, -1
  bnez t3, 2b
.endm

  gm_boot
  li s0, 3
pass:
  .rept 48
  group
  .endr
  addi s0, s0, -1
  bnez s0, pass
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

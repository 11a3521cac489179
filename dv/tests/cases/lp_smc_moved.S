#include "gm_test.h"

#define NOP 0x00000013

// The loop block holds a conditional that is never taken ahead of its back edge, so its BTB
// entry names the back edge in slot 1. Each round rewrites that conditional into a nop or back,
// and fence.i leaves the entry stale: the first fetch of the changed block misfetches, and the
// repair finds the looked-up back edge in the other slot.
  gm_boot
  li s0, 0
  li s4, 0
  la s1, patch_cond
  lw s6, 0(s1)
  li s7, NOP
  xor s7, s7, s6
  li s5, 24
round:
  li s8, 6
warm:
  call lp_kernel
  addi s8, s8, -1
  bnez s8, warm
  lw t0, 0(s1)
  xor t0, t0, s7
  sw t0, 0(s1)
  fence.i
  addi s5, s5, -1
  bnez s5, round
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  .section .smc, "awx"
  .option push
  .option norvc
  .balign 64
lp_kernel:
  li s2, 9
  j lp_body

  .balign 64
lp_body:
  addi s0, s0, 1
patch_cond:
  bnez s4, lp_never
  addi s2, s2, -1
  bnez s2, lp_body
  ret
lp_never:
  ret
  .option pop

  gm_stack

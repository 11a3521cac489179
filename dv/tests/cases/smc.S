#include "gm_test.h"

#define ADDI_A0_A0 0x00050513

  gm_boot
  li s0, 1
  la s1, patch_site
  la s2, patch_branch
loop:
  slli t0, s0, 20
  li t1, ADDI_A0_A0
  or t0, t0, t1
  sw t0, 0(s1)
  fence.i
  call patch_site
  andi t2, s0, 1
  beqz t2, keep_branch
  lw t3, 0(s2)
  li t4, 0x1000
  xor t3, t3, t4
  sw t3, 0(s2)
  fence.i
keep_branch:
  call patch_branch
  addi s0, s0, 1
  li t5, 24
  blt s0, t5, loop
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  .section .smc, "awx"
  .option push
  .option norvc
  .balign 64
patch_site:
  addi a0, a0, 0
  ret

  .balign 64
patch_branch:
  beq zero, zero, 1f
  addi a1, a1, 1
1:
  ret
  .option pop

  gm_stack

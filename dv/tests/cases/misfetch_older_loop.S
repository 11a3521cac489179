#include "gm_test.h"

#define NOP 0x00000013
#define SITE_BYTES 160
#define PATCH_OFFSET 44
#define SITES 8

// The jump at the patch point is a nop on alternate rounds. While it is a nop the block falls into
// the counted loop behind it. When the jump is back, the BTB still predicts the fall-through, so the
// wrong path runs the loop and moves its count before predecode corrects the block, and the slot 0
// branch of the block is still unresolved for an older mispredict.
.macro site
  .balign 32
  li t3, 12
  j 5f
  .balign 32
5:
  addi t0, t0, 1
  beq t0, zero, 9f
  addi t1, t1, 1
  j 7f
  .balign 32
6:
  addi t4, t4, 1
  addi t3, t3, -1
  bnez t3, 6b
  .balign 32
  j 8f
  .balign 32
7:
  j 6b
  .balign 32
8:
.endm

  gm_boot
  la s1, sites
  lw s2, PATCH_OFFSET(s1)
  li s3, NOP
  li s0, 60
round:
  andi t5, s0, 1
  mv t6, s2
  bnez t5, 1f
  mv t6, s3
1:
  mv a0, s1
  li a1, SITES
2:
  sw t6, PATCH_OFFSET(a0)
  addi a0, a0, SITE_BYTES
  addi a1, a1, -1
  bnez a1, 2b
  fence.i
  call sites
  addi s0, s0, -1
  bnez s0, round
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  .section .smc, "awx"
  .option push
  .option norvc
  .balign 64
sites:
  .rept SITES
  site
  .endr
9:
  ret
  .option pop

  gm_stack

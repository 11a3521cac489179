#include "gm_test.h"

// Calls of two nested functions. The inner one writes satp, the program's only serializing
// instruction, in every eighth call, seven blocks before its return, and runs warm in the calls
// between. An owner change at that commit clears the return stack, so both returns that follow it
// have no predicted target.
  gm_boot
  li s0, 0
  li s1, 0
  li s3, 200
loop:
  call outer
  addi s3, s3, -1
  bnez s3, loop
  gm_exit

  .balign 64
outer:
  addi sp, sp, -16
  sd ra, 0(sp)
  call inner
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .option push
  .option norvc
  .balign 64
inner:
  .rept 13
  addi s1, s1, 1
  .endr
  andi t0, s3, 7
  bnez t0, 1f
  csrw satp, zero
1:
  .rept 48
  addi s1, s1, 1
  .endr
  addi s1, s1, 1
  ret
  .option pop

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

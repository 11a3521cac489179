#include "gm_test.h"

# each site calls a function that returns past the code after the call, so the return is
# predicted into code that never runs; that code is some plain blocks and then a jump, which
# misfetches because no block of it is ever trained
.macro site number, plain
  la s5, resume\number
  call skip
  .option push
  .option norvc
  .balign 32
  .rept \plain * 8
  addi t0, t0, 1
  .endr
  j cold\number
  .option pop
  .balign 32
cold\number:
  addi t1, t1, 1
  jal t2, cold\number
  .balign 32
resume\number:
  addi a\number, a\number, 1
.endm

  gm_boot
  li s0, 400
loop:
  site 0, 2
  site 1, 3
  site 2, 4
  site 3, 5
  site 4, 6
  site 5, 7
  site 6, 8
  site 7, 9
  addi s0, s0, -1
  beqz s0, done
  j loop
done:
  gm_exit

  .balign 32
skip:
  mv ra, s5
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

#include "gm_test.h"

# restart_misfetch with twice the sites and one plain block fewer at each: a return predicted
# into code that never runs reaches its jump block one cycle sooner, so that the registered
# misfetch of the jump block falls where the return's mispredict arrives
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
  addi t3, t3, 1
.endm

  gm_boot
  li s0, 400
loop:
  site 0, 1
  site 1, 2
  site 2, 3
  site 3, 4
  site 4, 5
  site 5, 6
  site 6, 7
  site 7, 8
  site 8, 1
  site 9, 2
  site 10, 3
  site 11, 4
  site 12, 5
  site 13, 6
  site 14, 7
  site 15, 8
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

#include "gm_test.h"

  gm_boot
  li s0, 200
  li s1, 0
again:
  call leaf
  call nest1
  call twice
  call ret_after_ret
  addi s0, s0, -1
  bnez s0, again
  gm_exit

  .balign 64
leaf:
  addi s1, s1, 1
  ret

nest1:
  addi sp, sp, -16
  sd ra, 0(sp)
  call nest2
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

nest2:
  addi sp, sp, -16
  sd ra, 0(sp)
  call nest3
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

nest3:
  mv t0, ra
  call leaf
  mv ra, t0
  ret

twice:
  mv t1, ra
  jal t0, inner_leaf
  jal t0, inner_leaf
  mv ra, t1
  ret

inner_leaf:
  addi s1, s1, 2
  jr t0

ret_after_ret:
  jal t0, ret_inner
  ret

ret_inner:
  addi s1, s1, 3
  jr t0

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

#include "gm_test.h"

// one loop run in machine mode with 600 iterations and in user mode with 900
  gm_boot
  gm_pmp_open
  la t0, lp_trap
  csrw mtvec, t0
  li s0, 0
  li s6, 14
round:
  li a0, 600
  call lp_body
  la t0, user_part
  csrw mepc, t0
  li t0, 0x1800
  csrc mstatus, t0
  mret
user_part:
  li a0, 900
  call lp_body
  ecall
back_in_machine:
  addi s6, s6, -1
  bnez s6, round
  gm_exit

  .balign 64
lp_body:
  mv t0, a0
1:
  addi s0, s0, 1
  addi t0, t0, -1
  bnez t0, 1b
  ret

  // only the user-mode ecall is expected
  .balign 4
lp_trap:
  csrr t0, mcause
  li t1, 8
  bne t0, t1, gm_machine_trap
  j back_in_machine

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

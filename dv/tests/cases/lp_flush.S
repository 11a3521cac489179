#include "gm_test.h"

// the loops warm the BTB and the conditional predictor, then the testbench flushes the loop
// predictor at lp_phase2, so the first mispredict of each back edge after it is its exit
  gm_boot
  li s0, 0
  li s6, 2
warm:
  li a0, 100
  call lp_body
  li a0, 1500
  call lp_body_long
  addi s6, s6, -1
  bnez s6, warm
  .globl lp_phase2
lp_phase2:
  nop
  li s6, 12
counted:
  li a0, 100
  call lp_body
  li a0, 1500
  call lp_body_long
  addi s6, s6, -1
  bnez s6, counted
  gm_exit

  .balign 64
lp_body:
  mv s2, a0
1:
  addi s0, s0, 1
  addi s2, s2, -1
  bnez s2, 1b
  ret

  .balign 64
lp_body_long:
  mv s2, a0
1:
  addi s0, s0, 3
  addi s2, s2, -1
  bnez s2, 1b
  ret

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack

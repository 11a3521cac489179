#include "gm_test.h"

#define DISPATCHES 800

  gm_boot
  li s0, DISPATCHES
  li s1, 0
  li s3, 0
  la s4, successor
  la s5, targets

  // each case is followed by one fixed case, so the eight targets repeat in a cycle of eight
  // the cases are 256 bytes apart and differ only in address bits 8 to 10
dispatch:
  slli t0, s1, 3
  add t0, t0, s4
  ld s1, 0(t0)
  slli t1, s1, 3
  add t1, t1, s5
  ld t2, 0(t1)
  addi s0, s0, -1
  beqz s0, finish
  jr t2

  .balign 256
case_0:
  addi s3, s3, 1
  j dispatch
  .balign 256
case_1:
  addi s3, s3, 2
  j dispatch
  .balign 256
case_2:
  xori s3, s3, 3
  j dispatch
  .balign 256
case_3:
  addi s3, s3, 4
  j dispatch
  .balign 256
case_4:
  slli s3, s3, 1
  j dispatch
  .balign 256
case_5:
  addi s3, s3, 6
  j dispatch
  .balign 256
case_6:
  srli s3, s3, 1
  j dispatch
  .balign 256
case_7:
  addi s3, s3, 8
  j dispatch

finish:
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  .section .rodata
  .balign 8
successor:
  .dword 2, 7, 5, 6, 0, 1, 4, 3
targets:
  .dword case_0, case_1, case_2, case_3, case_4, case_5, case_6, case_7

  gm_stack 4096

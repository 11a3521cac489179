#include "gm_test.h"

// one block reached through 32 cases drawn at random, so that its BTB row, which follows the
// path, differs from one visit to the next and the block gets entries in many rows of both ways
  gm_boot
  li s0, 6000
  li s1, 0x9e3779b97f4a7c15
  la s4, cases
loop:
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
  andi t0, s1, 31 << 3
  add t0, t0, s4
  ld t2, 0(t0)
  jr t2

  .balign 32
back:
  addi s0, s0, -1
  bnez s0, loop
  gm_exit

  .balign 64
  .skip 0
case_0:
  addi s3, s3, 1
  j back
  .balign 64
  .skip 22
case_1:
  addi s3, s3, 2
  j back
  .balign 64
  .skip 44
case_2:
  addi s3, s3, 3
  j back
  .balign 64
  .skip 6
case_3:
  addi s3, s3, 4
  j back
  .balign 64
  .skip 28
case_4:
  addi s3, s3, 5
  j back
  .balign 64
  .skip 50
case_5:
  addi s3, s3, 6
  j back
  .balign 64
  .skip 12
case_6:
  addi s3, s3, 7
  j back
  .balign 64
  .skip 34
case_7:
  addi s3, s3, 8
  j back
  .balign 64
  .skip 56
case_8:
  addi s3, s3, 9
  j back
  .balign 64
  .skip 18
case_9:
  addi s3, s3, 10
  j back
  .balign 64
  .skip 40
case_10:
  addi s3, s3, 11
  j back
  .balign 64
  .skip 2
case_11:
  addi s3, s3, 12
  j back
  .balign 64
  .skip 24
case_12:
  addi s3, s3, 13
  j back
  .balign 64
  .skip 46
case_13:
  addi s3, s3, 14
  j back
  .balign 64
  .skip 8
case_14:
  addi s3, s3, 15
  j back
  .balign 64
  .skip 30
case_15:
  addi s3, s3, 16
  j back
  .balign 64
  .skip 52
case_16:
  addi s3, s3, 17
  j back
  .balign 64
  .skip 14
case_17:
  addi s3, s3, 18
  j back
  .balign 64
  .skip 36
case_18:
  addi s3, s3, 19
  j back
  .balign 64
  .skip 58
case_19:
  addi s3, s3, 20
  j back
  .balign 64
  .skip 20
case_20:
  addi s3, s3, 21
  j back
  .balign 64
  .skip 42
case_21:
  addi s3, s3, 22
  j back
  .balign 64
  .skip 4
case_22:
  addi s3, s3, 23
  j back
  .balign 64
  .skip 26
case_23:
  addi s3, s3, 24
  j back
  .balign 64
  .skip 48
case_24:
  addi s3, s3, 25
  j back
  .balign 64
  .skip 10
case_25:
  addi s3, s3, 26
  j back
  .balign 64
  .skip 32
case_26:
  addi s3, s3, 27
  j back
  .balign 64
  .skip 54
case_27:
  addi s3, s3, 28
  j back
  .balign 64
  .skip 16
case_28:
  addi s3, s3, 29
  j back
  .balign 64
  .skip 38
case_29:
  addi s3, s3, 30
  j back
  .balign 64
  .skip 0
case_30:
  addi s3, s3, 31
  j back
  .balign 64
  .skip 22
case_31:
  addi s3, s3, 32
  j back

  .balign 4
gm_machine_trap:
  gm_exit

  .section .rodata
  .balign 8
cases:
  .dword case_0
  .dword case_1
  .dword case_2
  .dword case_3
  .dword case_4
  .dword case_5
  .dword case_6
  .dword case_7
  .dword case_8
  .dword case_9
  .dword case_10
  .dword case_11
  .dword case_12
  .dword case_13
  .dword case_14
  .dword case_15
  .dword case_16
  .dword case_17
  .dword case_18
  .dword case_19
  .dword case_20
  .dword case_21
  .dword case_22
  .dword case_23
  .dword case_24
  .dword case_25
  .dword case_26
  .dword case_27
  .dword case_28
  .dword case_29
  .dword case_30
  .dword case_31

  gm_stack

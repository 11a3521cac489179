#include "gm_test.h"

#define ROUNDS 160
#define STRIDE 16384

  gm_boot
  li s0, ROUNDS
  li s1, 0
  la t0, stride_0
  jr t0

  .balign 4
gm_machine_trap:
  gm_exit

  // sixteen jump blocks 2^14 bytes apart, so every address bit below 14 is the same
  .section .far, "ax"
  .irp index, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14
  .balign STRIDE
stride_\index:
  addi s1, s1, \index
  j stride_\index\()_next
  .endr

  .set stride_0_next, stride_1
  .set stride_1_next, stride_2
  .set stride_2_next, stride_3
  .set stride_3_next, stride_4
  .set stride_4_next, stride_5
  .set stride_5_next, stride_6
  .set stride_6_next, stride_7
  .set stride_7_next, stride_8
  .set stride_8_next, stride_9
  .set stride_9_next, stride_10
  .set stride_10_next, stride_11
  .set stride_11_next, stride_12
  .set stride_12_next, stride_13
  .set stride_13_next, stride_14
  .set stride_14_next, stride_15

  .balign STRIDE
stride_15:
  addi s0, s0, -1
  bnez s0, stride_0
  gm_exit

  gm_stack 4096

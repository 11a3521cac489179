#include "gm_test.h"

// the kernel of long_pattern at one span, in a copy of its own
.macro span_kernel span, rounds
span_\span:
  li s0, \rounds
  li s1, 0
span_\span\()_round:
  xori s1, s1, 1
  beqz s1, 1f
  addi s3, s3, 3
1:
  li t0, \span
2:
  addi t0, t0, -1
  bnez t0, 2b
  beqz s1, 3f
  addi s3, s3, 5
3:
  addi s0, s0, -1
  bnez s0, span_\span\()_round
.endm

  gm_boot
  li s3, 0
  span_kernel 64, 80
  span_kernel 96, 80
  span_kernel 128, 80
  span_kernel 160, 80
  span_kernel 192, 80
  span_kernel 224, 80
  span_kernel 256, 80
  span_kernel 288, 80
  span_kernel 320, 80
  span_kernel 352, 80
  span_kernel 384, 80
  span_kernel 416, 80
  span_kernel 448, 80
span_end:
  gm_exit

  .balign 4
gm_machine_trap:
  gm_exit

  gm_stack 4096

#include "gm_test.h"

#define ROUNDS 200

  gm_boot
  li s0, ROUNDS
  li s1, 0
  la s3, scratch
  li t1, GM_EXIT_DEVICE
  sub s2, t1, s3
  li s4, GM_EXIT_PASS
  la t0, skew_0
  jr t0

  .balign 4
gm_machine_trap:
  gm_exit

  // Eight jump blocks in a cycle, all with bit 4 set and bits 5, 2 and 1 clear, so the path
  // history and the column bits are the same for every lookup. The offsets change address bits
  // 9:1 and 18:10 by the same vector, or bit 19 alone, which leaves one row in way 0 and eight
  // rows in way 1.
  .section .far, "ax"
  .org 0x00010
skew_0:
  addi s1, s1, 1
  j skew_1

  .org 0x08050
skew_2:
  addi s1, s1, 3
  j skew_3

  .org 0x10090
skew_4:
  addi s1, s1, 5
  j skew_5

  .org 0x20110
skew_6:
  addi s1, s1, 7
  j skew_7

  // The last round stores to the exit device instead of the scratch word. The cycle has no
  // branch, so the instructions traced after that store belong to ordinary rounds.
  .org 0x40210
skew_7:
  addi s0, s0, -1
  seqz t2, s0
  neg t2, t2
  and t3, t2, s2
  add t0, s3, t3
  sw s4, 0(t0)
  j skew_0

  .org 0x80010
skew_1:
  addi s1, s1, 2
  j skew_2

  .org 0x81018
skew_3:
  addi s1, s1, 4
  j skew_4

  .org 0x980d0
skew_5:
  addi s1, s1, 6
  j skew_6

  .section .bss
  .balign 8
scratch:
  .space 8

  gm_stack 4096

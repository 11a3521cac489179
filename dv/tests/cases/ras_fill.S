#include "gm_test.h"

#ifndef DEPTH
#define DEPTH 32
#endif
// a round mispredicts at most three returns: the return to round, whose entry the squashed path
// may overwrite, the return with nothing pushed, and the first return in user mode
#ifndef ROUNDS
#define ROUNDS 12
#endif

#define MPP_MASK 0x1800
#define CAUSE_USER_ECALL 8

  gm_boot
  gm_pmp_open
  li s0, ROUNDS

round:
  li a0, DEPTH - 2
  jal ra, climb

  # return with nothing pushed for it
  la ra, to_user
  ret

machine_again:
  addi s0, s0, -1
  bnez s0, round
  gm_exit

to_user:
  li t0, MPP_MASK
  csrc mstatus, t0
  la t0, user
  csrw mepc, t0
  mret

  # the owner changes on the way in, so this return meets an empty stack
  .balign 64
user:
  la t0, user_ecall
  jr t0
  nop
user_ecall:
  ecall

  # the ecall traps without a change of owner, but its block is predicted on to the call. At the
  # deepest level that push takes the count to DEPTH on a path that the trap squashes.
  .balign 64
climb:
  ecall
  addi sp, sp, -16
  sd ra, 0(sp)
  addi a0, a0, -1
  jal ra, climb
  ld ra, 0(sp)
  addi sp, sp, 16
climb_base:
  ret

  .balign 64
gm_machine_trap:
  csrr t0, mcause
  li t1, CAUSE_USER_ECALL
  beq t0, t1, from_user
  csrr t0, mepc
  addi t0, t0, 4
  bnez a0, 1f
  la t0, climb_base
1:
  csrw mepc, t0
  j machine_return
from_user:
  la t0, machine_again
  csrw mepc, t0
machine_return:
  li t0, MPP_MASK
  csrs mstatus, t0
  mret

  gm_stack

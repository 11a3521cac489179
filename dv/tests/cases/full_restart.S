#include "gm_test.h"

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_A 0x40
#define PTE_D 0x80
#define LEAF_RWX (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define PTE(pa, flags) ((((pa) >> 12) << 10) | (flags))

#define ROOT_SV39 0x80010000
#define ROOT_SV48 0x80011000
#define L2_ALIAS 0x80012000
#define SATP_SV39 ((8 << 60) | (3 << 44) | (ROOT_SV39 >> 12))
#define SATP_SV48 ((9 << 60) | (4 << 44) | (ROOT_SV48 >> 12))
# Sv48 maps the first gigabyte of RAM a second time at 0x41000000000, which is not canonical under Sv39
#define ALIAS_DELTA (0x41000000000 - 0x80000000)
#define ROUNDS 8

.macro next_random
  slli t1, s1, 13
  xor s1, s1, t1
  srli t1, s1, 7
  xor s1, s1, t1
  slli t1, s1, 17
  xor s1, s1, t1
.endm

# each fetch fault returns to s11
  gm_boot
  gm_pmp_open
  li s1, 0x2545f4914f6cdd1d
#ifndef FULL_TRANSLATED_ONLY
  li s0, ROUNDS
m_round:
  # a restart above the 56-bit space, then an unchanged restart back
  la s11, 1f
  li t1, 0x0100000000000000
  or t0, s11, t1
  csrw mepc, t0
  li t0, 0x1800
  csrs mstatus, t0
  mret
1:
  call work
  # a taken jump above the 56-bit space
  la s11, 2f
  li t1, 0x0200000000000000
  or t2, s11, t1
  jr t2
2:
  call work
  addi s0, s0, -1
  bnez s0, m_round
#endif

  # page faults of supervisor fetch trap to supervisor mode, so that neither the trap nor its return changes the mode
  li t0, 1 << 12
  csrw medeleg, t0
  la t0, s_trap
  csrw stvec, t0
  li t0, SATP_SV48
  csrw satp, t0
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x800
  csrs mstatus, t0
  la t0, s_main
  csrw mepc, t0
  mret

# a loop without other branches, long enough to reuse every FTQ entry, then random directions and targets
work:
  li t3, 150
1:
  addi a0, a0, 1
  addi t3, t3, -1
  bnez t3, 1b
  li t3, 8
2:
  next_random
  andi t2, s1, 1
  beqz t2, 3f
  addi a1, a1, 1
3:
  addi t3, t3, -1
  bnez t3, 2b
  andi t2, s1, 2
  la t4, target_a
  beqz t2, 4f
  la t4, target_b
4:
  jr t4
target_a:
  addi a3, a3, 1
  ret
target_b:
  addi a4, a4, 1
  ret

  .balign 4
gm_machine_trap:
  csrr t5, mcause
  li t6, 9
  beq t5, t6, finish
  csrw mepc, s11
  mret
finish:
  gm_exit

  .section .s1g, "ax"
s_main:
  li s0, ROUNDS
s_round:
  li t0, SATP_SV48
  csrw satp, t0
  sfence.vma
  # the switch to Sv39 runs from the alias, so fetch restarts at an address Sv39 cannot translate
  la s11, 1f
  la t2, alias_switch
  li t1, ALIAS_DELTA
  add t2, t2, t1
  jr t2
1:
  call work
  addi s0, s0, -1
  bnez s0, s_round
  ecall

alias_switch:
  li t0, SATP_SV39
  csrw satp, t0
  addi a5, a5, 1

  .balign 4
s_trap:
  csrw sepc, s11
  sret

  .section .pt, "aw"
  .balign 4096
root_sv39:
  .quad 0
  .quad 0
  .quad PTE(0x80000000, LEAF_RWX)
  .fill 509, 8, 0
root_sv48:
  .quad PTE(ROOT_SV39, PTE_V)
  .fill 7, 8, 0
  .quad PTE(L2_ALIAS, PTE_V)
  .fill 503, 8, 0
l2_alias:
  .fill 64, 8, 0
  .quad PTE(0x80000000, LEAF_RWX)
  .fill 447, 8, 0

  gm_stack

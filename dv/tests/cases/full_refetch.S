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
#define SATP_SV39 ((8 << 60) | (3 << 44) | (ROOT_SV39 >> 12))
#define SATP_SV48 ((9 << 60) | (4 << 44) | (ROOT_SV48 >> 12))
#define ROUNDS 6
#ifndef FAR_REG
#define FAR_REG t1
#endif

# an indirect jump (not a return) to an address that the block cannot fetch, whose trap returns to s11
.macro far_jump target
  la s11, .Lback\@
  li FAR_REG, \target
  jr FAR_REG
.Lback\@:
.endm

# the same to a block of the loop, with bits set above the range that the mode fetches
.macro far_jump_alias label, high
  la s11, .Lback\@
  la FAR_REG, \label
  li t2, \high
  or FAR_REG, FAR_REG, t2
  jr FAR_REG
.Lback\@:
.endm

  gm_boot
  gm_pmp_open
#ifndef FULL_TRANSLATED_ONLY
  li s0, ROUNDS
m_loop:
  far_jump 0xc000000080000100
  far_jump 0x0100000080000100
  far_jump_alias m_loop, 0xc000000000000000
  addi s0, s0, -1
  bnez s0, m_loop
#endif

  li t0, SATP_SV39
  csrw satp, t0
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x800
  csrs mstatus, t0
  la t0, s_main
  csrw mepc, t0
  mret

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
sv39_loop:
  far_jump 0x0000011100020100
  far_jump 0xffffff0080000100
  far_jump 0x0000004000000000
  far_jump_alias sv39_loop, 0x0000010000000000
  addi s0, s0, -1
  bnez s0, sv39_loop

  li t0, SATP_SV48
  csrw satp, t0
  sfence.vma
  li s0, ROUNDS
sv48_loop:
  far_jump 0x0001000080000100
  far_jump 0xffff7fff80000100
  far_jump_alias sv48_loop, 0x0001000000000000
  addi s0, s0, -1
  bnez s0, sv48_loop
  ecall

  .section .pt, "aw"
  .balign 4096
root_sv39:
  .quad 0
  .quad 0
  .quad PTE(0x80000000, LEAF_RWX)
  .fill 509, 8, 0
root_sv48:
  .quad PTE(ROOT_SV39, PTE_V)
  .fill 511, 8, 0

  gm_stack

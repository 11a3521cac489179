#include "gm_test.h"

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_A 0x40
#define PTE_D 0x80
#define LEAF_RWX (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define LEAF_RX (PTE_V | PTE_R | PTE_X | PTE_A)
#define PTE(pa, flags) ((((pa) >> 12) << 10) | (flags))

#define ROOT 0x80010000
#define L1 0x80011000
#define L0 0x80012000
#define VA_CODE 0x40400000
#define SATP_VALUE ((8 << 60) | (1 << 44) | (ROOT >> 12))

  gm_boot
  gm_pmp_open
  li t0, SATP_VALUE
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
  gm_exit

  .section .s1g, "ax"
s_main:
  li s0, 8
1:
  li t1, VA_CODE + 0x0020
  jalr t1
  li t1, VA_CODE + 0x0420
  jalr t1
  li t1, VA_CODE + 0x1fe0
  jalr t1
  li t1, VA_CODE + 0x3fe0
  jalr t1
  li t1, VA_CODE + 0x5fe0
  jalr t1
  addi s0, s0, -1
  bnez s0, 1b
  ecall

# each marked instruction ends a line or a page and is followed by a walk through 60 pages
  .section .s4k, "ax"
  .option push

  .org 0x0020
  .option rvc
  .rept 14
  c.nop
  .endr
  .option norvc
refetch_fault_0:
  addi a0, a0, 1
  j hops

  .org 0x0420
  .option rvc
  .rept 15
  c.nop
  .endr
refetch_fault_1:
  c.addi a0, 1
  .option norvc
  j hops

  .org 0x1fe0
  .option rvc
  .rept 14
  c.nop
  .endr
  .option norvc
refetch_fault_2:
  addi a0, a0, 1
  j hops

  .org 0x3fe0
  .option rvc
  .rept 15
  c.nop
  .endr
refetch_fault_3:
  c.addi a0, 1
  .option norvc
  j hops

  .org 0x5fe0
  .option rvc
  .rept 15
  c.nop
  .endr
  .option norvc
refetch_fault_4:
  addi a0, a0, 1
  j hops

  .org 0x10000
hops:
  .rept 59
  j . + 0x1000
  .balign 4096
  .endr
  ret
  .option pop

  .section .pt, "aw"
  .balign 4096
root:
  .quad 0
  .quad PTE(L1, PTE_V)
  .quad PTE(0x80000000, LEAF_RWX)
  .fill 509, 8, 0
level1:
  .quad 0
  .quad 0
  .quad PTE(L0, PTE_V)
  .fill 509, 8, 0
level0:
  .set page, 0
  .rept 128
  .quad PTE(0x80300000 + page * 0x1000, LEAF_RX)
  .set page, page + 1
  .endr
  .fill 384, 8, 0

  gm_stack

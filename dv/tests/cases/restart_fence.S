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
#define ROOT_B 0x80013000
#define L1_B 0x80014000
#define L0_B 0x80015000
#define ASID 5
#define SATP_VALUE ((8 << 60) | (ASID << 44) | (ROOT >> 12))
#define SATP_OTHER ((8 << 60) | (6 << 44) | (ROOT_B >> 12))

#define PAGE_A1 0x80300000
#define PAGE_A2 0x80301000
#define PAGE_A3 0x80302000
#define PAGE_X 0x80303000
#define PAGE_Y 0x80304000
#define PAGE_A4 0x80305000
#define VA_A1 0x40000000
#define VA_A2 0x40002000
#define VA_A3 0x40004000
#define VA_A4 0x40006000
#define VA_W1 0x40001000

#define ADDI_A0_A0 0x00050513
#define ADDI_A1_A1_1 0x00158593
#define JAL_ZERO_8 0x0080006f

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

  .section .smc, "awx"
  .option push
  .option norvc
s_main:
  li s0, 40
  la s1, patch_site
  la s2, patch_jump
  li s4, L0
  li t4, VA_W1
  li t5, ASID
loop:

  # fence.i, then restart at the word just written
  slli t0, s0, 20
  li t1, ADDI_A0_A0
  or t0, t0, t1
  sw t0, 0(s1)
  fence.i
patch_site:
  addi a0, a0, 0

  # a jump that appears and disappears behind a fence.i
  li t1, ADDI_A1_A1_1
  andi t2, s0, 1
  beqz t2, 1f
  li t1, JAL_ZERO_8
1:
  sw t1, 0(s2)
  fence.i
patch_jump:
  addi a1, a1, 1
  addi a1, a1, 2

  # remap the page after each sfence.vma, then restart on it
  li t1, PTE(PAGE_X, LEAF_RX)
  andi t2, s0, 1
  beqz t2, 2f
  li t1, PTE(PAGE_Y, LEAF_RX)
2:
  sd t1, 8(s4)
  la s3, back1
  li t0, VA_A1 + 0xff0
  jr t0
back1:
  sd t1, 24(s4)
  la s3, back2
  li t0, VA_A2 + 0xff0
  jr t0
back2:
  sd t1, 40(s4)
  la s3, back3
  li t0, VA_A3 + 0xff0
  jr t0
back3:

  # an ASID change that restarts on a page mapped differently under each ASID
  li t3, SATP_VALUE
  andi t2, s0, 1
  beqz t2, 3f
  li t3, SATP_OTHER
3:
  la s3, back4
  li t0, VA_A4 + 0xff0
  jr t0
back4:
  li t3, SATP_VALUE
  csrw satp, t3
  addi s0, s0, -1
  bnez s0, loop
  ecall
  .option pop

  .section .s4k, "ax"
  .option push
  .option norvc
  .org 0xff0
  addi a7, a7, 1
  addi a7, a7, 1
  addi a7, a7, 1
  sfence.vma t4, zero

  .org 0x1ff0
  addi a7, a7, 2
  addi a7, a7, 2
  addi a7, a7, 2
  sfence.vma zero, t5

  .org 0x2ff0
  addi a7, a7, 3
  addi a7, a7, 3
  addi a7, a7, 3
  sfence.vma zero, zero

  .org 0x3000
page_x:
  addi a3, a3, 1
  jr s3

  .org 0x4000
page_y:
  addi a3, a3, 16
  jr s3

  .org 0x5ff0
  addi a7, a7, 4
  addi a7, a7, 4
  addi a7, a7, 4
  csrw satp, t3
  .option pop

  .section .pt, "aw"
  .balign 4096
root:
  .quad 0
  .quad PTE(L1, PTE_V)
  .quad PTE(0x80000000, LEAF_RWX)
  .fill 509, 8, 0
level1:
  .quad PTE(L0, PTE_V)
  .fill 511, 8, 0
level0:
  .quad PTE(PAGE_A1, LEAF_RX)
  .quad PTE(PAGE_X, LEAF_RX)
  .quad PTE(PAGE_A2, LEAF_RX)
  .quad PTE(PAGE_X, LEAF_RX)
  .quad PTE(PAGE_A3, LEAF_RX)
  .quad PTE(PAGE_X, LEAF_RX)
  .quad PTE(PAGE_A4, LEAF_RX)
  .quad PTE(PAGE_X, LEAF_RX)
  .fill 504, 8, 0
root_b:
  .quad 0
  .quad PTE(L1_B, PTE_V)
  .quad PTE(0x80000000, LEAF_RWX)
  .fill 509, 8, 0
level1_b:
  .quad PTE(L0_B, PTE_V)
  .fill 511, 8, 0
level0_b:
  .fill 6, 8, 0
  .quad PTE(PAGE_A4, LEAF_RX)
  .quad PTE(PAGE_Y, LEAF_RX)
  .fill 504, 8, 0

  gm_stack

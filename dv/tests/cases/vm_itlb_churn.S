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
#define L1_TABLE 0x80011000
#define L0_STRADDLE 0x80012000
#define L0_CHAIN 0x80013000
#define SATP_VALUE ((8 << 60) | (5 << 44) | (ROOT >> 12))

#define CHAIN_PAGES 60
#define VA_CHAIN 0x40800000
#define VA_STRADDLE 0x40402040

  gm_boot
  gm_pmp_open
  li t0, SATP_VALUE
  csrw satp, t0
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x800
  csrs mstatus, t0
  li t0, 0x80100000
  csrw mepc, t0
  mret

  .balign 4
gm_machine_trap:
  gm_exit

  .section .s1g, "ax"
s_main:
  li s0, 40
s_loop:
  li t0, VA_STRADDLE
  jalr t0
  li t0, VA_CHAIN
  jalr t0
  addi s0, s0, -1
  bnez s0, s_loop
  ecall

  // straddle at a line end inside a 4 KB page
  .section .s4k, "ax"
  .option push
  .option norvc
  .org 0x2040
straddle_entry:
  .option rvc
  .rept 31
  c.nop
  .endr
  .option norvc
  addi a2, a2, 1
  addi a2, a2, 2
  ret

  // every chain page but the last is an alias of this one and jumps to the next page
  .org 0x3000
chain_link:
  addi a3, a3, 1
  jal zero, chain_link + 0x1000

  .org 0x4000
chain_end:
  addi a3, a3, 1
  ret
  .option pop

  .section .pt, "aw"
  .balign 4096
root:
  .quad 0
  .quad PTE(L1_TABLE, PTE_V)
  .quad PTE(0x80000000, LEAF_RWX)
  .fill 509, 8, 0
l1_table:
  .fill 2, 8, 0
  .quad PTE(L0_STRADDLE, PTE_V)
  .quad 0
  .quad PTE(L0_CHAIN, PTE_V)
  .fill 507, 8, 0
l0_straddle:
  .fill 2, 8, 0
  .quad PTE(0x80302000, LEAF_RX)
  .fill 509, 8, 0
l0_chain:
  .rept CHAIN_PAGES - 1
  .quad PTE(0x80303000, LEAF_RX)
  .endr
  .quad PTE(0x80304000, LEAF_RX)
  .fill 512 - CHAIN_PAGES, 8, 0

  gm_stack

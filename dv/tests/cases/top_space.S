#include "gm_test.h"

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_A 0x40
#define PTE_D 0x80
#define LEAF_RWX (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define LEAF_URX (PTE_V | PTE_R | PTE_X | PTE_A | PTE_U)
#define PTE(pa, flags) ((((pa) >> 12) << 10) | (flags))

#define ROOT_SV39 0x80010000
#define L1_ZERO 0x80011000
#define L0_ZERO 0x80012000
#define L1_STUB 0x80013000
#define L0_STUB 0x80014000
#define L1_TOP 0x80015000
#define L0_TOP 0x80016000
#define L1_UPPER 0x80017000
#define L0_UPPER 0x80018000
#define ROOT_SV48 0x80019000
#define L2_TOP 0x8001a000
#define L2_UPPER 0x8001b000
#define PAGE_TOP 0x80300000
#define PAGE_UPPER 0x80301000
#define PAGE_ZERO 0x80302000
#define PAGE_STUB 0x80400000
#define VA_STUB 0x40000000

#if TOP_BITS == 48
#define SATP_VALUE ((9 << 60) | (7 << 44) | (ROOT_SV48 >> 12))
#define VA_TOP 0x800000000000
#else
#define SATP_VALUE ((8 << 60) | (7 << 44) | (ROOT_SV39 >> 12))
#define VA_TOP 0x4000000000
#endif

# the user code of the last page below VA_TOP, or of the last page of the address space
#ifdef TOP_UPPER
#define VA_ENTRY (-64)
#else
#define VA_ENTRY (VA_TOP - 64)
#endif
#define ROUNDS 6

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

# a fetch fault of the user code returns to the stub, whose ecall returns to s10 in supervisor mode
  .balign 4
gm_machine_trap:
  csrr t5, mcause
  li t6, 9
  beq t5, t6, finish
  li t6, 8
  beq t5, t6, from_user
  csrw mepc, s11
  mret
from_user:
  csrw mepc, s10
  li t6, 0x800
  csrs mstatus, t6
  mret
finish:
  gm_exit

  .section .s1g, "ax"
s_main:
  li s0, ROUNDS
1:
  la s10, 2f
  li s11, VA_STUB
  li t0, VA_ENTRY
  csrw sepc, t0
  li t0, 0x100
  csrc sstatus, t0
  sret
2:
  addi s0, s0, -1
  bnez s0, 1b
  ecall

  .section .s4k, "ax"
  .option push
  .org 0xfc0
#if TOP_LAST == 4
  .option norvc
  .rept 16
  addi a0, a0, 1
  .endr
#elif TOP_LAST == 2
  .option rvc
  .rept 32
  c.addi a0, 1
  .endr
#else
# the first half of a 32-bit addi in the last halfword of the page
  .option rvc
  .rept 31
  c.addi a0, 1
  .endr
  .2byte 0x0513
#endif

  .org 0x1fc0
  .option norvc
  .rept 16
  addi a1, a1, 1
  .endr

  .org 0x2000
  addi a2, a2, 1
  ecall
  .option pop

  .section .u2m, "ax"
  ecall

  .section .pt, "aw"
  .balign 4096
root_sv39:
  .quad PTE(L1_ZERO, PTE_V)
  .quad PTE(L1_STUB, PTE_V)
  .quad PTE(0x80000000, LEAF_RWX)
  .fill 252, 8, 0
  .quad PTE(L1_TOP, PTE_V)
  .fill 255, 8, 0
  .quad PTE(L1_UPPER, PTE_V)
l1_zero:
  .quad PTE(L0_ZERO, PTE_V)
  .fill 511, 8, 0
l0_zero:
  .quad PTE(PAGE_ZERO, LEAF_URX)
  .fill 511, 8, 0
l1_stub:
  .quad PTE(L0_STUB, PTE_V)
  .fill 511, 8, 0
l0_stub:
  .quad PTE(PAGE_STUB, LEAF_URX)
  .fill 511, 8, 0
l1_top:
  .fill 511, 8, 0
  .quad PTE(L0_TOP, PTE_V)
l0_top:
  .fill 511, 8, 0
  .quad PTE(PAGE_TOP, LEAF_URX)
l1_upper:
  .fill 511, 8, 0
  .quad PTE(L0_UPPER, PTE_V)
l0_upper:
  .fill 511, 8, 0
  .quad PTE(PAGE_UPPER, LEAF_URX)
root_sv48:
  .quad PTE(ROOT_SV39, PTE_V)
  .fill 254, 8, 0
  .quad PTE(L2_TOP, PTE_V)
  .fill 255, 8, 0
  .quad PTE(L2_UPPER, PTE_V)
l2_top:
  .fill 511, 8, 0
  .quad PTE(L1_TOP, PTE_V)
l2_upper:
  .fill 511, 8, 0
  .quad PTE(L1_UPPER, PTE_V)

  gm_stack

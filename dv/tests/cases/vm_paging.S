#include "gm_test.h"

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_A 0x40
#define PTE_D 0x80
#define LEAF_RWX (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define LEAF_RX (PTE_V | PTE_R | PTE_X | PTE_A)
#define PTE(pa, flags) ((((pa) >> 12) << 10) | (flags))

#define SV39_ROOT 0x80010000
#define SV39_L1 0x80011000
#define SV39_L0 0x80012000
#define SV48_ROOT 0x80013000

#define VA_2M 0x40200000
#define VA_4K 0x40400000
#define VA_USER 0x40600000
#define VA_FAR 0xc0000000
#define VA_HUGE 0x8000000000

#ifdef GM_SV48
#define SATP_VALUE ((9 << 60) | (5 << 44) | (SV48_ROOT >> 12))
#define SATP_OTHER_ASID ((9 << 60) | (6 << 44) | (SV48_ROOT >> 12))
#else
#define SATP_VALUE ((8 << 60) | (5 << 44) | (SV39_ROOT >> 12))
#define SATP_OTHER_ASID ((8 << 60) | (6 << 44) | (SV39_ROOT >> 12))
#endif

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
  li s0, 6
s_loop:
  li t0, VA_2M
  jalr t0
  li t0, VA_4K
  jalr t0
  li t0, VA_4K + 0x2fe0
  jalr t0
  li t0, VA_FAR
  jalr t0
  addi s0, s0, -1
  bnez s0, s_loop

  la s11, after_second_page_fault
  li t0, VA_4K + 0x4ff0
  jr t0
after_second_page_fault:
  la s11, after_no_execute
  li t0, VA_4K + 0x6000
  jr t0
after_no_execute:
  la s11, after_non_canonical
  li t0, 0x0100000080000000
  jr t0
after_non_canonical:

  la s10, after_user
  li t0, VA_USER
  csrw sepc, t0
  li t0, 0x100
  csrc sstatus, t0
  sret
after_user:

  li t0, VA_4K + 0x4000
  jalr t0
  li t0, SV39_L0 + 4 * 8
  li t1, PTE(0x80307000, LEAF_RX)
  sd t1, 0(t0)
  li t0, VA_4K + 0x4000
  sfence.vma t0, zero
  jalr t0
  li t0, SV39_L0 + 4 * 8
  li t1, PTE(0x80304000, LEAF_RX)
  sd t1, 0(t0)
  li t0, 5
  sfence.vma zero, t0
  li t0, VA_4K + 0x4000
  jalr t0
  li t0, SATP_OTHER_ASID
  csrw satp, t0
  li t0, VA_2M
  jalr t0
  sfence.vma

#ifdef GM_SV48
  li s0, 4
huge_loop:
  li t0, VA_HUGE + 0x80100000
  la t1, s_leaf
  li t2, 0x80100000
  sub t1, t1, t2
  add t0, t0, t1
  jalr t0
  li t0, VA_HUGE + VA_FAR
  jalr t0
  addi s0, s0, -1
  bnez s0, huge_loop
  li t0, SV48_ROOT + 8
  li t1, PTE(0, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
  sd t1, 0(t0)
  li t0, VA_HUGE + 0x80100000
  sfence.vma t0, zero
  la s11, after_huge_fault
  li t0, VA_HUGE + VA_FAR
  jalr t0
after_huge_fault:
#endif
  ecall

s_leaf:
  addi a5, a5, 1
  ret

  .section .s2m, "ax"
  li t1, 20
1:
  addi a0, a0, 1
  addi t1, t1, -1
  bnez t1, 1b
  ret

  .section .s4k, "ax"
  .option push
  .option norvc
page0:
  addi a1, a1, 1
  ret

  .org 0x1000
page1:
  addi a1, a1, 2
  li t1, VA_4K + 0x1000
  jalr zero, 0(t1)
  .balign 64

  .org 0x2fe0
straddle_entry:
  .option rvc
  .rept 15
  c.nop
  .endr
  .option norvc
  jal zero, 1f
  addi a2, a2, 1
1:
  addi a2, a2, 2
  beq a2, zero, 1b
  ret

  .org 0x4000
swapped_code:
  addi a3, a3, 1
  ret

  .org 0x4ff0
second_page_fault:
  .option rvc
  .rept 7
  c.nop
  .endr
  .option norvc
  addi a4, a4, 1

  .org 0x6000
no_execute:
  addi a4, a4, 2
  ret

  .org 0x7000
remapped_code:
  addi a3, a3, 16
  ret
  .option pop

  .section .u2m, "ax"
user_code:
  li t1, 30
1:
  addi a6, a6, 1
  addi t1, t1, -1
  bnez t1, 1b
  ecall

  .section .far, "ax"
far_code:
  addi a7, a7, 1
  ret

  .section .pt, "aw"
  .balign 4096
sv39_root:
  .quad 0
  .quad PTE(SV39_L1, PTE_V)
  .quad PTE(0x80000000, LEAF_RWX)
  .quad PTE(0xc0000000, LEAF_RWX)
  .fill 508, 8, 0
sv39_l1:
  .quad 0
  .quad PTE(0x80200000, LEAF_RX)
  .quad PTE(SV39_L0, PTE_V)
  .quad PTE(0x80400000, LEAF_RX | PTE_U)
  .fill 508, 8, 0
sv39_l0:
  .quad PTE(0x80301000, LEAF_RX)
  .quad PTE(0x80300000, LEAF_RX)
  .quad PTE(0x80302000, LEAF_RX)
  .quad PTE(0x80303000, LEAF_RX)
  .quad PTE(0x80304000, LEAF_RX)
  .quad 0
  .quad PTE(0x80306000, PTE_V | PTE_R | PTE_A)
  .quad PTE(0x80307000, LEAF_RX)
  .fill 504, 8, 0
sv48_root:
  .quad PTE(SV39_ROOT, PTE_V)
  .quad PTE(0, LEAF_RWX)
  .fill 510, 8, 0

  gm_stack
